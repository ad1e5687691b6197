// Sizes that set module port widths
`ifndef HC_WIDTHS_VH
`define HC_WIDTHS_VH

// Threads, addresses and slots
`define HC_THREADS           4
`define HC_VADDR_W           48
`define HC_SLOTS             2

// BTB
`define HC_BTB_WAYS          4
`define HC_BTB_SETS          1024
`define HC_BTB_SET_W         10
`define HC_SLOT_W            31
`define HC_BTB_ENTRY_W       77

// Bimodal base
`define HC_BIM_ROWS          512
`define HC_BIM_ROW_W         9
`define HC_BIM_DATA_W        64

// Tagged tables
`define HC_TAGE_TABLES       7
`define HC_TAGE_IDX_W        11
`define HC_TAGE_TAG_W        12
`define HC_TAGE_ENTRY_W      22
`define HC_TAGE_ROWS         1024
`define HC_TAGE_ROW_W        10
`define HC_TAGE_DATA_W       44
`define HC_FOLDS_W           238

// FTQ records
`define HC_PAYLOAD_W         117
`define HC_CKPT_W            144
`define HC_SNAP_W            476
`define HC_REC_W             58
`define HC_FTQ_CNT_W         7

// Packed groups
// Slots, ways and tables sit side by side, number i at bits i*W.
`define HC_BTB_SLOTS_W       (`HC_SLOTS * `HC_SLOT_W)
`define HC_BTB_ENTRY_ALL_W   (`HC_BTB_WAYS * `HC_BTB_ENTRY_W)
`define HC_WIN_TARGET_W      (`HC_SLOTS * (`HC_VADDR_W - 1))
`define HC_TAGE_IDX_ALL_W    (`HC_TAGE_TABLES * `HC_TAGE_IDX_W)
`define HC_TAGE_TAG_ALL_W    (`HC_TAGE_TABLES * `HC_TAGE_TAG_W)
`define HC_TAGE_ENTRY_ALL_W  (`HC_TAGE_TABLES * `HC_TAGE_ENTRY_W)
`define HC_TAGE_ROW_ALL_W    (`HC_TAGE_TABLES * `HC_TAGE_ROW_W)
`define HC_TAGE_DATA_ALL_W   (`HC_TAGE_TABLES * `HC_TAGE_DATA_W)
`define HC_THREAD_ENTRIES_W  (`HC_THREADS * `HC_FTQ_CNT_W)

// Indirect-target predictor
`define HC_ITP_TABLES        5
`define HC_ITP_ROWS          512
`define HC_ITP_IDX_W         9
`define HC_ITP_ENTRY_W       64
`define HC_ITP_RECORD_W      274
`define HC_ITP_IDX_ALL_W     (`HC_ITP_TABLES * `HC_ITP_IDX_W)
`define HC_ITP_ENTRY_ALL_W   (`HC_ITP_TABLES * `HC_ITP_ENTRY_W)

`endif
