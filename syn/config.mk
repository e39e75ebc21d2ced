# OpenROAD flow configuration, reduced build with fakeram macros

export PLATFORM = asap7

# Pick the whole wrapper or one layout part cut from its hierarchical netlist
RL_PART ?=
ifeq ($(RL_PART),)
export DESIGN_NAME = rl_pnr_top
else
export DESIGN_NAME = rl_pnr_$(RL_PART)
export SYNTH_NETLIST_FILES = $(RL_PART_NETLIST)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources from the shipped file list
RL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
RL_RTL_FILES := $(addprefix $(RL_ROOT)/,$(shell grep -v '^[-+]' $(RL_ROOT)/rtl/rl_files.f))
export VERILOG_FILES = $(RL_RTL_FILES) $(RL_ROOT)/syn/rl_pnr_top.sv
export SDC_FILE = $(RL_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Raise the unroll limit because the redundancy pivot builds every spare assignment in parallel loops.
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SYNTH_CANONICALIZE_TCL = $(RL_ROOT)/syn/canonicalize.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros
RL_MACROS = fakeram7_256x32 fakeram7_64x21 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
# Give the memory-side part a larger die because the 3,971 pins of the removed units need
# about 381 um of edge at the placer's spacing of two tracks.
ifeq ($(RL_PART),mem)
export CORE_UTILIZATION = 20
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55

# Skip the repair after global routing, which has stopped detailed routing with DRT-9419 when
# the clock was missed far. The routed slack is still checked at both corners.
export SKIP_INCREMENTAL_REPAIR = 1

# Repair hold to 20 ps above zero at clock tree synthesis, because the parasitics of global
# routing have taken up to 8 ps of hold slack at the fast corner after a repair to zero.
export HOLD_SLACK_MARGIN = 20
