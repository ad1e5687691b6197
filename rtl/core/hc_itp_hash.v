// Index and tag hash of one indirect-target table for the i1 lookup

`include "hc_widths.vh"

module hc_itp_hash #(
    parameter integer TABLE = 1
) (
    input wire [             28:5] pc,
    input wire [              1:0] tid,
    input wire [`HC_ITP_IDX_W-1:0] path,
    input wire [             10:0] fold_index,
    input wire [             11:0] fold_tag1,
    input wire [             10:0] fold_tag2,

    output wire [`HC_ITP_IDX_W-1:0] index,
    output wire [             11:0] tag
);

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  localparam integer IDX_W = HC_ITP_IDX_W;
  localparam integer FOLD_HIGH_W = HC_FOLD_IDX_W - IDX_W;

  wire [IDX_W-1:0] fold_reduced;
  wire [IDX_W-1:0] pc_index;
  wire [IDX_W-1:0] path_rotated;
  wire [IDX_W-1:0] tid_index;

  // Index terms
  assign fold_reduced = fold_index[IDX_W-1:0] ^ {{(IDX_W - FOLD_HIGH_W) {1'b0}}, fold_index[HC_FOLD_IDX_W-1:IDX_W]};
  assign pc_index = pc[13:5] ^ pc[22:14];
  assign path_rotated = {path[IDX_W-1-TABLE:0], path[IDX_W-1:IDX_W-TABLE]};
  assign tid_index = {tid, {(IDX_W - HC_TID_W) {1'b0}}};

  assign index = fold_reduced ^ pc_index ^ path_rotated ^ tid_index;

  // Tag
  assign tag = pc[16:5] ^ pc[28:17] ^ fold_tag1 ^ {fold_tag2, 1'b0};

endmodule
