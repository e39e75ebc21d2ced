# OpenROAD flow configuration, logic BIST default build

export PLATFORM = asap7
export DESIGN_NAME = rl_lbist_top
export DESIGN_NICKNAME = rl_lbist_top

# Sources from the shipped file list
RL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export VERILOG_FILES = $(addprefix $(RL_ROOT)/,$(shell grep -v '^[-+]' $(RL_ROOT)/rtl/rl_lbist_files.f))
export SDC_FILE = $(RL_ROOT)/syn/lbist_constraint.sdc

# Synthesis, unit hierarchy kept for the per-unit statistics
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 20
