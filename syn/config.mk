# Aedicule-FA on ASAP7

AFA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Build size, SMALL, LAYOUT or FULL
AFA_SIZE ?= SMALL

# Unit to build alone (pkt_in, ibuf ...), the whole top when empty or top
AFA_UNIT ?=
AFA_ALONE = $(filter-out top,$(AFA_UNIT))

export PLATFORM = asap7
export DESIGN_NAME = $(if $(AFA_ALONE),afa_$(AFA_ALONE),afa_top)

# Expand a name that calls the shell only once (:=). The flow expands its variables thousands of
# times in every make call, and with a recursive assignment each call took about 30 s.
export DESIGN_NICKNAME := $(DESIGN_NAME)_$(shell echo $(AFA_SIZE) | tr A-Z a-z)

# Sources, expanded once for the same reason
export VERILOG_FILES := $(addprefix $(AFA_ROOT)/,$(shell cat $(AFA_ROOT)/rtl/afa_top.f))
export SDC_FILE = $(AFA_ROOT)/syn/constraint.sdc
export VERILOG_TOP_PARAMS = SZ afa_pkg::SIZE_$(AFA_SIZE)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# Skip FSM extraction. On the flattened reduced top it ran for over 30 minutes without finishing,
# and the state machines keep their encoding as written.
export SYNTH_ARGS = -noabc -nofsm

# Raise the flow's memory limit for one constant table. Yosys turns the 16 x 1,024-bit shift table
# of afa_pkt_in_crc into a ROM, which is then mapped to logic. Every RAM goes through the wrappers.
export SYNTH_MEMORY_MAX_BITS = 16384

# Synthesize the whole top hierarchically. Flattened, the reduced top was still in ABC after
# 40 minutes. Keeping every module above the size below gives ABC one module at a time. The first,
# unflattened pass of this mode has no -nofsm, so syn/no_fsm.tcl marks every wire to keep FSM
# extraction off there too. A unit alone is flattened unless AFA_HIER=1, or it is named in
# AFA_HIER_UNITS. Flattened at full size, ABC had not finished afa_isched after 100 minutes and
# afa_esched after 66.
AFA_HIER_UNITS ?= isched esched
AFA_HIER ?= $(if $(AFA_ALONE),$(if $(filter $(AFA_ALONE),$(AFA_HIER_UNITS)),1,0),1)
ifeq ($(AFA_HIER),1)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 20000
export SYNTH_CANONICALIZE_TCL = $(AFA_ROOT)/syn/no_fsm.tcl
endif

# A unit alone keeps its interface ports, which slang flattens into ports named like qevt.valid
export SYNTH_SLANG_ARGS = $(if $(AFA_ALONE),--allow-toplevel-iface-ports)

# Leave adders to ABC, not the platform's full-adder cells
export ADDER_MAP_FILE :=

# Memory macros used by the RAM wrappers
AFA_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(AFA_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AFA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners, slow for setup and fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. A unit alone has thousands of ports (afa_reach has 4,932), so its die is
# sized for the pins, not the cells, and the pins use two layers in each direction.
export CORE_UTILIZATION ?= $(if $(AFA_ALONE),10,40)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Final slack of each corner, read by syn/check_pnr.py
export POST_FINAL_REPORT_TCL = $(AFA_ROOT)/syn/pnr_corners.tcl
