# OpenROAD flow configuration for hc_bpu_top on ASAP7

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# The predictor's configuration sets these before it includes this file.
HC_TOP ?= hc_bpu_top
HC_FILE_LIST ?= $(REPO_DIR)/rtl/hc_bpu.f

export PLATFORM = asap7
export DESIGN_NAME = $(HC_TOP)

# Sources
# The macro models of hc_bpu_macros.f stay out, because the liberty views
# define those cells and slang would hand the models' localparams to them as
# parameters the cells do not have. The include directory of the .f list is
# passed on its own, since the flow reads VERILOG_FILES as plain paths.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out +incdir+%,$(shell cat $(HC_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export VERILOG_DEFINES += -DHC_ASAP7
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Synthesis
# We skip the generic ABC pass inside synth, which gives faster adders, and the
# flow's own timing-driven ABC run still maps all of the logic. The platform
# adder map stays empty because its full-adder cells make ripple-carry adders,
# which cost the 64-bit event counters about 500 ps of slack.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Each large module is mapped by ABC on its own. Over the flattened design
# ABC took nearly all of a three-hour run.
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# RAM macros
HC_MACROS = fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(HC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
