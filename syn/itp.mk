# OpenROAD flow configuration for hc_itp_top on ASAP7

HC_TOP = hc_itp_top
HC_FILE_LIST = $(REPO_DIR)/rtl/hc_itp.f

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export SDC_FILE = $(SYN_DIR)/itp.sdc
