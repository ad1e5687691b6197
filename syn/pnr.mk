# OpenROAD flow configuration for one unit, named by HC_UNIT

HC_UNIT ?= hc_arb

# The indirect-target predictor is a block of its own. It is laid out with its
# own file list and SDC, whose port delays are its budgets against the BPU.
ifeq ($(HC_UNIT),hc_itp_top)
include $(dir $(lastword $(MAKEFILE_LIST)))itp.mk
else
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
export SDC_FILE = $(SYN_DIR)/pnr.sdc
endif

export DESIGN_NAME = $(HC_UNIT)

# A unit is small enough for ABC to map it whole, as its layouts were made.
export SYNTH_HIERARCHICAL = 0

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
# A 2 um halo left channels too narrow for the clock buffers of the macro
# clock pins, so the units with macros get a 4 um halo. Their core is sized
# from the macros rather than from a utilization. In hc_btb, hc_tage and
# hc_itp_top the core is one row of macros with their halos wide, and as tall
# as the macro rows plus the standard-cell area of synthesis at 50%, spread
# over that width. The macro placer found no solution for hc_btb in two rows of eight,
# so its core holds three rows of six. hc_ftq gets a square core with the
# area of its macros and halos plus its standard cells at 40%, because its
# flop arrays congested global routing at 32 entries.
ifneq ($(filter $(HC_UNIT),hc_btb hc_tage hc_ftq hc_itp_top),)
export CORE_UTILIZATION =
export MACRO_PLACE_HALO = 4 4
endif

# In hc_tage and hc_ftq the rows stop at the placement halo. With the
# platform's 2 um row halo, hc_tage kept a 2 um piece of row between the last
# macro of a row and the core edge, which no M5 ground strap crossed, so the
# power grid check of the final report failed on the fillers and tap cells
# there. hc_btb passes that check with the platform's row halo.
ifneq ($(filter $(HC_UNIT),hc_tage hc_ftq hc_itp_top),)
export MACRO_ROWS_HALO_X = 4
endif

# hc_btb, 16 fakeregfile_128x64 (8.36 by 33.6 um, 16.36 by 41.6 um with
# halos) and 570 um2 of cells. Three rows of six take 98 by 125 um.
ifeq ($(HC_UNIT),hc_btb)
export DIE_AREA = 0 0 106 138
export CORE_AREA = 1 1 105 137
endif

# hc_tage, 15 fakeregfile_128x64 and 774 um2 of cells. Two rows of eight
# take 131 by 83 um.
ifeq ($(HC_UNIT),hc_tage)
export DIE_AREA = 0 0 134 97
export CORE_AREA = 1 1 133 96
endif

# hc_ftq, 13 fakeregfile_64x64 (8.36 by 28 um, 16.36 by 36 um with halos)
# and 3,430 um2 of cells. The macros with their halos cover 7,660 um2.
ifeq ($(HC_UNIT),hc_ftq)
export DIE_AREA = 0 0 130 130
export CORE_AREA = 1 1 129 129
endif

# hc_itp_top, 20 fakeregfile_128x64 for the tables, 5 fakeregfile_64x64
# (8.36 by 28 um, 16.36 by 36 um with halos) for the records and 5,464 um2 of
# cells. Three rows of nine take 147 by 125 um, and the cells add 74 um.
ifeq ($(HC_UNIT),hc_itp_top)
export DIE_AREA = 0 0 152 202
export CORE_AREA = 1 1 151 201
endif

# Reduced sizes
# hc_ghr is laid out with a 128-bit history buffer per thread, because at the
# full 1,024 bits it synthesizes to over 100,000 cells and at 256 bits to
# about 36,000. The four shorter history lengths are kept and the three
# longer ones shortened to fit within HIST_BITS - 4.
ifeq ($(HC_UNIT),hc_ghr)
export VERILOG_TOP_PARAMS = HIST_BITS 128 LEN_5 84 LEN_6 104 LEN_7 124
endif

# hc_ftq is laid out with 40 entries and 16 per thread, because at 64 entries
# it synthesizes to about 41,500 cells. Fewer entries do not help, since
# below 36 entries the payload RAM, and below 32 the checkpoint RAM, fall
# under the macro threshold and become flops. At 16 entries it synthesizes
# to 32,400 cells.
ifeq ($(HC_UNIT),hc_ftq)
export VERILOG_TOP_PARAMS = ENTRIES 40 IDX_W 6 THREAD_MAX 16 CNT_W 5
endif

# hc_ras is laid out with four entries per thread. At 16 it synthesizes to
# about 46,000 cells, nearly all of them the stack flops and their write and
# read muxes, and at eight to 23,826 cells, whose detailed routing still had
# 4,039 violations after two passes and had not ended after two and a half
# hours.
ifeq ($(HC_UNIT),hc_ras)
export VERILOG_TOP_PARAMS = PTR_W 2
endif

# hc_itp_top is laid out whole, with every table and record macro. It
# synthesizes to 41,371 cells and 25 macros, only just past the units'
# limits, and hc_upd at 32,000 cells peaked at 13.5 GB in detailed routing.
# Its sizes are not top parameters, so the way down would be its units.

# hc_btb and hc_tage are laid out at a quarter of their rows, because at full
# size their 64 and 60 macros need a die whose detailed routing outgrows the
# memory of the machine. That leaves 16 macros in hc_btb and 15 in hc_tage.
ifeq ($(HC_UNIT),hc_btb)
export VERILOG_TOP_PARAMS = SETS 256 SET_W 8
endif
ifeq ($(HC_UNIT),hc_tage)
export VERILOG_TOP_PARAMS = BIM_ROWS 128 BIM_ROW_W 7 TAGE_ROWS 256 TAGE_ROW_W 8
endif
