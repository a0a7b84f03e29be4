# Qinling-PSW flow configuration for ASAP7

QPS_BUILD ?= storage
QPS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design and sources
export PLATFORM = asap7
export DESIGN_NAME = qps_switch_$(QPS_BUILD)
export DESIGN_NICKNAME = qps_$(QPS_BUILD)
export VERILOG_FILES = $(addprefix $(QPS_ROOT)/,$(shell cat $(QPS_ROOT)/rtl/qps_$(QPS_BUILD).f))
export VERILOG_DEFINES = -DQPS_ASAP7_MACROS
export SDC_FILE = $(QPS_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Leave adders to the generic mapping, because the platform's adder map
# places HAxp5 cells, which its own don't-use list excludes.
export ADDER_MAP_FILE :=

# Data-store and header-store macros
QPS_MACROS = fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(QPS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(QPS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for timing, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export MACRO_PLACE_HALO = 2 2
