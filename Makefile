# Etna-RS build targets. CI runs lint, test and elab (see README).
SHELL := /bin/bash
BUILD ?= build
VENV ?= $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
CONFIGS := enterprise boot
TOP := ers_top
JOBS ?= 2
SV_FILES := $(shell find rtl dv -name '*.sv' | sort)

.PHONY: all lint test elab format venv clean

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
