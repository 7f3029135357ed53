# OpenROAD-flow-scripts design configuration of Etna-RS on ASAP7 (synthesis and timing).
# Used by `make synth CONFIG=<name>`; CONFIG names a parameter set in rtl/cfg/<name>.f. The
# source list is rtl/ers.f and the top-level parameters are the -G lines of the parameter set.
ERS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CONFIG ?= enterprise

export PLATFORM = asap7
export DESIGN_NAME = ers_top
export DESIGN_NICKNAME = ers_$(CONFIG)

export VERILOG_FILES = $(addprefix $(ERS_ROOT)/rtl/,$(shell grep -v '^\s*//' \
  $(ERS_ROOT)/rtl/ers.f | grep '\.sv'))
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z_0-9]*\)=\(.*\)$$/\1 \2/p' \
  $(ERS_ROOT)/rtl/cfg/$(CONFIG).f)
# The RAM wrappers instantiate the platform's macros (else their behavioural models).
export VERILOG_DEFINES = -D ERS_ASAP7
export SDC_FILE = $(ERS_ROOT)/syn/ers.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# No source positions in the netlist: a change of comments or line positions in the RTL leaves
# the synthesized netlist, and so its sha256 that ties make pnr's pieces together, unchanged.
export SYNTH_REPEATABLE_BUILD = 1
# The GF multiplier loops unroll past slang's default limit; the processes are converted by
# syn/canonicalize.tcl without proc_prune (as in make elab). A unit synthesized on its own (make
# synth UNIT=...) has its interface ports as top-level ports; the configuration's parameters
# that the unit lacks are ignored.
export SYNTH_SLANG_ARGS = --unroll-limit 1000000 --no-proc --allow-toplevel-iface-ports
export SYNTH_CANONICALIZE_TCL = $(ERS_ROOT)/syn/canonicalize.tcl
# Keep unit-sized modules so that area and paths can be reported per unit.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 5000

# Slow corner for timing, fast corner for hold; macros in both.
export CORNER = WC
export CORNERS = WC BC
ERS_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach m,$(ERS_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ERS_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE :=

# Layout settings (make pnr): a loose core so that the macros place.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
# Hold repair aims 5 ps above zero at every corner, for the fraction of a picosecond of hold
# slack that the routed units lose at the fast corner after the repair; a 20 ps target needs
# more hold buffers in the register block than the repair allows.
export HOLD_SLACK_MARGIN = 5
# The codeword buffer's flop-to-macro paths (RAM address and data inputs) lose 9 to 11 ps of
# hold slack between the repair after global routing and the detailed route, so its repair aims
# 15 ps above zero. With BUFx2, the repair's hold buffer among the platform's usable cells
# (about 12 ps at the fast corner), that target needs more buffers than the repair allows (20 %
# of the instances): about 1,500 of its flops have 0 to 2 ps of hold slack on their own enable
# path (Q through the hold multiplexer to D) and take two BUFx2 each above an 11 ps target
# (3,644 buffers for 15 ps, 2,033 with HB4xp67, counted by the repair on the unplaced piece).
# So this piece alone may use HB4xp67 (about 40 ps), the platform's largest hold buffer, which
# the platform's list of cells not to use excludes with every reduced-drive (xp) cell (that
# list is assigned after this file, hence override); its ports keep the BUFx2 of the others.
ifeq ($(UNIT),ers_cbuf)
export HOLD_SLACK_MARGIN = 15
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* HB1xp*_ASAP7* \
  HB2xp*_ASAP7* HB3xp*_ASAP7* INV*xp*_ASAP7* M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* \
  X*xp*_ASAP7* SDF* ICG*
export BUFFER_PORTS_ARGS = -buffer_cell BUFx2_ASAP7_75t_R
endif
# The errata merge's holding registers lose about 6 ps of hold slack at the fast corner between
# the repair after global routing and the detailed route (5.1 ps after the repair, -0.9 ps
# routed), so a second hold repair after the clock tree (syn/pnr/cts_hold.tcl) aims 12 ps above
# zero; the flow's own repair to 12 ps stopped at its buffer limit (444 buffers, 2.8 ps, with
# BUFx2 and with HB4xp67 alike), so the second repair may add buffers up to 40 % of the
# instances.
ifeq ($(UNIT),ers_cbuf_arb)
export POST_CTS_TCL = $(ERS_ROOT)/syn/pnr/cts_hold.tcl
export ERS_CTS_HOLD_MARGIN = 12
export ERS_CTS_HOLD_BUFFERS = 40
endif
# The RAM macros have abstract views only: their cells stay empty in the merged GDS (the
# platform allows this for fakeram alone; the codeword buffer's register-file macros need it).
export GDS_ALLOW_EMPTY = fake.*

# make pnr lays the configuration out one piece at a time: UNIT names the unit's module
# (ers_enc, ...), or ers_top for the top's own logic with the units cut out, DESIGN_NAME becomes
# that module, and the flow starts from UNIT_NETLIST, the module and its submodules with the
# configuration's parameters, taken from the hierarchical netlist of the whole top by
# syn/pnr/unit.tcl. The final report hook adds the figures per corner, the routed nets and the
# constraint check that syn/pnr/summary.py checks.
UNIT ?=
ifneq ($(UNIT),)
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(CONFIG)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export POST_FINAL_REPORT_TCL = $(ERS_ROOT)/syn/pnr/final_report.tcl
endif
# The top's piece holds the top's own cells and the nets that reach them (syn/pnr/unit.tcl; in
# the boot configuration 46 cells and a buffer on each net between two of its ports, 92 cells
# of 10.4 um2, and 82 port bits): at 25 % utilization its core is about 6.5 um a side, wider
# than the power grid's 5.4 um strap pitch, and its pins, on the stock layers, are within the
# die's width (about 8.5 um) of every cell.
ifeq ($(UNIT),ers_top)
export CORE_UTILIZATION = 25
endif
