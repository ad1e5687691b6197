// Hogchoker-BPU shared parameters and field layouts
// Included inside module bodies, so everything here is a localparam. Sizes
// that also size ports take their values from hc_widths.vh.
`include "hc_widths.vh"

// Threads and addresses
localparam integer HC_THREADS      = 4;
localparam integer HC_TID_W        = 2;
localparam integer HC_VADDR_W      = `HC_VADDR_W;
localparam integer HC_OFFSET_W     = 4;   // halfword offset in a 32-byte window
localparam integer HC_WINDOW_LSB   = 5;
localparam integer HC_SLOTS        = `HC_SLOTS;
localparam integer HC_RETIRE_CNT_W = 5;   // 0 to 16 instructions

// Branch types
localparam [2:0] HC_TYPE_COND    = 3'd0;
localparam [2:0] HC_TYPE_JUMP    = 3'd1;
localparam [2:0] HC_TYPE_CALL    = 3'd2;
localparam [2:0] HC_TYPE_RET     = 3'd3;
localparam [2:0] HC_TYPE_IND     = 3'd4;
localparam [2:0] HC_TYPE_INDCALL = 3'd5;
localparam integer HC_TYPE_W     = 3;

// Flush kinds
localparam [1:0] HC_FLUSH_MISPREDICT = 2'd0;
localparam [1:0] HC_FLUSH_REPLAY     = 2'd1;
localparam [1:0] HC_FLUSH_RESTART    = 2'd2;
localparam [1:0] HC_FLUSH_NOTBRANCH  = 2'd3;
localparam integer HC_FLUSH_KIND_W   = 2;

// BTB geometry
localparam integer HC_BTB_WAYS     = `HC_BTB_WAYS;
localparam integer HC_BTB_SETS     = `HC_BTB_SETS;
localparam integer HC_BTB_SET_W    = `HC_BTB_SET_W;
localparam integer HC_BTB_TAG_W    = 12;

// BTB slot layout
localparam integer HC_SLOT_TGT_LSB   = 0;
localparam integer HC_SLOT_TGT_W     = 20;  // target bits [20:1]
localparam integer HC_SLOT_DELTA_LSB = 20;
localparam integer HC_SLOT_DELTA_W   = 2;
localparam integer HC_SLOT_RVC_BIT   = 22;
localparam integer HC_SLOT_TYPE_LSB  = 23;
localparam integer HC_SLOT_OFF_LSB   = 26;
localparam integer HC_SLOT_VALID_BIT = 30;
localparam integer HC_SLOT_W         = `HC_SLOT_W;

// Region delta of a stored target (bits 47:21 against the block's)
localparam [1:0] HC_DELTA_SAME = 2'b00;
localparam [1:0] HC_DELTA_NEXT = 2'b01;
localparam [1:0] HC_DELTA_PREV = 2'b11;
localparam [1:0] HC_DELTA_FAR  = 2'b10;  // indirect slot, target out of reach
localparam integer HC_REGION_LSB = 21;

// BTB entry layout
localparam integer HC_BTB_SLOT0_LSB = 0;
localparam integer HC_BTB_SLOT1_LSB = 31;
localparam integer HC_BTB_TAG_LSB   = 62;
localparam integer HC_BTB_TID_LSB   = 74;
localparam integer HC_BTB_VALID_BIT = 76;
localparam integer HC_BTB_ENTRY_W   = `HC_BTB_ENTRY_W;

// Bimodal base: 8,192 entries of two 2-bit counters, 16 entries per 64-bit row
localparam integer HC_BIM_IDX_W     = 13;
localparam integer HC_BIM_ROWS      = `HC_BIM_ROWS;
localparam integer HC_BIM_ROW_W     = `HC_BIM_ROW_W;
localparam integer HC_BIM_ENTRY_W   = 4;
localparam integer HC_BIM_DATA_W    = `HC_BIM_DATA_W;
localparam [1:0]   HC_CTR2_INIT     = 2'b01;
localparam [1:0]   HC_CTR2_NEW      = 2'b10;

// Tagged tables
localparam integer HC_TAGE_TABLES   = `HC_TAGE_TABLES;
localparam integer HC_TAGE_ENTRIES  = 2048;
localparam integer HC_TAGE_IDX_W    = `HC_TAGE_IDX_W;
localparam integer HC_TAGE_TAG_W    = `HC_TAGE_TAG_W;
localparam integer HC_TAGE_CTR_W    = 3;
localparam integer HC_TAGE_U_W      = 2;
localparam integer HC_TAGE_ENTRY_W  = `HC_TAGE_ENTRY_W;
localparam integer HC_TAGE_ROWS     = `HC_TAGE_ROWS;
localparam integer HC_TAGE_ROW_W    = `HC_TAGE_ROW_W;
localparam integer HC_TAGE_DATA_W   = `HC_TAGE_DATA_W;
localparam integer HC_HIST_LEN_1    = 5;
localparam integer HC_HIST_LEN_2    = 11;
localparam integer HC_HIST_LEN_3    = 25;
localparam integer HC_HIST_LEN_4    = 57;
localparam integer HC_HIST_LEN_5    = 127;
localparam integer HC_HIST_LEN_6    = 285;
localparam integer HC_HIST_LEN_7    = 640;

// Tagged entry layout
localparam integer HC_TE_CTR0_LSB   = 0;
localparam integer HC_TE_CTR1_LSB   = 3;
localparam integer HC_TE_U_LSB      = 6;
localparam integer HC_TE_TAG_LSB    = 8;
localparam integer HC_TE_TID_LSB    = 20;
localparam [21:0]  HC_TE_INIT       = 22'h00001B;
localparam [2:0]   HC_CTR3_WEAK_NT  = 3'd3;
localparam [2:0]   HC_CTR3_WEAK_T   = 3'd4;
localparam integer HC_TAGE_NUM_W    = 3;   // table number, 0 for none or bimodal
localparam integer HC_USEALT_W      = 4;
localparam [3:0]   HC_USEALT_RESET  = 4'd8;

// Folded histories, packed table by table (table i at bits (i-1)*W)
localparam integer HC_FOLD_IDX_W    = 11;
localparam integer HC_FOLD_TAG1_W   = 12;
localparam integer HC_FOLD_TAG2_W   = 11;
localparam integer HC_FOLD_IDX_LSB  = 0;
localparam integer HC_FOLD_TAG1_LSB = 77;
localparam integer HC_FOLD_TAG2_LSB = 161;
localparam integer HC_FOLDS_W       = `HC_FOLDS_W;
localparam integer HC_OUTGOING_W    = 14;  // bit 2*(i-1)+k: bit leaving table i on push k

// Global and path history
localparam integer HC_GHR_BITS      = 1024;
localparam integer HC_GHR_PTR_W     = 10;
localparam integer HC_PATH_W        = 16;

// Fetch-target queue
localparam integer HC_FTQ_ENTRIES      = 64;
localparam integer HC_FTQ_IDX_W        = 6;
localparam integer HC_FTQ_THREAD_MAX   = 32;
localparam integer HC_FTQ_RESERVED     = 8;
localparam integer HC_FTQ_CNT_W        = 7;

// Return stack
localparam integer HC_RAS_DEPTH     = 16;
localparam integer HC_RAS_PTR_W     = 4;

// Training
localparam integer HC_WBUF_PACKETS  = 4;
localparam integer HC_RECENT_ROWS   = 8;
localparam [15:0]  HC_LFSR_SEED     = 16'hACE1;
localparam [15:0]  HC_LFSR_TAPS     = 16'hB400;
localparam integer HC_SWEEP_ROWS    = 1024;
localparam integer HC_WAIT_LIMIT    = 4;   // blocked cycles before an empty grant

// Register map (byte addresses)
localparam integer HC_APB_ADDR_W      = 12;
localparam [11:0]  HC_REG_ID          = 12'h000;
localparam [11:0]  HC_REG_CTRL        = 12'h004;
localparam [11:0]  HC_REG_AGE_PERIOD  = 12'h008;
localparam [11:0]  HC_REG_STATUS      = 12'h00C;
localparam [11:0]  HC_REG_THREAD_BASE = 12'h100;
localparam [11:0]  HC_REG_THREAD_STEP = 12'h020;
localparam [11:0]  HC_REG_RETIRED     = 12'h000;
localparam [11:0]  HC_REG_COND       = 12'h008;
localparam [11:0]  HC_REG_MISP        = 12'h010;
localparam [11:0]  HC_REG_DROPPED     = 12'h180;
localparam [11:0]  HC_REG_OVERRIDES   = 12'h188;
localparam [11:0]  HC_REG_PROTO_ERR   = 12'h190;
localparam [31:0]  HC_ID_VALUE        = 32'h4843_4250;
localparam integer HC_CTRL_PRED_EN    = 0;
localparam integer HC_CTRL_TAGE_EN    = 1;
localparam integer HC_CTRL_RAS_EN     = 2;
localparam integer HC_CTRL_AGE_EN     = 3;
localparam [3:0]   HC_CTRL_RESET      = 4'b1111;
localparam [4:0]   HC_AGE_PERIOD_RESET = 5'd18;
localparam integer HC_STATUS_SWEEP    = 0;
localparam integer HC_STATUS_ERR_HANDLE = 1;
localparam integer HC_STATUS_ERR_ORDER  = 2;

// Fetch payload, written at s3 and read by the fetch side
localparam integer HC_PL_START_LSB   = 0;    // start_pc[47:1]
localparam integer HC_PL_END_LSB     = 47;
localparam integer HC_PL_TAKEN_BIT   = 51;
localparam integer HC_PL_NEXT_LSB    = 52;   // next_pc[47:1]
localparam integer HC_PL_SVALID_LSB  = 99;
localparam integer HC_PL_SOFF_LSB    = 101;
localparam integer HC_PL_STYPE_LSB   = 109;
localparam integer HC_PL_STAKEN_LSB  = 115;
localparam integer HC_PAYLOAD_W      = `HC_PAYLOAD_W;

// Repair checkpoint, written at s3 and read at flush
localparam integer HC_CK_HEAD_LSB    = 0;
localparam integer HC_CK_PATH_LSB    = 10;
localparam integer HC_CK_START_LSB   = 26;   // start_pc[47:1]
localparam integer HC_CK_SVALID_LSB  = 73;
localparam integer HC_CK_SOFF_LSB    = 75;
localparam integer HC_CK_STYPE_LSB   = 83;
localparam integer HC_CK_SRVC_LSB    = 89;
localparam integer HC_CK_STAKEN_LSB  = 91;
localparam integer HC_CK_RASPTR_LSB  = 93;
localparam integer HC_CK_RASTOP_LSB  = 97;   // ras_top[47:1]
localparam integer HC_CKPT_W         = `HC_CKPT_W;

// Training snapshot, written at s3 and read at retire
localparam integer HC_SN_HIT_BIT     = 0;
localparam integer HC_SN_WAY_LSB     = 1;
localparam integer HC_SN_VALIDS_LSB  = 3;
localparam integer HC_SN_ENTRY_LSB   = 7;
localparam integer HC_SN_BIM_LSB     = 84;
localparam integer HC_SN_PHYS_LSB    = 88;   // bit i: physical slot of block slot i
localparam integer HC_SN_SVALID_LSB  = 90;
localparam integer HC_SN_START_LSB   = 92;   // start_pc[47:1]
localparam integer HC_SN_TAGE_EN_BIT = 139;
localparam integer HC_SN_THIT_LSB    = 140;  // bit i-1: table i hit
localparam integer HC_SN_PROV_LSB    = 147;  // provider number, 0 for none
localparam integer HC_SN_ALT_LSB     = 150;  // alternate number, 0 for bimodal
localparam integer HC_SN_PDIR_LSB    = 153;  // per block slot
localparam integer HC_SN_ADIR_LSB    = 155;
localparam integer HC_SN_NEWP_LSB    = 157;
localparam integer HC_SN_FDIR_LSB    = 159;
localparam integer HC_SN_TIDX_LSB    = 161;  // 11 bits per table
localparam integer HC_SN_TTAG_LSB    = 238;  // 12 bits per table
localparam integer HC_SN_TENT_LSB    = 322;  // 22 bits per table
localparam integer HC_SNAP_W         = `HC_SNAP_W;

// Flush record, written at flush and read at retire
localparam integer HC_RC_KIND_LSB    = 0;
localparam integer HC_RC_OFF_LSB     = 2;
localparam integer HC_RC_TYPE_LSB    = 6;
localparam integer HC_RC_RVC_BIT     = 9;
localparam integer HC_RC_TAKEN_BIT   = 10;
localparam integer HC_RC_PC_LSB      = 11;   // redirect_pc[47:1]
localparam integer HC_REC_W          = `HC_REC_W;
