# OpenROAD flow configuration for one unit, named by HC_UNIT

HC_UNIT ?= hc_arb

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = $(HC_UNIT)
export SDC_FILE = $(SYN_DIR)/pnr.sdc

# Floorplan
# hc_arb is small enough to route densely. The other units start at 30% and
# a lower placement density to leave the router room.
ifeq ($(HC_UNIT),hc_arb)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
else
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
endif

# Hold repair
# The flow repairs hold after clock tree synthesis and again after global
# routing, both times on estimated parasitics. The extracted parasitics of
# the routed design move fast-corner hold and removal slack by a few tens of
# ps, so repair aims at 20 ps of hold slack instead of zero. This is what
# leaves the removal checks of rst_n, a port with thousands of flops on it,
# positive after routing at the fast corner.
export HOLD_SLACK_MARGIN = 20

# Macro units
# hc_btb and hc_tage each hold over 60 register-file macros. A 2 um halo left
# channels too narrow for the clock buffers of the macro clock pins, so these
# units get a 4 um halo and a larger core.
ifneq ($(filter $(HC_UNIT),hc_btb hc_tage),)
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 4 4
endif

# Reduced sizes
# hc_ghr is laid out with a 128-bit history buffer per thread, because at the
# full 1,024 bits it synthesizes to over 100,000 cells and at 256 bits to
# about 36,000. The four shorter history lengths are kept and the three
# longer ones shortened to fit below HIST_BITS - 4.
ifeq ($(HC_UNIT),hc_ghr)
export VERILOG_TOP_PARAMS = HIST_BITS 128 LEN_5 84 LEN_6 104 LEN_7 124
endif

# hc_ftq is laid out with 32 entries and 16 per thread, because at 64 entries
# it synthesizes to just over 40,000 cells.
ifeq ($(HC_UNIT),hc_ftq)
export VERILOG_TOP_PARAMS = ENTRIES 32 IDX_W 5 THREAD_MAX 16 CNT_W 6
endif

# hc_ras is laid out with eight entries per thread, because at 16 it
# synthesizes to about 46,000 cells, nearly all of them the stack flops and
# their write and read muxes.
ifeq ($(HC_UNIT),hc_ras)
export VERILOG_TOP_PARAMS = PTR_W 3
endif
