// Direction predictor and the s2 and s3 stages
//
// The bimodal base is read in s0 next to the BTB and feeds the fast
// prediction in s1. In the same s1 we hash the block into the seven tagged
// tables and read them, and in s2 the final block is rebuilt from the tagged
// directions and registered with its override flag. In s3 the block goes into
// the FTQ, and an override kills the thread's younger blocks and redirects it.
// A block that ends at an indirect slot takes the indirect-target predictor's
// target in s3, and a new target overrides the block like a new direction.

`include "hc_widths.vh"

module hc_tage #(
    // Fewer rows than HC_BIM_ROWS and HC_TAGE_ROWS are for layout only. Each
    // RAM is then addressed by the low bits of its full-size row index.
    parameter integer BIM_ROWS   = `HC_BIM_ROWS,
    parameter integer BIM_ROW_W  = `HC_BIM_ROW_W,
    parameter integer TAGE_ROWS  = `HC_TAGE_ROWS,
    parameter integer TAGE_ROW_W = `HC_TAGE_ROW_W
) (
    input wire clk,
    input wire rst_n,

    input wire ctrl_tage_en,

    // s0 lookup
    input  wire                 grant_valid_s0,
    input  wire [          1:0] grant_tid_s0,
    input  wire [         26:5] grant_pc_s0,
    output wire                 bim_rd_en_s0,
    output wire [BIM_ROW_W-1:0] bim_rd_row_s0,

    // training writes
    input wire                      bim_wr_en,
    input wire [     BIM_ROW_W-1:0] bim_wr_row,
    input wire [`HC_BIM_DATA_W-1:0] bim_wr_data,
    input wire [`HC_BIM_DATA_W-1:0] bim_wr_mask,

    input wire [6:0] tage_wr_en,
    input wire [`HC_TAGE_TABLES*TAGE_ROW_W-1:0] tage_wr_row,
    input wire [`HC_TAGE_DATA_ALL_W-1:0] tage_wr_data,
    input wire [`HC_TAGE_DATA_ALL_W-1:0] tage_wr_mask,

    // s1 block from the BTB
    input  wire                       valid_s1,
    input  wire [                1:0] tid_s1,
    input  wire [               47:1] pc_s1,
    input  wire [                3:0] end_offset_s1,
    input  wire                       taken_s1,
    input  wire                       hit_s1,
    input  wire [                1:0] hit_way_s1,
    input  wire [                3:0] way_valid_s1,
    input  wire [`HC_BTB_ENTRY_W-1:0] hit_entry_s1,
    output wire [                1:0] bim_direction_s1,

    // window slots of the s1 block, in offset order
    input wire [1:0] win_valid_s1,
    input wire [7:0] win_offset_s1,
    input wire [5:0] win_type_s1,
    input wire [1:0] win_rvc_s1,
    input wire [1:0] win_phys_s1,
    input wire [`HC_WIN_TARGET_W-1:0] win_target_s1,

    // pre-block history and return stack of the s1 thread
    input wire [9:0] head_s1,
    input wire [15:0] path_s1,
    input wire [`HC_FOLDS_W-1:0] fold_s1,
    input wire [3:0] ras_ptr_s1,
    input wire [47:1] ras_top_s1,

    // tagged read of the s1 block
    output wire                                  tage_rd_en_s1,
    output wire [`HC_TAGE_TABLES*TAGE_ROW_W-1:0] tage_rd_row_s1,

    input wire [15:0] usealt_ctr,

    // kills
    input wire       repair_valid,
    input wire [1:0] repair_tid,

    // indirect-target prediction for the s3 block
    input wire        itp_hit_s3,
    input wire [47:1] itp_target_s3,

    // blocks in flight
    output reg       valid_s2,
    output reg [1:0] tid_s2,
    output reg       valid_s3,
    output reg [1:0] tid_s3,

    // indirect end and indirect override of the s3 block
    output wire ind_end_s3,
    output wire ind_override_s3,

    // override
    output wire        ovr_valid_s3,
    output wire [ 1:0] ovr_tid_s3,
    output wire [47:1] ovr_next_pc_s3,
    output wire [ 1:0] ovr_push_count_s3,
    output wire [ 1:0] ovr_push_bits_s3,
    output wire        ovr_path_shift_s3,
    output wire [ 1:0] ovr_path_bits_s3,

    // FTQ allocation
    output wire                     alloc_valid_s3,
    output wire [              1:0] alloc_tid_s3,
    output wire [`HC_PAYLOAD_W-1:0] alloc_payload_s3,
    output wire [   `HC_CKPT_W-1:0] alloc_ckpt_s3,
    output wire [   `HC_SNAP_W-1:0] alloc_snap_s3
);

  `include "hc_params.vh"

  localparam integer PcWidth = HC_VADDR_W - 1;
  localparam integer IndexWidth = HC_TAGE_TABLES * HC_TAGE_IDX_W;
  localparam integer TagWidth = HC_TAGE_TABLES * HC_TAGE_TAG_W;
  localparam integer RowsWidth = HC_TAGE_TABLES * HC_TAGE_DATA_W;
  localparam integer EntriesWidth = HC_TAGE_TABLES * HC_TAGE_ENTRY_W;
  localparam integer TargetWidth = HC_SLOTS * PcWidth;
  localparam integer LookupWidth = HC_SN_BIM_LSB + HC_BIM_ENTRY_W;

  wire [HC_BIM_DATA_W-1:0] bim_row_s1;
  wire [HC_BIM_ENTRY_W-1:0] bim_entry_s1;
  reg [3:0] bim_select_s1;
  wire kill_s1;
  wire kill_s2;
  wire kill_s3;

  // s1 hashes
  wire [IndexWidth-1:0] index_s1;
  wire [TagWidth-1:0] tag_s1;
  wire [LookupWidth-1:0] lookup_s1;

  // s2 block
  reg [47:1] pc_s2;
  reg [HC_OFFSET_W-1:0] fast_end_offset_s2;
  reg fast_taken_s2;
  reg [HC_GHR_PTR_W-1:0] head_s2;
  reg [HC_PATH_W-1:0] path_s2;
  reg [HC_RAS_PTR_W-1:0] ras_ptr_s2;
  reg [47:1] ras_top_s2;
  reg [LookupWidth-1:0] lookup_s2;
  reg tage_en_s2;
  reg [IndexWidth-1:0] index_s2;
  reg [TagWidth-1:0] tag_s2;
  reg [HC_SLOTS-1:0] win_valid_s2;
  reg [HC_SLOTS*HC_OFFSET_W-1:0] win_offset_s2;
  reg [HC_SLOTS*HC_TYPE_W-1:0] win_type_s2;
  reg [HC_SLOTS-1:0] win_rvc_s2;
  reg [HC_SLOTS-1:0] win_phys_s2;
  reg [TargetWidth-1:0] win_target_s2;
  wire [RowsWidth-1:0] rows_s2;
  wire [HC_TAGE_TABLES-1:0] index_low_s2;

  // s2 final prediction
  wire [HC_TAGE_TABLES-1:0] tage_hit_s2;
  wire [EntriesWidth-1:0] tage_entry_s2;
  wire override_s2;
  wire [HC_TAGE_NUM_W-1:0] provider_s2;
  wire [HC_TAGE_NUM_W-1:0] alternate_s2;
  wire [HC_SLOTS-1:0] provider_dir_s2;
  wire [HC_SLOTS-1:0] alternate_dir_s2;
  wire [HC_SLOTS-1:0] new_provider_s2;
  wire [HC_SLOTS-1:0] final_dir_s2;
  wire [HC_OFFSET_W-1:0] end_offset_s2;
  wire taken_s2;
  wire ind_end_s2;
  wire [PcWidth-1:0] next_pc_s2;
  wire [HC_SLOTS-1:0] slot_valid_s2;
  wire [HC_SLOTS*HC_OFFSET_W-1:0] slot_offset_s2;
  wire [HC_SLOTS*HC_TYPE_W-1:0] slot_type_s2;
  wire [HC_SLOTS-1:0] slot_rvc_s2;
  wire [HC_SLOTS-1:0] slot_taken_s2;
  wire [HC_SLOTS-1:0] slot_phys_s2;
  wire [1:0] push_count_s2;
  wire [1:0] push_bits_s2;
  wire path_shift_s2;
  wire [1:0] path_bits_s2;

  wire [HC_PAYLOAD_W-1:0] payload_s2;
  wire [HC_CKPT_W-1:0] ckpt_s2;
  wire [HC_SNAP_W-1:0] snap_s2;

  // s3 block
  reg [HC_PAYLOAD_W-1:0] payload_s3;
  reg [HC_CKPT_W-1:0] ckpt_s3;
  reg [HC_SNAP_W-1:0] snap_s3;
  reg override_s3;
  reg indirect_s3;
  reg [1:0] push_count_s3;
  reg [1:0] push_bits_s3;
  reg path_shift_s3;
  reg [1:0] path_bits_s3;

  // Bimodal base
  // Row is bim_idx[12:4] and entry is bim_idx[3:0] of the spec's index
  // {pc[15:5] ^ pc[26:16], tid}.
  assign bim_rd_en_s0  = grant_valid_s0;
  assign bim_rd_row_s0 = grant_pc_s0[BIM_ROW_W+6:7] ^ grant_pc_s0[BIM_ROW_W+17:18];

  hc_ram_1r1w #(
      .DEPTH (BIM_ROWS),
      .WIDTH (HC_BIM_DATA_W),
      .ADDR_W(BIM_ROW_W)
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

  // Tagged hashes
  hc_tage_hash u_hash (
      .pc   (pc_s1[28:5]),
      .tid  (tid_s1),
      .path (path_s1[HC_FOLD_IDX_W-1:0]),
      .folds(fold_s1),
      .index(index_s1),
      .tag  (tag_s1)
  );

  // Tagged tables
  // A block killed in s1 still reads. This keeps the late kill off the RAM
  // enables, and the write buffer waits on these rows all the same.
  assign tage_rd_en_s1 = valid_s1;

  genvar i;
  generate
    for (i = 0; i < HC_TAGE_TABLES; i = i + 1) begin : g_table
      assign tage_rd_row_s1[TAGE_ROW_W*i+:TAGE_ROW_W] = index_s1[HC_TAGE_IDX_W*i+1+:TAGE_ROW_W];
      assign index_low_s2[i] = index_s2[HC_TAGE_IDX_W*i];

      hc_ram_1r1w #(
          .DEPTH (TAGE_ROWS),
          .WIDTH (HC_TAGE_DATA_W),
          .ADDR_W(TAGE_ROW_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (tage_rd_en_s1),
          .rd_addr(tage_rd_row_s1[TAGE_ROW_W*i+:TAGE_ROW_W]),
          .rd_data(rows_s2[HC_TAGE_DATA_W*i+:HC_TAGE_DATA_W]),
          .wr_en  (tage_wr_en[i]),
          .wr_addr(tage_wr_row[TAGE_ROW_W*i+:TAGE_ROW_W]),
          .wr_data(tage_wr_data[HC_TAGE_DATA_W*i+:HC_TAGE_DATA_W]),
          .wr_mask(tage_wr_mask[HC_TAGE_DATA_W*i+:HC_TAGE_DATA_W])
      );
    end
  endgenerate

  // BTB lookup for the snapshot
  assign lookup_s1[HC_SN_HIT_BIT] = hit_s1;
  assign lookup_s1[HC_SN_WAY_LSB+:2] = hit_way_s1;
  assign lookup_s1[HC_SN_VALIDS_LSB+:HC_BTB_WAYS] = way_valid_s1;
  assign lookup_s1[HC_SN_ENTRY_LSB+:HC_BTB_ENTRY_W] = hit_entry_s1;
  assign lookup_s1[HC_SN_BIM_LSB+:HC_BIM_ENTRY_W] = bim_entry_s1;

  // Kills
  // A flush being processed kills every block of its thread in s1 to s3. An
  // override in s3 kills the younger blocks of its thread in s1 and s2.
  assign kill_s1 = (repair_valid && (repair_tid == tid_s1)) || (ovr_valid_s3 && (tid_s3 == tid_s1));
  assign kill_s2 = (repair_valid && (repair_tid == tid_s2)) || (ovr_valid_s3 && (tid_s3 == tid_s2));
  assign kill_s3 = repair_valid && (repair_tid == tid_s3);

  // s1 to s2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2           <= 1'b0;
      tid_s2             <= 2'd0;
      pc_s2              <= {PcWidth{1'b0}};
      fast_end_offset_s2 <= {HC_OFFSET_W{1'b0}};
      fast_taken_s2      <= 1'b0;
      head_s2            <= {HC_GHR_PTR_W{1'b0}};
      path_s2            <= {HC_PATH_W{1'b0}};
      ras_ptr_s2         <= {HC_RAS_PTR_W{1'b0}};
      ras_top_s2         <= {PcWidth{1'b0}};
      lookup_s2          <= {LookupWidth{1'b0}};
      tage_en_s2         <= 1'b0;
      index_s2           <= {IndexWidth{1'b0}};
      tag_s2             <= {TagWidth{1'b0}};
      win_valid_s2       <= {HC_SLOTS{1'b0}};
      win_offset_s2      <= {(HC_SLOTS * HC_OFFSET_W) {1'b0}};
      win_type_s2        <= {(HC_SLOTS * HC_TYPE_W) {1'b0}};
      win_rvc_s2         <= {HC_SLOTS{1'b0}};
      win_phys_s2        <= {HC_SLOTS{1'b0}};
      win_target_s2      <= {TargetWidth{1'b0}};
    end else begin
      valid_s2           <= valid_s1 && !kill_s1;
      tid_s2             <= tid_s1;
      pc_s2              <= pc_s1;
      fast_end_offset_s2 <= end_offset_s1;
      fast_taken_s2      <= taken_s1;
      head_s2            <= head_s1;
      path_s2            <= path_s1;
      ras_ptr_s2         <= ras_ptr_s1;
      ras_top_s2         <= ras_top_s1;
      lookup_s2          <= lookup_s1;
      tage_en_s2         <= ctrl_tage_en;
      index_s2           <= index_s1;
      tag_s2             <= tag_s1;
      win_valid_s2       <= win_valid_s1;
      win_offset_s2      <= win_offset_s1;
      win_type_s2        <= win_type_s1;
      win_rvc_s2         <= win_rvc_s1;
      win_phys_s2        <= win_phys_s1;
      win_target_s2      <= win_target_s1;
    end
  end

  // s2 final prediction
  hc_tage_pred u_pred (
      .rows           (rows_s2),
      .index_low      (index_low_s2),
      .tag            (tag_s2),
      .tid            (tid_s2),
      .tage_en        (tage_en_s2),
      .use_alt_ctr    (usealt_ctr[HC_USEALT_W*tid_s2+:HC_USEALT_W]),
      .bim_dir        ({lookup_s2[HC_SN_BIM_LSB+3], lookup_s2[HC_SN_BIM_LSB+1]}),
      .pc             (pc_s2[47:5]),
      .win_valid      (win_valid_s2),
      .win_offset     (win_offset_s2),
      .win_type       (win_type_s2),
      .win_rvc        (win_rvc_s2),
      .win_phys       (win_phys_s2),
      .win_target     (win_target_s2),
      .fast_end_offset(fast_end_offset_s2),
      .fast_taken     (fast_taken_s2),
      .hit            (tage_hit_s2),
      .entry          (tage_entry_s2),
      .provider       (provider_s2),
      .alternate      (alternate_s2),
      .provider_dir   (provider_dir_s2),
      .alternate_dir  (alternate_dir_s2),
      .new_provider   (new_provider_s2),
      .final_dir      (final_dir_s2),
      .end_offset     (end_offset_s2),
      .taken          (taken_s2),
      .ends_indirect  (ind_end_s2),
      .next_pc        (next_pc_s2),
      .slot_valid     (slot_valid_s2),
      .slot_offset    (slot_offset_s2),
      .slot_type      (slot_type_s2),
      .slot_rvc       (slot_rvc_s2),
      .slot_taken     (slot_taken_s2),
      .slot_phys      (slot_phys_s2),
      .push_count     (push_count_s2),
      .push_bits      (push_bits_s2),
      .path_shift     (path_shift_s2),
      .path_bits      (path_bits_s2),
      .override       (override_s2)
  );

  // FTQ bundles of the final block
  assign payload_s2[HC_PL_START_LSB+:PcWidth] = pc_s2;
  assign payload_s2[HC_PL_END_LSB+:HC_OFFSET_W] = end_offset_s2;
  assign payload_s2[HC_PL_TAKEN_BIT] = taken_s2;
  assign payload_s2[HC_PL_NEXT_LSB+:PcWidth] = next_pc_s2;
  assign payload_s2[HC_PL_SVALID_LSB+:HC_SLOTS] = slot_valid_s2;
  assign payload_s2[HC_PL_SOFF_LSB+:2*HC_OFFSET_W] = slot_offset_s2;
  assign payload_s2[HC_PL_STYPE_LSB+:2*HC_TYPE_W] = slot_type_s2;
  assign payload_s2[HC_PL_STAKEN_LSB+:HC_SLOTS] = slot_taken_s2;

  assign ckpt_s2[HC_CK_HEAD_LSB+:HC_GHR_PTR_W] = head_s2;
  assign ckpt_s2[HC_CK_PATH_LSB+:HC_PATH_W] = path_s2;
  assign ckpt_s2[HC_CK_START_LSB+:PcWidth] = pc_s2;
  assign ckpt_s2[HC_CK_SVALID_LSB+:HC_SLOTS] = slot_valid_s2;
  assign ckpt_s2[HC_CK_SOFF_LSB+:2*HC_OFFSET_W] = slot_offset_s2;
  assign ckpt_s2[HC_CK_STYPE_LSB+:2*HC_TYPE_W] = slot_type_s2;
  assign ckpt_s2[HC_CK_SRVC_LSB+:HC_SLOTS] = slot_rvc_s2;
  assign ckpt_s2[HC_CK_STAKEN_LSB+:HC_SLOTS] = slot_taken_s2;
  assign ckpt_s2[HC_CK_RASPTR_LSB+:HC_RAS_PTR_W] = ras_ptr_s2;
  assign ckpt_s2[HC_CK_RASTOP_LSB+:PcWidth] = ras_top_s2;

  assign snap_s2[LookupWidth-1:0] = lookup_s2;
  assign snap_s2[HC_SN_PHYS_LSB+:HC_SLOTS] = slot_phys_s2;
  assign snap_s2[HC_SN_SVALID_LSB+:HC_SLOTS] = slot_valid_s2;
  assign snap_s2[HC_SN_START_LSB+:PcWidth] = pc_s2;
  assign snap_s2[HC_SN_TAGE_EN_BIT] = tage_en_s2;
  assign snap_s2[HC_SN_THIT_LSB+:HC_TAGE_TABLES] = tage_hit_s2;
  assign snap_s2[HC_SN_PROV_LSB+:HC_TAGE_NUM_W] = provider_s2;
  assign snap_s2[HC_SN_ALT_LSB+:HC_TAGE_NUM_W] = alternate_s2;
  assign snap_s2[HC_SN_PDIR_LSB+:HC_SLOTS] = provider_dir_s2;
  assign snap_s2[HC_SN_ADIR_LSB+:HC_SLOTS] = alternate_dir_s2;
  assign snap_s2[HC_SN_NEWP_LSB+:HC_SLOTS] = new_provider_s2;
  assign snap_s2[HC_SN_FDIR_LSB+:HC_SLOTS] = final_dir_s2;
  assign snap_s2[HC_SN_TIDX_LSB+:IndexWidth] = index_s2;
  assign snap_s2[HC_SN_TTAG_LSB+:TagWidth] = tag_s2;
  assign snap_s2[HC_SN_TENT_LSB+:EntriesWidth] = tage_entry_s2;

  // s2 to s3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3      <= 1'b0;
      tid_s3        <= 2'd0;
      payload_s3    <= {HC_PAYLOAD_W{1'b0}};
      ckpt_s3       <= {HC_CKPT_W{1'b0}};
      snap_s3       <= {HC_SNAP_W{1'b0}};
      override_s3   <= 1'b0;
      indirect_s3   <= 1'b0;
      push_count_s3 <= 2'd0;
      push_bits_s3  <= 2'd0;
      path_shift_s3 <= 1'b0;
      path_bits_s3  <= 2'd0;
    end else begin
      valid_s3      <= valid_s2 && !kill_s2;
      tid_s3        <= tid_s2;
      payload_s3    <= payload_s2;
      ckpt_s3       <= ckpt_s2;
      snap_s3       <= snap_s2;
      override_s3   <= override_s2;
      indirect_s3   <= ind_end_s2;
      push_count_s3 <= push_count_s2;
      push_bits_s3  <= push_bits_s2;
      path_shift_s3 <= path_shift_s2;
      path_bits_s3  <= path_bits_s2;
    end
  end

  // s3 indirect target
  // Both sides of the compare come from flops, so the predictor's target adds
  // no logic to the s1 to s0 loop.
  wire [PcWidth-1:0] next_pc_s3 = payload_s3[HC_PL_NEXT_LSB+:PcWidth];
  wire indirect_hit_s3 = indirect_s3 && itp_hit_s3;
  wire [PcWidth-1:0] final_next_pc_s3 = indirect_hit_s3 ? itp_target_s3 : next_pc_s3;

  assign ind_end_s3 = indirect_s3;
  assign ind_override_s3 = indirect_hit_s3 && (itp_target_s3 != next_pc_s3);

  // s3, FTQ write and override
  assign alloc_valid_s3 = valid_s3 && !kill_s3;
  assign alloc_tid_s3 = tid_s3;
  assign alloc_payload_s3[HC_PL_NEXT_LSB-1:0] = payload_s3[HC_PL_NEXT_LSB-1:0];
  assign alloc_payload_s3[HC_PL_NEXT_LSB+:PcWidth] = final_next_pc_s3;
  assign alloc_payload_s3[HC_PAYLOAD_W-1:HC_PL_NEXT_LSB+PcWidth] =
      payload_s3[HC_PAYLOAD_W-1:HC_PL_NEXT_LSB+PcWidth];
  assign alloc_ckpt_s3 = ckpt_s3;
  assign alloc_snap_s3 = snap_s3;

  // A TAGE override and an indirect override of one block are one override.
  assign ovr_valid_s3 = alloc_valid_s3 && (override_s3 || ind_override_s3);
  assign ovr_tid_s3 = tid_s3;
  assign ovr_next_pc_s3 = final_next_pc_s3;
  assign ovr_push_count_s3 = push_count_s3;
  assign ovr_push_bits_s3 = push_bits_s3;
  assign ovr_path_shift_s3 = path_shift_s3;
  assign ovr_path_bits_s3 = path_bits_s3;

endmodule
