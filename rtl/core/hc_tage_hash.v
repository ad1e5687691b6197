// Index and tag hashes of the seven tagged tables for the s1 block

`include "hc_widths.vh"

module hc_tage_hash (
    input wire [28:5] pc,
    input wire [1:0] tid,
    input wire [10:0] path,
    input wire [`HC_FOLDS_W-1:0] folds,

    output wire [`HC_TAGE_IDX_ALL_W-1:0] index,
    output wire [`HC_TAGE_TAG_ALL_W-1:0] tag
);

  `include "hc_params.vh"

  wire [HC_FOLD_IDX_W-1:0] pc_index;
  wire [HC_TAGE_TAG_W-1:0] pc_tag;
  wire [HC_FOLD_IDX_W-1:0] tid_index;

  // Terms shared by every table
  assign pc_index  = pc[15:5] ^ pc[26:16];
  assign pc_tag    = pc[16:5] ^ pc[28:17];
  assign tid_index = {tid, {(HC_FOLD_IDX_W - HC_TID_W) {1'b0}}};

  // Per-table hashes
  // Table i rotates the path left by i-1, so table 1 takes it as it is.
  genvar i;
  generate
    for (i = 0; i < HC_TAGE_TABLES; i = i + 1) begin : g_table
      wire [HC_FOLD_IDX_W-1:0] fold_index = folds[HC_FOLD_IDX_LSB+HC_FOLD_IDX_W*i+:HC_FOLD_IDX_W];
      wire [HC_FOLD_TAG1_W-1:0] fold_tag1 = folds[HC_FOLD_TAG1_LSB+HC_FOLD_TAG1_W*i+:HC_FOLD_TAG1_W];
      wire [HC_FOLD_TAG2_W-1:0] fold_tag2 = folds[HC_FOLD_TAG2_LSB+HC_FOLD_TAG2_W*i+:HC_FOLD_TAG2_W];
      wire [HC_FOLD_IDX_W-1:0] path_rotated;

      if (i == 0) begin : g_plain
        assign path_rotated = path;
      end else begin : g_rotate
        assign path_rotated = {path[HC_FOLD_IDX_W-1-i:0], path[HC_FOLD_IDX_W-1:HC_FOLD_IDX_W-i]};
      end

      assign index[HC_TAGE_IDX_W*i+:HC_TAGE_IDX_W] = pc_index ^ fold_index ^ path_rotated ^ tid_index;
      assign tag[HC_TAGE_TAG_W*i+:HC_TAGE_TAG_W] = pc_tag ^ fold_tag1 ^ {fold_tag2, 1'b0};
    end
  endgenerate

endmodule
