# Etna-RS build targets. CI runs lint, test and elab (see README).
SHELL := /bin/bash
BUILD ?= build
VENV ?= $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
PYTHON_SYS ?= python3
CONFIGS := enterprise boot
TOP := ers_top
# Benches in parallel: the machine's cores, at most 8 (CI has two).
JOBS ?= $(shell n=$$(nproc); echo $$((n > 8 ? 8 : n)))
SV_FILES := $(shell find rtl dv -name '*.sv' | sort)

.PHONY: all lint test elab synth sta format venv clean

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

# Synthesis of one configuration (CONFIG=enterprise or boot) by the stock OpenROAD flow, then
# static timing and area at the slow corner; results under $(BUILD)/syn/<config>.
CONFIG ?= enterprise
SYN_JOBS ?= 2
SYN_WORK = $(abspath $(BUILD))/syn/$(CONFIG)
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  CONFIG=$(CONFIG) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_JOBS)
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	$(MAKE) sta CONFIG=$(CONFIG)

# Timing and area reports of the synthesized netlist, then their summary (fails when a report
# or a section of one is missing).
sta:
	@mkdir -p $(SYN_WORK)/sta
	cd $(SYN_WORK)/sta && ERS_ROOT=$(CURDIR) ERS_WORK=$(SYN_WORK) CONFIG=$(CONFIG) \
	  ERS_LIBS="$$($(SYN_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl > sta.log
	$(PYTHON_SYS) syn/summary.py $(SYN_WORK)/sta

venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

# Unit and top-level tests of both configurations; ends with "N passed, N failed".
test: venv
	$(PYTHON) dv/run.py --build $(BUILD) -j $(JOBS)

clean:
	rm -rf $(BUILD)
