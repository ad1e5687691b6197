// Lookup and prediction of the indirect-target predictor
//
// In i1 we hash the BPU's s1 block into the five tables and read one row of
// each. In i2 every table checks tag, thread and a non-zero target, and the
// two longest hits give the provider and the alternate. The hit and target
// reach the BPU from i3 flops, beside the lookup fields that go into the
// block's record.

`include "hc_widths.vh"

module hc_itp_pred (
    input wire clk,
    input wire rst_n,

    // i1 lookup
    input wire                   lookup_valid_i1,
    input wire [            1:0] lookup_tid_i1,
    input wire [           47:1] lookup_pc_i1,
    input wire [`HC_FOLDS_W-1:0] lookup_fold_i1,
    input wire [           15:0] lookup_path_i1,
    input wire                   ctrl_en,

    // table writes
    input wire [     `HC_ITP_TABLES-1:0] wr_en,
    input wire [  `HC_ITP_IDX_ALL_W-1:0] wr_row,
    input wire [`HC_ITP_ENTRY_ALL_W-1:0] wr_data,
    input wire [`HC_ITP_ENTRY_ALL_W-1:0] wr_mask,
    input wire [     `HC_ITP_TABLES-1:0] wr_age,

    // prediction to the BPU
    output reg        itp_hit,
    output reg [47:1] itp_target,

    // lookup for the record
    output reg         lookup_valid_i3,
    output reg [225:0] lookup_meta_i3,

    // i1 rows and tags
    output wire [`HC_ITP_IDX_ALL_W-1:0] rd_row_i1,
    output wire [                 59:0] rd_tag_i1
);

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  localparam integer TABLES = HC_ITP_TABLES;
  localparam integer IDX_W = HC_ITP_IDX_W;
  localparam integer TAG_W = HC_ITP_TAG_W;
  localparam integer CONF_W = HC_ITP_CONF_W;
  localparam integer TGT_W = HC_ITP_TGT_W;
  localparam integer ENTRY_W = HC_ITP_ENTRY_W;
  localparam integer NUM_W = HC_ITP_NUM_W;
  localparam integer META_W = HC_IR_USED_LSB;
  localparam integer ROWS_W = TABLES * IDX_W;
  localparam integer TAGS_W = TABLES * TAG_W;
  localparam integer ENTRIES_W = TABLES * ENTRY_W;

  localparam integer LAST_FOLD = HC_TAGE_TABLES - 1;

  // The hashes take pc[28:5], the low path bits and the folds of BPU tables 2
  // to 6 only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [22:0] pc_unused = {lookup_pc_i1[47:29], lookup_pc_i1[4:1]};
  wire [6:0] path_unused = lookup_path_i1[15:IDX_W];
  wire [67:0] fold_unused = {
    lookup_fold_i1[HC_FOLD_IDX_LSB+:HC_FOLD_IDX_W],
    lookup_fold_i1[HC_FOLD_IDX_LSB+HC_FOLD_IDX_W*LAST_FOLD+:HC_FOLD_IDX_W],
    lookup_fold_i1[HC_FOLD_TAG1_LSB+:HC_FOLD_TAG1_W],
    lookup_fold_i1[HC_FOLD_TAG1_LSB+HC_FOLD_TAG1_W*LAST_FOLD+:HC_FOLD_TAG1_W],
    lookup_fold_i1[HC_FOLD_TAG2_LSB+:HC_FOLD_TAG2_W],
    lookup_fold_i1[HC_FOLD_TAG2_LSB+HC_FOLD_TAG2_W*LAST_FOLD+:HC_FOLD_TAG2_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // i1
  wire [TABLES-1:0] bypass_i1;

  // i2
  reg valid_i2;
  reg en_i2;
  reg [HC_TID_W-1:0] tid_i2;
  reg [ROWS_W-1:0] row_i2;
  reg [TAGS_W-1:0] tag_i2;
  reg [TABLES-1:0] bypass_i2;
  wire [ENTRIES_W-1:0] ram_entry_i2;
  wire [TABLES-1:0] hit_i2;
  wire [TABLES*CONF_W-1:0] conf_i2;
  wire [TABLES-1:0] useful_i2;
  wire [TABLES*TGT_W-1:0] target_i2;
  reg [TABLES-1:0] provider_select_i2;
  reg [TABLES-1:0] alternate_select_i2;
  reg [NUM_W-1:0] provider_i2;
  reg [NUM_W-1:0] alternate_i2;
  reg [TGT_W-1:0] provider_target_i2;
  reg [TGT_W-1:0] alternate_target_i2;
  reg [CONF_W-1:0] provider_conf_i2;
  wire use_alternate_i2;
  wire [TGT_W-1:0] predict_target_i2;
  wire [META_W-1:0] meta_i2;

  // Tables
  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_table
      localparam integer FOLD = t + HC_ITP_FIRST_BPU_TABLE - 1;
      wire [  IDX_W-1:0] row_i1 = rd_row_i1[IDX_W*t+:IDX_W];
      wire [  IDX_W-1:0] write_row = wr_row[IDX_W*t+:IDX_W];
      wire [ENTRY_W-1:0] write_data = wr_data[ENTRY_W*t+:ENTRY_W];
      reg  [ENTRY_W-1:0] bypass_entry_i2;
      wire [ENTRY_W-1:0] entry;
      wire [  TGT_W-1:0] target;

      hc_itp_hash #(
          .TABLE(t + 1)
      ) u_hash (
          .pc        (lookup_pc_i1[28:5]),
          .tid       (lookup_tid_i1),
          .path      (lookup_path_i1[IDX_W-1:0]),
          .fold_index(lookup_fold_i1[HC_FOLD_IDX_LSB+HC_FOLD_IDX_W*FOLD+:HC_FOLD_IDX_W]),
          .fold_tag1 (lookup_fold_i1[HC_FOLD_TAG1_LSB+HC_FOLD_TAG1_W*FOLD+:HC_FOLD_TAG1_W]),
          .fold_tag2 (lookup_fold_i1[HC_FOLD_TAG2_LSB+HC_FOLD_TAG2_W*FOLD+:HC_FOLD_TAG2_W]),
          .index     (rd_row_i1[IDX_W*t+:IDX_W]),
          .tag       (rd_tag_i1[TAG_W*t+:TAG_W])
      );

      hc_ram_1r1w #(
          .DEPTH (HC_ITP_ROWS),
          .WIDTH (ENTRY_W),
          .ADDR_W(IDX_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (lookup_valid_i1),
          .rd_addr(row_i1),
          .rd_data(ram_entry_i2[ENTRY_W*t+:ENTRY_W]),
          .wr_en  (wr_en[t]),
          .wr_addr(write_row),
          .wr_data(write_data),
          .wr_mask(wr_mask[ENTRY_W*t+:ENTRY_W])
      );

      // Same-row bypass
      // A write never waits for the lookup, and the RAM read data is undefined
      // when both use one row, so we keep the written entry for i2. An aging
      // write gives all zeros instead, a miss, because it carries only its u bit.
      assign bypass_i1[t] = lookup_valid_i1 && wr_en[t] && (write_row == row_i1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bypass_entry_i2 <= {ENTRY_W{1'b0}};
        end else if (bypass_i1[t]) begin
          bypass_entry_i2 <= wr_age[t] ? {ENTRY_W{1'b0}} : write_data;
        end
      end

      // Entry compare
      assign entry = bypass_i2[t] ? bypass_entry_i2 : ram_entry_i2[ENTRY_W*t+:ENTRY_W];
      assign target = entry[HC_IE_TGT_LSB+:TGT_W];
      assign hit_i2[t] = valid_i2
                      && (entry[HC_IE_TAG_LSB+:TAG_W] == tag_i2[TAG_W*t+:TAG_W])
                      && (entry[HC_IE_TID_LSB+:HC_TID_W] == tid_i2)
                      && (|target);
      assign conf_i2[CONF_W*t+:CONF_W] = entry[HC_IE_CONF_LSB+:CONF_W];
      assign useful_i2[t] = entry[HC_IE_U_BIT];
      assign target_i2[TGT_W*t+:TGT_W] = target;
    end
  endgenerate

  // i1 to i2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i2  <= 1'b0;
      en_i2     <= 1'b0;
      tid_i2    <= {HC_TID_W{1'b0}};
      row_i2    <= {ROWS_W{1'b0}};
      tag_i2    <= {TAGS_W{1'b0}};
      bypass_i2 <= {TABLES{1'b0}};
    end else begin
      valid_i2  <= lookup_valid_i1;
      en_i2     <= ctrl_en;
      tid_i2    <= lookup_tid_i1;
      row_i2    <= rd_row_i1;
      tag_i2    <= rd_tag_i1;
      bypass_i2 <= bypass_i1;
    end
  end

  // Provider and alternate
  // Walking up from table 1, each hit demotes the provider so far to alternate.
  always @(*) begin : select
    integer n;
    provider_select_i2  = {TABLES{1'b0}};
    alternate_select_i2 = {TABLES{1'b0}};
    provider_i2         = {NUM_W{1'b0}};
    alternate_i2        = {NUM_W{1'b0}};
    for (n = 0; n < TABLES; n = n + 1) begin
      if (hit_i2[n]) begin
        alternate_select_i2   = provider_select_i2;
        alternate_i2          = provider_i2;
        provider_select_i2    = {TABLES{1'b0}};
        provider_select_i2[n] = 1'b1;
        provider_i2           = n[NUM_W-1:0] + 1'b1;
      end
    end
  end

  always @(*) begin : select_fields
    integer n;
    provider_target_i2  = {TGT_W{1'b0}};
    alternate_target_i2 = {TGT_W{1'b0}};
    provider_conf_i2    = {CONF_W{1'b0}};
    for (n = 0; n < TABLES; n = n + 1) begin
      provider_target_i2 = provider_target_i2 |
          ({TGT_W{provider_select_i2[n]}} & target_i2[TGT_W*n+:TGT_W]);
      alternate_target_i2 = alternate_target_i2 |
          ({TGT_W{alternate_select_i2[n]}} & target_i2[TGT_W*n+:TGT_W]);
      provider_conf_i2 = provider_conf_i2 |
          ({CONF_W{provider_select_i2[n]}} & conf_i2[CONF_W*n+:CONF_W]);
    end
  end

  // Confidence rule
  assign use_alternate_i2 = (|alternate_select_i2) && (provider_conf_i2 == {CONF_W{1'b0}});
  assign predict_target_i2 = use_alternate_i2 ? alternate_target_i2 : provider_target_i2;

  // Lookup fields for the record
  assign meta_i2[HC_IR_EN_BIT] = en_i2;
  assign meta_i2[HC_IR_HIT_LSB+:TABLES] = hit_i2;
  assign meta_i2[HC_IR_PROV_LSB+:NUM_W] = provider_i2;
  assign meta_i2[HC_IR_ALT_LSB+:NUM_W] = alternate_i2;
  assign meta_i2[HC_IR_IDX_LSB+:ROWS_W] = row_i2;
  assign meta_i2[HC_IR_TAG_LSB+:TAGS_W] = tag_i2;
  assign meta_i2[HC_IR_CONF_LSB+:TABLES*CONF_W] = conf_i2;
  assign meta_i2[HC_IR_U_LSB+:TABLES] = useful_i2;
  assign meta_i2[HC_IR_PTGT_LSB+:TGT_W] = provider_target_i2;
  assign meta_i2[HC_IR_ATGT_LSB+:TGT_W] = alternate_target_i2;

  // i2 to i3
  // The target is zero whenever itp_hit is low, with the enable clear too.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_hit         <= 1'b0;
      itp_target      <= {TGT_W{1'b0}};
      lookup_valid_i3 <= 1'b0;
      lookup_meta_i3  <= {META_W{1'b0}};
    end else begin
      itp_hit         <= en_i2 && (|hit_i2);
      itp_target      <= en_i2 ? predict_target_i2 : {TGT_W{1'b0}};
      lookup_valid_i3 <= valid_i2;
      lookup_meta_i3  <= meta_i2;
    end
  end

endmodule
