// Direction predictor and the s2 and s3 stages
//
// The bimodal base is read in s0 next to the BTB, and in s1 we hand the
// block's 4-bit entry to the BTB slot logic. The block then moves through s2,
// where the final prediction is made, and s3, where it is written into the
// FTQ. Until the tagged tables are built the final prediction is the fast one.
module hc_tage (
    input wire clk,
    input wire rst_n,

    // s0 lookup
    input  wire        grant_valid_s0,
    input  wire [ 1:0] grant_tid_s0,
    input  wire [26:5] grant_pc_s0,
    output wire        bim_rd_en_s0,
    output wire [ 8:0] bim_rd_row_s0,

    // training writes
    input wire        bim_wr_en,
    input wire [ 8:0] bim_wr_row,
    input wire [63:0] bim_wr_data,
    input wire [63:0] bim_wr_mask,

    // s1 block from the BTB
    input  wire        valid_s1,
    input  wire [ 1:0] tid_s1,
    input  wire [47:1] pc_s1,
    input  wire [ 3:0] end_offset_s1,
    input  wire        taken_s1,
    input  wire [47:1] next_pc_s1,
    input  wire [ 1:0] slot_valid_s1,
    input  wire [ 7:0] slot_offset_s1,
    input  wire [ 5:0] slot_type_s1,
    input  wire [ 1:0] slot_rvc_s1,
    input  wire [ 1:0] slot_taken_s1,
    input  wire        hit_s1,
    input  wire [ 1:0] hit_way_s1,
    input  wire [ 3:0] way_valid_s1,
    input  wire [76:0] hit_entry_s1,
    input  wire [ 1:0] slot_phys_s1,
    output wire [ 1:0] bim_direction_s1,

    // pre-block history and return stack of the s1 thread
    input wire [ 9:0] head_s1,
    input wire [15:0] path_s1,
    input wire [ 3:0] ras_ptr_s1,
    input wire [47:1] ras_top_s1,

    // kills
    input wire       repair_valid,
    input wire [1:0] repair_tid,

    // blocks in flight
    output reg       valid_s2,
    output reg [1:0] tid_s2,
    output reg       valid_s3,
    output reg [1:0] tid_s3,

    // FTQ allocation
    output wire         alloc_valid_s3,
    output wire [  1:0] alloc_tid_s3,
    output wire [116:0] alloc_payload_s3,
    output wire [143:0] alloc_ckpt_s3,
    output wire [475:0] alloc_snap_s3
);

  `include "hc_params.vh"

  localparam integer PcWidth = HC_VADDR_W - 1;

  wire [ HC_BIM_DATA_W-1:0] bim_row_s1;
  wire [HC_BIM_ENTRY_W-1:0] bim_entry_s1;
  reg  [               3:0] bim_select_s1;
  wire                      kill_s1;
  wire                      kill_s2;
  wire                      kill_s3;

  wire [  HC_PAYLOAD_W-1:0] payload_s1;
  wire [     HC_CKPT_W-1:0] ckpt_s1;
  wire [     HC_SNAP_W-1:0] snap_s1;
  reg  [  HC_PAYLOAD_W-1:0] payload_s2;
  reg  [     HC_CKPT_W-1:0] ckpt_s2;
  reg  [     HC_SNAP_W-1:0] snap_s2;
  reg  [  HC_PAYLOAD_W-1:0] payload_s3;
  reg  [     HC_CKPT_W-1:0] ckpt_s3;
  reg  [     HC_SNAP_W-1:0] snap_s3;

  // Bimodal base
  // Row is bim_idx[12:4] and entry is bim_idx[3:0] of the spec's index
  // {pc[15:5] ^ pc[26:16], tid}.
  assign bim_rd_en_s0  = grant_valid_s0;
  assign bim_rd_row_s0 = grant_pc_s0[15:7] ^ grant_pc_s0[26:18];

  hc_ram_1r1w #(
      .DEPTH (HC_BIM_ROWS),
      .WIDTH (HC_BIM_DATA_W),
      .ADDR_W(HC_BIM_ROW_W)
  ) u_bim_ram (
      .clk    (clk),
      .rd_en  (bim_rd_en_s0),
      .rd_addr(bim_rd_row_s0),
      .rd_data(bim_row_s1),
      .wr_en  (bim_wr_en),
      .wr_addr(bim_wr_row),
      .wr_data(bim_wr_data),
      .wr_mask(bim_wr_mask)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bim_select_s1 <= 4'd0;
    end else begin
      bim_select_s1 <= {grant_pc_s0[6:5] ^ grant_pc_s0[17:16], grant_tid_s0};
    end
  end

  assign bim_entry_s1 = bim_row_s1[HC_BIM_ENTRY_W*bim_select_s1+:HC_BIM_ENTRY_W];
  assign bim_direction_s1 = {bim_entry_s1[3], bim_entry_s1[1]};

  // FTQ bundles
  assign payload_s1[HC_PL_START_LSB+:PcWidth] = pc_s1;
  assign payload_s1[HC_PL_END_LSB+:HC_OFFSET_W] = end_offset_s1;
  assign payload_s1[HC_PL_TAKEN_BIT] = taken_s1;
  assign payload_s1[HC_PL_NEXT_LSB+:PcWidth] = next_pc_s1;
  assign payload_s1[HC_PL_SVALID_LSB+:HC_SLOTS] = slot_valid_s1;
  assign payload_s1[HC_PL_SOFF_LSB+:2*HC_OFFSET_W] = slot_offset_s1;
  assign payload_s1[HC_PL_STYPE_LSB+:2*HC_TYPE_W] = slot_type_s1;
  assign payload_s1[HC_PL_STAKEN_LSB+:HC_SLOTS] = slot_taken_s1;

  assign ckpt_s1[HC_CK_HEAD_LSB+:HC_GHR_PTR_W] = head_s1;
  assign ckpt_s1[HC_CK_PATH_LSB+:HC_PATH_W] = path_s1;
  assign ckpt_s1[HC_CK_START_LSB+:PcWidth] = pc_s1;
  assign ckpt_s1[HC_CK_SVALID_LSB+:HC_SLOTS] = slot_valid_s1;
  assign ckpt_s1[HC_CK_SOFF_LSB+:2*HC_OFFSET_W] = slot_offset_s1;
  assign ckpt_s1[HC_CK_STYPE_LSB+:2*HC_TYPE_W] = slot_type_s1;
  assign ckpt_s1[HC_CK_SRVC_LSB+:HC_SLOTS] = slot_rvc_s1;
  assign ckpt_s1[HC_CK_STAKEN_LSB+:HC_SLOTS] = slot_taken_s1;
  assign ckpt_s1[HC_CK_RASPTR_LSB+:HC_RAS_PTR_W] = ras_ptr_s1;
  assign ckpt_s1[HC_CK_RASTOP_LSB+:PcWidth] = ras_top_s1;

  assign snap_s1[HC_SN_HIT_BIT] = hit_s1;
  assign snap_s1[HC_SN_WAY_LSB+:2] = hit_way_s1;
  assign snap_s1[HC_SN_VALIDS_LSB+:HC_BTB_WAYS] = way_valid_s1;
  assign snap_s1[HC_SN_ENTRY_LSB+:HC_BTB_ENTRY_W] = hit_entry_s1;
  assign snap_s1[HC_SN_BIM_LSB+:HC_BIM_ENTRY_W] = bim_entry_s1;
  assign snap_s1[HC_SN_PHYS_LSB+:HC_SLOTS] = slot_phys_s1;
  assign snap_s1[HC_SN_SVALID_LSB+:HC_SLOTS] = slot_valid_s1;
  assign snap_s1[HC_SN_START_LSB+:PcWidth] = pc_s1;
  assign snap_s1[HC_SNAP_W-1:HC_SN_TAGE_EN_BIT] = {(HC_SNAP_W - HC_SN_TAGE_EN_BIT) {1'b0}};

  // Kills
  // A flush being processed kills every block of its thread still in s1 to s3.
  assign kill_s1 = repair_valid && (repair_tid == tid_s1);
  assign kill_s2 = repair_valid && (repair_tid == tid_s2);
  assign kill_s3 = repair_valid && (repair_tid == tid_s3);

  // s2, final prediction
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2   <= 1'b0;
      tid_s2     <= 2'd0;
      payload_s2 <= {HC_PAYLOAD_W{1'b0}};
      ckpt_s2    <= {HC_CKPT_W{1'b0}};
      snap_s2    <= {HC_SNAP_W{1'b0}};
    end else begin
      valid_s2   <= valid_s1 && !kill_s1;
      tid_s2     <= tid_s1;
      payload_s2 <= payload_s1;
      ckpt_s2    <= ckpt_s1;
      snap_s2    <= snap_s1;
    end
  end

  // s3, FTQ write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3   <= 1'b0;
      tid_s3     <= 2'd0;
      payload_s3 <= {HC_PAYLOAD_W{1'b0}};
      ckpt_s3    <= {HC_CKPT_W{1'b0}};
      snap_s3    <= {HC_SNAP_W{1'b0}};
    end else begin
      valid_s3   <= valid_s2 && !kill_s2;
      tid_s3     <= tid_s2;
      payload_s3 <= payload_s2;
      ckpt_s3    <= ckpt_s2;
      snap_s3    <= snap_s2;
    end
  end

  assign alloc_valid_s3 = valid_s3 && !kill_s3;
  assign alloc_tid_s3 = tid_s3;
  assign alloc_payload_s3 = payload_s3;
  assign alloc_ckpt_s3 = ckpt_s3;
  assign alloc_snap_s3 = snap_s3;

endmodule
