# Spantik-PRF flow configuration for OpenROAD-flow-scripts

SPK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
export PLATFORM = asap7
export DESIGN_NAME ?= spk_top
export VERILOG_FILES = $(addprefix $(SPK_ROOT)/,$(filter %.sv,$(shell cat $(SPK_ROOT)/rtl/spk.f)))
export SDC_FILE = $(SPK_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# read_slang counts every iteration of the nested register loops, and its
# default limit of 4000 stops the full-size design
export SYNTH_SLANG_ARGS = --unroll-limit 1000000
export ADDER_MAP_FILE =

# Corners: setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
