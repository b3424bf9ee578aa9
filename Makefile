# Aedicule-FA build and test

SHELL := /bin/bash
PYTHON ?= python3
TOP_F := rtl/afa_top.f
UNIT_FS := $(wildcard rtl/unit/*.f)
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all lint test elab model synth clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	@set -e; for f in $(TOP_F) $(UNIT_FS); do \
	  top=$$(basename $$f .f); \
	  echo "lint: $$top"; \
	  verilator --lint-only -Wall -Wno-fatal --error-limit 200 -f rtl/lint_waivers.f \
	    --top-module $$top -f $$f > build/lint_$$top.log 2>&1 || true; \
	  if grep -q '%Warning\|%Error' build/lint_$$top.log; then cat build/lint_$$top.log; exit 1; fi; \
	  slang --quiet --top $$top -f $$f; \
	done

# Run unit and top-level tests
test:
	$(PYTHON) -m pytest -n $(JOBS) -q dv

# Elaborate the whole design in Yosys and check the netlist
elab:
	yosys -q -l build/elab.log -s syn/elab.ys

# Model-check the credit protocol (outside CI)
model:
	$(MAKE) -C model

clean:
	rm -rf build
