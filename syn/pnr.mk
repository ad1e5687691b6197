# OpenROAD flow configuration for one unit, named by HC_UNIT

HC_UNIT ?= hc_arb

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = $(HC_UNIT)
export SDC_FILE = $(SYN_DIR)/pnr.sdc

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
