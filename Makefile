# Aedicule-FA build and test

SHELL := /bin/bash
PYTHON ?= python3
TOP_F := rtl/afa_top.f
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all lint test elab model synth clean

all: lint test elab

CHECK_F := rtl/afa_check.f
RTL_SV := $(shell find rtl -name '*.sv')

# Lint the full-size top with its checkers in Verilator and slang, and check formatting
lint: | build
	@echo "lint: verilator afa_top"
	@verilator --lint-only -Wall --top-module afa_top rtl/lint.vlt -f $(TOP_F) -f $(CHECK_F) \
	  > build/lint_verilator.log 2>&1 || { cat build/lint_verilator.log; exit 1; }
	@echo "lint: slang afa_top"
	@slang --quiet --top afa_top -f $(TOP_F) -f $(CHECK_F)
	@echo "lint: verible format"
	@verible-verilog-format --verify $(RTL_SV) > build/lint_format.log 2>&1 || \
	  { cat build/lint_format.log; exit 1; }

build:
	mkdir -p build

# Run unit and top-level tests
test: | build
	$(PYTHON) -m pytest -n $(JOBS) -q dv

# Elaborate the whole design in Yosys and check the netlist
elab: | build
	yosys -q -l build/elab.log -s syn/elab.ys

# Model-check the credit protocol (outside CI)
model:
	$(MAKE) -C model

clean:
	rm -rf build
