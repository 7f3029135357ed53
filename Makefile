# Etna-RS build targets. CI runs lint, test and elab (see README).
SHELL := /bin/bash
BUILD ?= build
VENV ?= $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
PYTHON_SYS ?= python3
CONFIGS := enterprise boot wide
TOP := ers_top
# Benches in parallel: the cores make may run on (nproc counts its CPU affinity), at most 8.
JOBS ?= $(shell n=$$(nproc); echo $$((n > 8 ? 8 : n)))
SV_FILES := $(shell find rtl dv -name '*.sv' | sort)

.PHONY: all lint test elab coverage formal mutants synth sta pnr gate format venv clean

all: lint test elab

# Verilator -Wall and slang on each shipped configuration, then Verible's format check.
lint:
	@set -e; for c in $(CONFIGS); do \
	  echo "lint: verilator $$c"; \
	  verilator --lint-only -Wall lint/verilator.vlt -F rtl/cfg/$$c.f --top-module $(TOP); \
	  echo "lint: slang $$c"; \
	  slang -q -F rtl/cfg/$$c.f --top $(TOP); \
	done
	@echo "lint: verible format check"
	@verible-verilog-format --flagfile=lint/verible.flags --verify --inplace $(SV_FILES)

format:
	verible-verilog-format --flagfile=lint/verible.flags --inplace $(SV_FILES)

# Yosys reads each configuration and fails on latches, loops, undriven or multiply driven nets.
elab:
	@mkdir -p $(BUILD)
	@set -e; for c in $(CONFIGS); do \
	  echo "elab: $$c"; \
	  yosys -q -l $(BUILD)/elab_$$c.log -c syn/elab.tcl -- $$c $(TOP); \
	done

# RTL line and branch coverage of the last `make test` run (every bench is built with Verilator's
# --coverage-line), merged by verilator_coverage and summarised by lcov over rtl/ less the
# exclusions of dv/coverage_exclusions.txt, and the test plan's cover points; fails below 90 %.
COV = $(BUILD)/coverage
COV_EXCL = $(shell sed -e 's/\s*\#.*//' dv/coverage_exclusions.txt)
coverage:
	@mkdir -p $(COV)
	@ls $(BUILD)/sim/*/coverage_*.dat > /dev/null 2>&1 \
	  || { echo "coverage: no coverage data under $(BUILD)/sim (run make test first)"; exit 1; }
	@# The configuration file lists reach the sources as rtl/cfg/../<unit>/, the unit benches as
	@# rtl/<unit>/: one path per file, so that each file's points merge into one record.
	@rm -rf $(COV)/dat && mkdir -p $(COV)/dat
	@for f in $(BUILD)/sim/*/coverage_*.dat; do \
	  sed 's#/rtl/cfg/\.\./#/rtl/#g' $$f > $(COV)/dat/$$(basename $$f); done
	@verilator_coverage --write-info $(COV)/all.info $(COV)/dat/*.dat
	@lcov --quiet --branch-coverage --ignore-errors unused --extract $(COV)/all.info \
	  '$(CURDIR)/rtl/*' -o $(COV)/rtl_all.info
	@$(if $(COV_EXCL),lcov --quiet --branch-coverage --ignore-errors unused --remove \
	  $(COV)/rtl_all.info $(COV_EXCL) -o $(COV)/rtl.info,cp $(COV)/rtl_all.info $(COV)/rtl.info)
	@lcov --branch-coverage --summary $(COV)/rtl.info > $(COV)/summary.txt 2>&1
	@$(PYTHON_SYS) dv/coverage_check.py $(COV)/summary.txt $(BUILD)/sim

# Planted bugs of dv/mutants/mutants.tsv, each in its own copy of the repository against the
# one test case that must catch it (a quick build of its bench: no line coverage, C++ at -O0),
# or its eqy proof for a row proved equivalent; fails unless every row not waived is killed or
# proved, and when a mutant's build breaks (never a kill).
MUT_JOBS ?= $(JOBS)
mutants: venv
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants -j $(MUT_JOBS)

# SymbiYosys proofs of the common control cells (dv/formal/*.sby; each task must end in PASS),
# then the same properties as concurrent SVA in Verilator under random stimulus (tb_fv), with
# the cells' bound checkers.
FV_RTL := $(addprefix rtl/common/,ers_fifo.sv ers_skid.sv ers_rr_arb.sv ers_wrr_arb.sv)
FV_RTL += rtl/common/ers_credit.sv
FV_RTL += rtl/dbg/ers_dbg_cnt.sv
# Bound checkers of the cells, also bound into the harnesses' instances of the cells.
FV_SVA := dv/sva/ers_chk_credit.sv dv/sva/ers_chk_fifo.sv dv/sva/ers_common_bind.sv
formal:
	@mkdir -p $(BUILD)/formal
	@set -e; for s in dv/formal/*.sby; do \
	  n=$$(basename $$s .sby); echo "formal: $$n"; \
	  (cd dv/formal && sby -f --prefix $(abspath $(BUILD))/formal/$$n $$n.sby) \
	    > $(BUILD)/formal/$$n.log 2>&1 \
	    || { grep -h DONE $(BUILD)/formal/$$n.log; echo "formal: $$n not proved"; exit 1; }; \
	  grep -h DONE $(BUILD)/formal/$$n.log; \
	done
	@echo "formal: the same properties in Verilator"
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_fv \
	  -Mdir $(BUILD)/formal/sim $(FV_RTL) $(FV_SVA) $(sort $(wildcard dv/formal/*.sv)) \
	  > $(BUILD)/formal/sim.log 2>&1
	@$(BUILD)/formal/sim/Vtb_fv | tee $(BUILD)/formal/sim_run.log | grep -q "^tb_fv: [0-9]* cycles" \
	  || { tail -5 $(BUILD)/formal/sim_run.log; echo "formal: simulation of the properties failed"; exit 1; }
	@echo "formal: all proofs passed, properties hold in simulation"

# Synthesis of one configuration (CONFIG=enterprise or boot) by the stock OpenROAD flow, then
# static timing and area (setup at the slow corner, hold at both); results under
# $(BUILD)/syn/<config>. UNIT=<module> (ers_enc, ers_dm, ...) synthesizes and times one unit on
# its own from the same configuration and SDC, under $(BUILD)/syn/<config>/<module>: the SDC
# gives every port of the unit 30 % of its clock's period outside, or the pin budgets of the
# file that the environment variable ERS_BUDGET names (make pnr writes one for the boot
# configuration). Only the top's piece of make pnr (ers_top with the units cut out) stops
# without that file.
CONFIG ?= enterprise
SYN_JOBS ?= 2
SYN_WORK = $(abspath $(BUILD))/syn/$(CONFIG)$(if $(UNIT),/$(UNIT))
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  CONFIG=$(CONFIG) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_JOBS)
# The flow's synthesis runs again when a source or library changes, but not when the parameter
# set, the source list, the flow settings or the canonicalize hook do: the sha256 of those and
# of the sources is kept beside the results (inputs.sha256), and when it differs the flow's
# synthesis results are cleared (clean_synth) before the run. $(call syn_fresh,flow,config,dir)
syn_inputs = rtl/ers.f rtl/cfg/$(1).f syn/config.mk syn/canonicalize.tcl \
  $(addprefix rtl/,$(shell grep -v '^\s*//' rtl/ers.f | grep '\.sv'))
syn_fresh = h=$$(cat $(call syn_inputs,$(2)) | sha256sum | cut -d' ' -f1) && \
  if [ "$$(cat $(3)/inputs.sha256 2>/dev/null)" != "$$h" ]; then $(1) clean_synth; fi && \
  mkdir -p $(3) && echo $$h > $(3)/inputs.sha256
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@$(call syn_fresh,$(SYN_FLOW),$(CONFIG),$(SYN_WORK))
	$(SYN_FLOW) synth
	$(MAKE) sta CONFIG=$(CONFIG)

# Timing and area reports of the synthesized netlist, then their summary (fails when a report
# or a section of one is missing, or on a warning of OpenSTA's constraint check).
sta:
	@mkdir -p $(SYN_WORK)/sta
	@rm -f $(addprefix $(SYN_WORK)/sta/,timing.rpt paths.json area.rpt summary.txt)
	cd $(SYN_WORK)/sta && ERS_ROOT=$(CURDIR) ERS_WORK=$(SYN_WORK) CONFIG=$(CONFIG) ERS_UNIT=$(UNIT) \
	  ERS_LIBS="$$($(SYN_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  ERS_BC_LIBS="$$($(SYN_FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl > sta.log
	$(PYTHON_SYS) syn/summary.py $(SYN_WORK)/sta

# Layout of the smallest configuration (boot) by the stock OpenROAD flow, unit by unit (the
# design is past 40,000 cells): the flow's synthesis of the whole top (as make synth), the
# budget of every unit pin from the whole top's timing (syn/pnr/budget.tcl, PNR_BUDGET; the
# target stops if it fails), then each unit of PNR_UNITS, in the order listed, taken from that
# hierarchical netlist (syn/pnr/unit.tcl; ers_top stands for the top's own logic, with the units
# cut out) and laid out from syn/config.mk (UNIT) and syn/ers.sdc with those budgets, one at a
# time on PNR_JOBS cores, each in a folder emptied before its run and stamped with run.stamp;
# then the summary of every unit's final
# reports (syn/pnr/summary.py: all nets routed, no DRC violation, no negative setup or hold
# slack at WC and BC, no warning of the constraint check; a unit that did not finish in this
# run fails), the assembled design's timing from the laid-out pieces (syn/pnr/assembly.tcl:
# routed netlists and parasitics, the pieces' clock trees balanced at their reference flops) and
# the gate-level tests of the netlist (make gate). The sha256 of the whole top's
# netlist goes into the budget file's comment lines and into each piece's folder
# (netlist.sha256) when the piece is cut, and the exit status of its cut and flow into flow.rc;
# the summary fails pieces of different netlists and a piece whose status is not 0.
PNR_CONFIG := boot
PNR_UNITS ?= ers_cbuf_arb ers_regs ers_top ers_syn ers_prof ers_kes_bank ers_cbuf ers_rc ers_enc \
  ers_era ers_rbd ers_qm ers_dbg ers_csee ers_dm
PNR_JOBS ?= 2
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_SYN = $(abspath $(BUILD))/syn/$(PNR_CONFIG)
PNR_NETLIST = $(PNR_SYN)/results/asap7/ers_$(PNR_CONFIG)/base/1_2_yosys.v
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  CONFIG=$(PNR_CONFIG) NUM_CORES=$(PNR_JOBS)
PNR_BUDGET = $(PNR_WORK)/budget.txt
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@$(call syn_fresh,$(PNR_FLOW) WORK_HOME=$(PNR_SYN),$(PNR_CONFIG),$(PNR_SYN))
	$(PNR_FLOW) WORK_HOME=$(PNR_SYN) synth
	@rm -f $(PNR_BUDGET) $(PNR_WORK)/budget.rpt
	@echo "pnr: budget"
	@cd $(PNR_WORK) && ERS_ROOT=$(CURDIR) ERS_NETLIST=$(PNR_NETLIST) ERS_UNITS="$(PNR_UNITS)" \
	  ERS_BUDGET=$(PNR_BUDGET) ERS_BUDGET_RPT=$(PNR_WORK)/budget.rpt \
	  ERS_LIBS="$$($(PNR_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  ERS_BC_LIBS="$$($(PNR_FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/pnr/budget.tcl > budget.log 2>&1 \
	  || { grep '^budget:' budget.log | tail -20; echo "pnr: the budget failed (see budget.log)"; \
	  exit 1; }
	@grep '^budget:' $(PNR_WORK)/budget.log | tail -4
	@h=$$(sha256sum $(PNR_NETLIST)) && echo "# netlist sha256 $$h" >> $(PNR_BUDGET)
	@for u in $(PNR_UNITS); do \
	  echo "pnr: $$u"; rm -rf $(PNR_WORK)/$$u; mkdir -p $(PNR_WORK)/$$u; \
	  touch $(PNR_WORK)/$$u/run.stamp; \
	  sha256sum $(PNR_NETLIST) > $(PNR_WORK)/$$u/netlist.sha256 && \
	  ERS_NETLIST=$(PNR_NETLIST) ERS_UNIT=$$u ERS_UNIT_NETLIST=$(PNR_WORK)/$$u/$$u.v \
	    yosys -q -l $(PNR_WORK)/$$u/unit.log -c syn/pnr/unit.tcl \
	  && ERS_BUDGET=$(PNR_BUDGET) $(PNR_FLOW) WORK_HOME=$(PNR_WORK)/$$u UNIT=$$u \
	    UNIT_NETLIST=$(PNR_WORK)/$$u/$$u.v \
	    > $(PNR_WORK)/$$u/flow.log 2>&1; \
	  echo $$? > $(PNR_WORK)/$$u/flow.rc; \
	  [ "$$(cat $(PNR_WORK)/$$u/flow.rc)" = 0 ] \
	  || echo "pnr: $$u: not laid out (see unit.log and flow.log in $(PNR_WORK)/$$u)"; \
	done
	@status=0; $(PYTHON_SYS) syn/pnr/summary.py $(PNR_WORK) $(PNR_CONFIG) $(PNR_UNITS) \
	  || status=1; \
	echo "pnr: assembly"; rm -rf $(PNR_WORK)/assembly; mkdir -p $(PNR_WORK)/assembly; \
	ERS_ROOT=$(CURDIR) ERS_NETLIST=$(PNR_NETLIST) ERS_UNITS="$(PNR_UNITS)" ERS_PNR=$(PNR_WORK) \
	  ERS_CONFIG=$(PNR_CONFIG) ERS_OUT=$(PNR_WORK)/assembly ERS_BUDGET=$(PNR_BUDGET) \
	  ERS_LIBS="$$($(PNR_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  ERS_BC_LIBS="$$($(PNR_FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  sta -no_init -exit syn/pnr/assembly.tcl > $(PNR_WORK)/assembly/assembly.log 2>&1 \
	  || status=1; tail -1 $(PNR_WORK)/assembly/assembly.log; \
	$(MAKE) --no-print-directory gate || status=1; exit $$status

# Gate-level tests of the boot netlist of the flow's synthesis in Icarus, with the platform's
# cell models where they lie and the RAM macros' views on the behavioural models of rtl/common:
# the reset test (dv/gate/tb_gate_reset.sv: every register at X, reset, then every control
# output known), then the top-level tests of GATE_TESTS through cocotb and the pyuvm environment
# without the bound checkers (dv/gate/run_gate.py), from X (GATE_START=random: from a random
# power-up state, see dv/gate/gate_init.py). Both run; the target
# fails if either fails or cannot run, and ends with one result line.
GATE_WORK = $(abspath $(BUILD))/gate
GATE_RVT = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)
GATE_CELLS = $(GATE_RVT) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MODELS = rtl/common/ers_ram_rf_macro.sv rtl/common/ers_ram_sp_macro.sv \
  $(sort $(wildcard dv/gate/fake*.sv))
GATE_TESTS ?= tests.test_dec_single tests.test_enc_single
GATE_START ?= x
gate: $(if $(filter $(VENV)/bin/python,$(PYTHON)),venv)
	@test -f $(PNR_NETLIST) || { echo "gate: no netlist $(PNR_NETLIST) (run make pnr)"; \
	  echo "gate: FAIL, no netlist"; exit 1; }
	@test -n "$(GATE_RVT)" || { echo "gate: no ASAP7 cell models (FLOW_HOME is '$(FLOW_HOME)')"; \
	  echo "gate: FAIL, no cell models"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@start=$$(date +%s); reset=FAIL; top=FAIL; \
	echo "gate: reset test"; \
	if iverilog -g2012 -s tb_gate_reset -o $(GATE_WORK)/tb_gate_reset.vvp $(PNR_NETLIST) \
	  $(GATE_CELLS) $(GATE_MODELS) dv/gate/tb_gate_reset.sv > $(GATE_WORK)/build.log 2>&1; then \
	  vvp -n $(GATE_WORK)/tb_gate_reset.vvp > $(GATE_WORK)/tb_gate_reset.log 2>&1; \
	  grep '^tb_gate_reset' $(GATE_WORK)/tb_gate_reset.log; \
	  grep -q '^tb_gate_reset: PASS' $(GATE_WORK)/tb_gate_reset.log && reset=PASS; \
	else grep -v '^.*: sorry: ifnone' $(GATE_WORK)/build.log | tail -20; fi; \
	echo "gate: top-level test $(GATE_TESTS)"; \
	$(PYTHON) dv/gate/run_gate.py --netlist $(PNR_NETLIST) --flow-home $(FLOW_HOME) \
	  --build $(GATE_WORK)/top --start $(GATE_START) $(addprefix --test ,$(GATE_TESTS)) \
	  | tee $(GATE_WORK)/top.log; \
	grep -q '^gate_top: PASS,' $(GATE_WORK)/top.log && top=PASS; \
	verdict=FAIL; [ $$reset$$top = PASSPASS ] && verdict=PASS; \
	echo "gate: $$verdict, reset test $$reset, top-level test $$top," \
	  "$$(( $$(date +%s) - start )) s wall time"; \
	[ $$verdict = PASS ]

venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

# Unit and top-level tests of the three configurations, each build shared by the benches on it,
# longest first (dv/run.py); ends with "N passed, N failed".
test: venv
	$(PYTHON) dv/run.py --build $(BUILD) -j $(JOBS)

clean:
	rm -rf $(BUILD)
