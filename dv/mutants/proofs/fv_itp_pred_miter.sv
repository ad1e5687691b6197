// hc_itp_pred against a mutated copy, compared the way hc_itp_top reads them
module fv_itp_pred_miter (
    input logic         clk,
    input logic         rst_n,
    input logic         lookup_valid_i1,
    input logic [  1:0] lookup_tid_i1,
    input logic [ 47:1] lookup_pc_i1,
    input logic [237:0] lookup_fold_i1,
    input logic [ 15:0] lookup_path_i1,
    input logic         ctrl_en,
    input logic [  4:0] wr_en,
    input logic [ 44:0] wr_row,
    input logic [319:0] wr_data,
    input logic [319:0] wr_mask,
    input logic [  4:0] wr_age
);

  // Both copies, with their outputs in one word each
  localparam int OUT_W = 1 + 47 + 1 + 226 + 45 + 60;

  logic [OUT_W-1:0] gold_out;
  logic [OUT_W-1:0] gate_out;

`define FV_ITP_PRED_PORTS(out) \
      .clk            (clk), \
      .rst_n          (rst_n), \
      .lookup_valid_i1(lookup_valid_i1), \
      .lookup_tid_i1  (lookup_tid_i1), \
      .lookup_pc_i1   (lookup_pc_i1), \
      .lookup_fold_i1 (lookup_fold_i1), \
      .lookup_path_i1 (lookup_path_i1), \
      .ctrl_en        (ctrl_en), \
      .wr_en          (wr_en), \
      .wr_row         (wr_row), \
      .wr_data        (wr_data), \
      .wr_mask        (wr_mask), \
      .wr_age         (wr_age), \
      .itp_hit        (out[0]), \
      .itp_target     (out[1+:47]), \
      .lookup_valid_i3(out[48]), \
      .lookup_meta_i3 (out[49+:226]), \
      .rd_row_i1      (out[275+:45]), \
      .rd_tag_i1      (out[320+:60])

  hc_itp_pred u_gold (`FV_ITP_PRED_PORTS(gold_out));
  hc_itp_pred_mutant u_gate (`FV_ITP_PRED_PORTS(gate_out));

  // Output views
  // hc_itp_rec keeps the lookup fields in a record whose valid bit is
  // lookup_valid_i3, and training reads no field of an invalid record.
  wire [OUT_W-1:0] meta_read = gold_out[48] ? ({{(OUT_W - 226) {1'b0}}, {226{1'b1}}} << 49) : '0;
  wire [OUT_W-1:0] read_mask = ~({{(OUT_W - 226) {1'b0}}, {226{1'b1}}} << 49) | meta_read;

  // Same power-up
  // The RAM stand-ins have no reset and start equal in both copies. The reset
  // is a free input from the second cycle on.
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

`define FV_SAME(path) (u_gold.path == u_gate.path)
`define FV_SAME_IF(path, qualifier) (!(u_gold.qualifier) || `FV_SAME(path))

  // Register invariant
  // The i2 thread and bypass flags count only under valid_i2, because every
  // compare of i2 is masked by it and the lookup fields it feeds are read only
  // under lookup_valid_i3.
  wire [4:0] table_same;

  genvar t;
  generate
    for (t = 0; t < 5; t = t + 1) begin : g_table
      assign table_same[t] = `FV_SAME(g_table[t].u_ram.rd_data) &&
          `FV_SAME(g_table[t].bypass_entry_i2);
    end
  endgenerate

  wire stage_same = `FV_SAME(valid_i2) && `FV_SAME(en_i2) && `FV_SAME(row_i2) && `FV_SAME(tag_i2) &&
       `FV_SAME_IF(tid_i2, valid_i2) && `FV_SAME_IF(bypass_i2, valid_i2);

  always_comb begin
    if (first) begin
      assume (!rst_n);
      assume (&table_same);
    end else begin
      assert (&table_same);
      assert (stage_same);
      assert ((gold_out & read_mask) == (gate_out & read_mask));
    end
  end

endmodule
