# OpenROAD flow configuration, full-size synthesis of rl_top

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = rl_top
export DESIGN_NICKNAME = rl_top
export VERILOG_FILES = $(RL_RTL_FILES)
RL_MACROS =

# Keep the unit hierarchy, which shortens the mapping and gives cells per unit
export SYNTH_HIERARCHICAL = 1
