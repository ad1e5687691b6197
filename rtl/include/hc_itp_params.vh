// Indirect-target predictor parameters and field layouts
// Included inside module bodies next to hc_params.vh. Sizes that also size
// ports take their values from hc_widths.vh.
`include "hc_widths.vh"

// Tables
localparam integer HC_ITP_TABLES    = `HC_ITP_TABLES;
localparam integer HC_ITP_ROWS      = `HC_ITP_ROWS;
localparam integer HC_ITP_IDX_W     = `HC_ITP_IDX_W;
localparam integer HC_ITP_TAG_W     = 12;
localparam integer HC_ITP_CONF_W    = 2;
localparam integer HC_ITP_TGT_W     = 47;  // target pc[47:1]
localparam integer HC_ITP_ENTRY_W   = `HC_ITP_ENTRY_W;
localparam integer HC_ITP_NUM_W     = 3;   // table number, 0 for none
localparam integer HC_ITP_FIRST_BPU_TABLE = 2;  // table j hashes BPU table j+1

// Entry layout
localparam integer HC_IE_TGT_LSB    = 0;
localparam integer HC_IE_TAG_LSB    = 47;
localparam integer HC_IE_TID_LSB    = 59;
localparam integer HC_IE_CONF_LSB   = 61;
localparam integer HC_IE_U_BIT      = 63;

// Per-handle record, written at s3 and read at retire
localparam integer HC_IR_EN_BIT     = 0;
localparam integer HC_IR_HIT_LSB    = 1;    // bit j-1: table j hit
localparam integer HC_IR_PROV_LSB   = 6;    // provider number, 0 for none
localparam integer HC_IR_ALT_LSB    = 9;    // alternate number, 0 for none
localparam integer HC_IR_IDX_LSB    = 12;   // 9 bits per table
localparam integer HC_IR_TAG_LSB    = 57;   // 12 bits per table
localparam integer HC_IR_CONF_LSB   = 117;  // 2 bits per table
localparam integer HC_IR_U_LSB      = 127;  // 1 bit per table
localparam integer HC_IR_PTGT_LSB   = 132;  // provider target pc[47:1]
localparam integer HC_IR_ATGT_LSB   = 179;  // alternate target pc[47:1]
localparam integer HC_IR_USED_LSB   = 226;  // next PC the BPU used, pc[47:1]
localparam integer HC_IR_IND_BIT    = 273;  // block ends at an indirect slot
localparam integer HC_ITP_RECORD_W  = `HC_ITP_RECORD_W;
localparam integer HC_ITP_HANDLES   = 64;

// Training
localparam integer HC_ITP_WBUF_PACKETS = 4;
localparam integer HC_ITP_RECENT       = 4;
localparam [15:0]  HC_ITP_LFSR_SEED    = 16'hB5AD;
localparam [15:0]  HC_ITP_LFSR_TAPS    = 16'hB400;
localparam integer HC_ITP_SWEEP_ROWS   = 512;

// Write sources, as seen by the observation points
localparam [1:0] HC_ITP_SRC_BUFFER = 2'd0;
localparam [1:0] HC_ITP_SRC_AGE    = 2'd1;
localparam [1:0] HC_ITP_SRC_INIT   = 2'd2;

// Register map (byte addresses)
localparam [11:0] HC_ITP_REG_ID          = 12'h000;
localparam [11:0] HC_ITP_REG_CTRL        = 12'h004;
localparam [11:0] HC_ITP_REG_AGE_PERIOD  = 12'h008;
localparam [11:0] HC_ITP_REG_STATUS      = 12'h00C;
localparam [11:0] HC_ITP_REG_THREAD_BASE = 12'h100;
localparam [11:0] HC_ITP_REG_THREAD_STEP = 12'h020;
localparam [11:0] HC_ITP_REG_IND         = 12'h000;
localparam [11:0] HC_ITP_REG_MISP        = 12'h008;
localparam [11:0] HC_ITP_REG_USED        = 12'h010;
localparam [11:0] HC_ITP_REG_OVERRIDES   = 12'h180;
localparam [11:0] HC_ITP_REG_ALLOCS      = 12'h188;
localparam [11:0] HC_ITP_REG_ALLOC_FAIL  = 12'h190;
localparam [11:0] HC_ITP_REG_DROPPED     = 12'h198;
localparam [11:0] HC_ITP_REG_NO_RECORD   = 12'h1A0;
localparam [31:0] HC_ITP_ID_VALUE        = 32'h4843_4954;
localparam integer HC_ITP_CTRL_EN        = 0;
localparam integer HC_ITP_CTRL_AGE_EN    = 1;
localparam [1:0]   HC_ITP_CTRL_RESET     = 2'b11;
localparam [4:0]   HC_ITP_AGE_PERIOD_RESET = 5'd10;
localparam integer HC_ITP_STATUS_SWEEP   = 0;
localparam integer HC_ITP_STATUS_AGE     = 1;
