# Aedicule-FA build and test

SHELL := /bin/bash
PYTHON ?= python3
TOP_F := rtl/afa_top.f
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all lint lint-layout test coverage coverage-report elab model formal formal-long formal-faults perf perf-faults synth clean

all: lint test elab

CHECK_F := rtl/afa_check.f
LAYOUT_TOP := syn/afa_top_layout.sv
RTL_SV := $(shell find rtl -name '*.sv') $(LAYOUT_TOP)

# Lint the full-size top with its checkers in Verilator and slang, and check formatting
lint: | build
	@echo "lint: verilator afa_top"
	@verilator --lint-only -Wall --top-module afa_top rtl/lint.vlt -f $(TOP_F) -f $(CHECK_F) \
	  > build/lint_verilator.log 2>&1 || { cat build/lint_verilator.log; exit 1; }
	@echo "lint: slang afa_top"
	@slang --quiet --top afa_top -f $(TOP_F) -f $(CHECK_F)
	@$(MAKE) --no-print-directory lint-layout

# Lint the layout-size top. Verilator cannot set a struct parameter, so a wrapper sets it. The
# reduced build leaves the upper bits of full-width fields unused and indexes shorter vectors with
# them, so those width and unused-bit warnings are off here and stay on for the full-size top.
lint-layout: | build
	@echo "lint: verilator afa_top at SIZE_LAYOUT"
	@verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
	  --top-module afa_top_layout rtl/lint.vlt -f $(TOP_F) -f $(CHECK_F) $(LAYOUT_TOP) \
	  > build/lint_layout.log 2>&1 || { cat build/lint_layout.log; exit 1; }
	@echo "lint: slang afa_top at SIZE_LAYOUT"
	@slang --quiet --top afa_top -G SZ=afa_pkg::SIZE_LAYOUT -f $(TOP_F) -f $(CHECK_F)
	@echo "lint: verible format"
	@verible-verilog-format --verify --inplace $(RTL_SV) > build/lint_format.log 2>&1 || \
	  { cat build/lint_format.log; exit 1; }

build:
	mkdir -p build

# Run unit and top-level tests, with line, branch and cover-point coverage when COVERAGE=1
PYTEST_ARGS ?=
COVERAGE ?= 0

# Keep COVERAGE out of the environment of the recipes. cocotb reads a COVERAGE variable there and
# then loads the Python coverage package into every simulation, which fails at start.
unexport COVERAGE
ifeq ($(COVERAGE),1)
# Report the merged coverage after a failed test too, so that a short figure is always printed
test: | build
	rm -rf build/coverage
	@status=0; AFA_COVERAGE=1 $(PYTHON) -m pytest -n $(JOBS) -q --durations=25 $(PYTEST_ARGS) dv \
	  || status=$$?; \
	  $(PYTHON) dv/coverage/coverage_report.py || status=1; \
	  exit $$status
else
test: | build
	$(PYTHON) -m pytest -n $(JOBS) -q $(PYTEST_ARGS) dv
endif

# Same as make test COVERAGE=1
coverage:
	@$(MAKE) --no-print-directory test COVERAGE=1

# Check the coverage data of an earlier run again, after a change of the exclusions
coverage-report:
	$(PYTHON) dv/coverage/coverage_report.py

# Elaborate the whole design in Yosys and check the netlist
elab: | build
	@test -n "$$FLOW_HOME" || { echo "elab: FLOW_HOME is not set"; exit 1; }
	yosys -q -l build/elab.log -c syn/elab.tcl

# Throughput and control-load cases on the full-size pair (outside CI), PERF_CASES to pick some
PERF_CASES ?=
perf: | build
	$(PYTHON) dv/perf/run_perf.py --jobs 2 $(PERF_CASES)

# Link-fault and control-loss cases on the full-size pair (outside CI), FAULT_CASES to pick some
FAULT_CASES ?=
perf-faults: | build
	$(PYTHON) dv/perf/run_faults.py --jobs 2 $(FAULT_CASES)

# Prove the checker properties of small units with SymbiYosys
formal: | build
	$(PYTHON) formal/run_formal.py --jobs 2

# Prove the progress of held reorder cells, which takes too long for CI
formal-long: | build
	$(PYTHON) formal/run_formal.py --jobs 1 --long

# Plant the faults of formal/faults.tsv and expect each proof to fail (outside CI)
formal-faults: | build
	$(PYTHON) formal/run_formal.py --jobs 2 --faults

# Model-check the credit protocol (outside CI)
model:
	$(MAKE) -C model

# OpenROAD flow on ASAP7, reduced size unless AFA_SIZE is LAYOUT or FULL
AFA_SIZE ?= SMALL
export AFA_SIZE
FLOW_JOBS ?= 4
AFA_UNITS = pkt_in ibuf req isched spray link rxarb reach reorder ebuf esched csr
SYNTH_UNITS ?= $(if $(AFA_UNIT),$(AFA_UNIT),$(AFA_UNITS) top)
PNR_UNITS ?= $(AFA_UNITS)

# Lay out these units at SIZE_LAYOUT and the others at SIZE_SMALL, unless AFA_SIZE is given
LAYOUT_UNITS ?= req rxarb esched
pnr_size = $(if $(filter file,$(origin AFA_SIZE)),$(if $(filter $(1),$(LAYOUT_UNITS)),LAYOUT,SMALL),$(AFA_SIZE))
lower = $(subst FULL,full,$(subst LAYOUT,layout,$(subst SMALL,small,$(1))))
PNR_DESIGNS = $(foreach unit,$(PNR_UNITS),$(unit):$(call pnr_size,$(unit)))
PNR_NAMES = $(foreach design,$(PNR_DESIGNS),afa_$(subst :,_,$(call lower,$(design))))
SYN_WORK ?= $(CURDIR)/build/syn
PNR_WORK ?= $(CURDIR)/build/syn_pnr
FLOW = nice -n 10 $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(FLOW_JOBS)

# Synthesize units at full size and the top at the reduced size, unless AFA_SIZE is given
ifeq ($(origin AFA_SIZE),file)
SYNTH_UNIT_SIZE = FULL
SYNTH_TOP_SIZE = SMALL
else
SYNTH_UNIT_SIZE = $(AFA_SIZE)
SYNTH_TOP_SIZE = $(AFA_SIZE)
endif

.PHONY: pnr pnr-check ports synth-stat synth-check gate

# Synthesize the units and the top, SYNTH_JOBS designs at a time, time each netlist at the slow
# corner, and fail when a design does not build or a summary shows a failing endpoint. The longest
# runs come first so that the parallel runs end together.
SYNTH_JOBS ?= 4
SYNTH_ORDER = reorder ebuf isched top esched rxarb req ibuf spray pkt_in link reach csr
SYNTH_LIST = $(filter $(SYNTH_UNITS),$(SYNTH_ORDER)) $(filter-out $(SYNTH_ORDER),$(SYNTH_UNITS))
synth_size = $(if $(filter top,$(1)),$(SYNTH_TOP_SIZE),$(SYNTH_UNIT_SIZE))
synth_design = afa_$(1)_$(call lower,$(call synth_size,$(1)))
SYNTH_SUMMARIES = $(foreach unit,$(SYNTH_LIST),\
  $(SYN_WORK)/reports/asap7/$(call synth_design,$(unit))/base/timing_synth_summary.txt)

synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "synth: $(SYNTH_LIST), $(SYNTH_JOBS) at a time, logs in $(SYN_WORK)/synth_<design>.log"
	@status=0; $(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) \
	  SYNTH_UNIT_SIZE=$(SYNTH_UNIT_SIZE) SYNTH_TOP_SIZE=$(SYNTH_TOP_SIZE) \
	  $(addprefix synth-design-,$(SYNTH_LIST)) || status=$$?; \
	  $(PYTHON) syn/check_timing.py --clock-ps $(CLOCK_PS) $(SYNTH_SUMMARIES) || status=1; \
	  exit $$status

# Synthesize and time one design, its old summary removed first so that it cannot pass again
synth-design-%:
	@design=$(call synth_design,$*); size=$(call synth_size,$*); \
	  log=$(SYN_WORK)/synth_$$design.log; start=$$(date +%s); \
	  rm -f $(SYN_WORK)/reports/asap7/$$design/base/timing_synth_summary.txt; \
	  echo "synth: $$design started"; \
	  { $(FLOW) WORK_HOME=$(SYN_WORK) AFA_UNIT=$* AFA_SIZE=$$size synth && \
	    $(FLOW) WORK_HOME=$(SYN_WORK) AFA_UNIT=$* AFA_SIZE=$$size \
	      RUN_LOG_NAME_STEM=timing_synth RUN_SCRIPT=$(CURDIR)/syn/timing_synth.tcl run; } \
	    > $$log 2>&1 || { tail -20 $$log; echo "synth: $$design failed, see $$log"; exit 1; }; \
	  echo "synth: $$design done in $$(( ($$(date +%s) - start) / 60 )) min"; \
	  cat $(SYN_WORK)/reports/asap7/$$design/base/timing_synth_summary.txt

# Synthesize small units through make synth, check their timing summaries, and run the csr unit
# tests on the afa_csr netlist. The work folder is cleared first so that an old summary cannot pass.
SYNTH_CHECK_UNITS ?= csr reach link
SYNTH_CHECK_WORK ?= $(CURDIR)/build/synth_check
SYNTH_CHECK_JOBS ?= 2
CLOCK_PS := 2353
synth-check: | build
	@test -n "$$FLOW_HOME" || { echo "synth-check: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_CHECK_WORK)
	@$(MAKE) --no-print-directory synth AFA_SIZE=SMALL SYNTH_UNITS="$(SYNTH_CHECK_UNITS)" \
	  SYNTH_JOBS=1 FLOW_JOBS=$(SYNTH_CHECK_JOBS) SYN_WORK=$(SYNTH_CHECK_WORK)
	AFA_CSR_NETLIST=$(SYNTH_CHECK_WORK)/results/asap7/afa_csr_small/base/1_2_yosys.v \
	  $(PYTHON) -m pytest -q dv/unit/csr/gate_level.py

# Synthesize the reduced top without timing, then run the gate-level reset and pair tests on its
# netlist (outside CI). The flow step is skipped while the netlist is newer than the RTL.
GATE_WORK ?= $(CURDIR)/build/gate/syn
GATE_NETLIST = $(GATE_WORK)/results/asap7/afa_top_small/base/1_2_yosys.v
gate: | build
	@test -n "$$FLOW_HOME" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@echo "gate: synthesis of afa_top_small, netlist $(GATE_NETLIST)"
	@$(FLOW) WORK_HOME=$(GATE_WORK) AFA_UNIT=top AFA_SIZE=SMALL $(GATE_NETLIST)
	AFA_TOP_NETLIST=$(GATE_NETLIST) $(PYTHON) -m pytest -s -q dv/top/gate_level.py

# Count gates per module before mapping, a quick look at where the cells of a unit go
synth-stat: | build
	@test -n "$$FLOW_HOME" || { echo "synth-stat: FLOW_HOME is not set"; exit 1; }
	@unit=$(if $(AFA_UNIT),$(AFA_UNIT),top); \
	  out=build/stat_afa_$${unit}_$(shell echo $(AFA_SIZE) | tr A-Z a-z).txt; \
	  AFA_UNIT=$$unit STAT_FILE=$$out yosys -q -c syn/stat.tcl

# Count the ports and port bits of each unit of PNR_UNITS built alone at its layout size
ports: | build
	@test -n "$$FLOW_HOME" || { echo "ports: FLOW_HOME is not set"; exit 1; }
	@PORT_DESIGNS="$(PNR_DESIGNS)" PORTS_FILE=build/ports.txt yosys -q -c syn/ports.tcl

# Place and route unit by unit to the final report (outside CI, hours). A unit whose layout fails
# does not stop the others, and the check at the end fails for it. A unit of more than
# PNR_MAX_CELLS cells after synthesis is stopped after its floorplan, because the detailed router
# cannot hold it in the memory of this machine, and fails the check too.
PNR_MAX_CELLS ?= 60000
pnr:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for design in $(PNR_DESIGNS); do \
	  unit=$${design%:*}; size=$${design#*:}; start=$$(date +%s); \
	  name=afa_$${unit}_$${size,,}; \
	  echo "pnr: $$name, logs in $(PNR_WORK)/logs/asap7/$$name"; \
	  if $(FLOW) WORK_HOME=$(PNR_WORK) AFA_UNIT=$$unit AFA_SIZE=$$size floorplan; then \
	    cells=$$(sed -n 's/^number instances in verilog is \([0-9]*\)$$/\1/p' \
	      $(PNR_WORK)/logs/asap7/$$name/base/2_1_floorplan.log); \
	    if [ -z "$$cells" ]; then \
	      echo "pnr: $$name: no cell count in its floorplan log"; \
	    elif [ $$cells -gt $(PNR_MAX_CELLS) ]; then \
	      echo "pnr: $$name has $$cells cells, above PNR_MAX_CELLS=$(PNR_MAX_CELLS), not routed"; \
	    else \
	      $(FLOW) WORK_HOME=$(PNR_WORK) AFA_UNIT=$$unit AFA_SIZE=$$size finish || \
	        echo "pnr: $$name failed"; \
	    fi; \
	  else \
	    echo "pnr: $$name failed before placement"; \
	  fi; \
	  echo "pnr: $$name ended after $$(( ($$(date +%s) - start) / 60 )) min"; \
	done
	@$(MAKE) --no-print-directory pnr-check PNR_NAMES="$(PNR_NAMES)"

# Check the layout reports of every unit in PNR_UNITS: routed, router DRC, slack per corner
pnr-check:
	$(PYTHON) syn/check_pnr.py --work $(PNR_WORK) --clock-ps $(CLOCK_PS) $(PNR_NAMES)

clean:
	rm -rf build
