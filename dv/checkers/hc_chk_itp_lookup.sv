// Indirect-target tables against a shadow kept from the write ports

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_itp_lookup #(
    // 0 where the enable bit of a lookup is seen only in its record
    parameter bit ENABLE_SEEN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic        lookup_valid_i1,
    input logic [ 1:0] lookup_tid_i1,
    input logic [44:0] lookup_rows_i1,
    input logic [59:0] lookup_tags_i1,
    input logic        ctrl_en_i1,

    input logic [  4:0] wr_en,
    input logic [ 44:0] wr_row,
    input logic [319:0] wr_data,
    input logic [319:0] wr_mask,
    input logic [  9:0] wr_source,

    input logic         itp_hit,
    input logic [ 46:0] itp_target,
    input logic         meta_seen,
    input logic         meta_valid,
    input logic [225:0] meta
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = 5;
  localparam integer ROWS = 512;

  typedef logic [63:0] entry_t;

  function automatic logic [2:0] highest(input logic [4:0] hits);
    for (int j = 4; j >= 0; j--) if (hits[j]) return 3'(j + 1);
    return 3'd0;
  endfunction

  // Shadow tables
  // A row is known once a whole-row write has reached it since reset. The
  // initialization sweep writes every row, so every valid lookup reads known rows.
  entry_t            shadow   [TABLES] [ROWS];
  logic   [ROWS-1:0] row_known[TABLES];

  always_ff @(posedge clk) begin
    for (int j = 0; j < TABLES; j++) begin
      if (wr_en[j]) begin
        shadow[j][wr_row[9*j+:9]] <= (shadow[j][wr_row[9*j+:9]] & ~wr_mask[64*j+:64]) |
                                     (wr_data[64*j+:64] & wr_mask[64*j+:64]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < TABLES; j++) row_known[j] <= '0;
    end else begin
      for (int j = 0; j < TABLES; j++) begin
        if (wr_en[j] && &wr_mask[64*j+:64]) row_known[j][wr_row[9*j+:9]] <= 1'b1;
      end
    end
  end

  // Entries seen by the i1 lookup
  // A write to the row being read replaces the RAM data: the written entry for a
  // buffer write, zero for an aging write.
  entry_t [TABLES-1:0] entry_i1;
  logic   [TABLES-1:0] known_i1;
  logic   [TABLES-1:0] bypass_i1;

  always_comb begin
    for (int j = 0; j < TABLES; j++) begin
      automatic logic [8:0] row = lookup_rows_i1[9*j+:9];
      bypass_i1[j] = wr_en[j] && wr_row[9*j+:9] == row;
      if (!bypass_i1[j]) entry_i1[j] = shadow[j][row];
      else if (wr_source[2*j+:2] == HC_ITP_SRC_AGE) entry_i1[j] = '0;
      else entry_i1[j] = wr_data[64*j+:64];
      known_i1[j] = bypass_i1[j] || row_known[j][row];
    end
  end

  lookup_reads_swept_rows :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_i1 |-> &known_i1)
  else $error("%m: valid lookup reads rows %h that no whole-row write has reached", lookup_rows_i1);

  // Lookup carried to i3
  logic   [1:0]             stage_valid;
  logic   [1:0][       1:0] stage_tid;
  logic   [1:0][      44:0] stage_rows;
  logic   [1:0][      59:0] stage_tags;
  logic   [1:0]             stage_enable;
  logic   [1:0][TABLES-1:0] stage_known;
  logic   [1:0][TABLES-1:0] stage_bypass;
  entry_t [1:0][TABLES-1:0] stage_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[0], lookup_valid_i1};
    end
  end

  always_ff @(posedge clk) begin
    stage_tid    <= {stage_tid[0], lookup_tid_i1};
    stage_rows   <= {stage_rows[0], lookup_rows_i1};
    stage_tags   <= {stage_tags[0], lookup_tags_i1};
    stage_enable <= {stage_enable[0], ctrl_en_i1};
    stage_known  <= {stage_known[0], known_i1};
    stage_bypass <= {stage_bypass[0], bypass_i1};
    stage_entry  <= {stage_entry[0], entry_i1};
  end

  wire                 valid_i3 = stage_valid[1];
  wire    [       1:0] tid_i3 = stage_tid[1];
  wire    [      44:0] rows_i3 = stage_rows[1];
  wire    [      59:0] tags_i3 = stage_tags[1];
  wire                 enable_i3 = stage_enable[1];
  wire                 known_all_i3 = &stage_known[1];
  entry_t [TABLES-1:0] entry_i3;
  assign entry_i3 = stage_entry[1];

  // Expected prediction
  logic [TABLES-1:0] own_entry;
  logic [TABLES-1:0] hit_expected;
  logic [       2:0] provider;
  logic [       2:0] alternate;
  logic [      46:0] provider_target;
  logic [      46:0] alternate_target;
  logic [      46:0] target_expected;
  logic [       9:0] conf_expected;
  logic [       4:0] useful_expected;

  always_comb begin
    for (int j = 0; j < TABLES; j++) begin
      own_entry[j] = entry_i3[j][HC_IE_TAG_LSB+:HC_ITP_TAG_W] == tags_i3[12*j+:12] &&
                     entry_i3[j][HC_IE_TID_LSB+:HC_TID_W] == tid_i3 &&
                     entry_i3[j][HC_IE_TGT_LSB+:HC_ITP_TGT_W] != '0;
      conf_expected[2*j+:2] = entry_i3[j][HC_IE_CONF_LSB+:HC_ITP_CONF_W];
      useful_expected[j] = entry_i3[j][HC_IE_U_BIT];
    end
    hit_expected = valid_i3 ? own_entry : '0;
    provider = highest(hit_expected);
    alternate = provider == 3'd0 ? 3'd0 :
        highest(hit_expected & ((5'd1 << (provider - 3'd1)) - 5'd1));
    provider_target = provider == 3'd0 ? '0 : entry_i3[provider-3'd1][HC_IE_TGT_LSB+:HC_ITP_TGT_W];
    alternate_target = alternate == 3'd0 ? '0 :
                       entry_i3[alternate-3'd1][HC_IE_TGT_LSB+:HC_ITP_TGT_W];
    if (provider != 3'd0 && alternate != 3'd0 &&
        entry_i3[provider-3'd1][HC_IE_CONF_LSB+:HC_ITP_CONF_W] == '0)
      target_expected = alternate_target;
    else target_expected = provider_target;
  end

  // A lookup that read a row no write had reached is reported at i1, and
  // nothing is expected of it here.
  wire checked_i3 = !valid_i3 || known_all_i3;

  // Observed record of the i3 lookup
  wire [4:0] meta_hit = meta[HC_IR_HIT_LSB+:TABLES];
  wire [2:0] meta_provider = meta[HC_IR_PROV_LSB+:HC_ITP_NUM_W];
  wire [2:0] meta_alternate = meta[HC_IR_ALT_LSB+:HC_ITP_NUM_W];

  // No entry provides for another thread
  genvar j;
  generate
    for (j = 0; j < TABLES; j = j + 1) begin : g_table
      wire named = meta_hit[j] || meta_provider == 3'(j + 1) || meta_alternate == 3'(j + 1);

      hit_entry_own_thread :
      assert property (@(posedge clk) disable iff (!rst_n)
        meta_seen && named |-> valid_i3 && stage_known[1][j] && own_entry[j])
      else
        $error(
            "%m: T%0d named in the record of a %0s lookup of thread %0d tag %h, entry thread %0d tag %h target %h",
            j + 1,
            valid_i3 ? "valid" : "invalid",
            tid_i3,
            tags_i3[12*j+:12],
            entry_i3[j][HC_IE_TID_LSB+:HC_TID_W],
            entry_i3[j][HC_IE_TAG_LSB+:HC_ITP_TAG_W],
            entry_i3[j][HC_IE_TGT_LSB+:HC_ITP_TGT_W]
        );
    end
  endgenerate

  hit_has_own_entry :
  assert property (@(posedge clk) disable iff (!rst_n) itp_hit |-> hit_expected != '0)
  else
    $error(
        "%m: itp_hit for a %0s lookup of thread %0d with no entry of its thread and tag",
        valid_i3 ? "valid" : "invalid",
        tid_i3
    );

  // Hit and target
  generate
    if (ENABLE_SEEN) begin : g_enable
      hit_expected_value :
      assert property (@(posedge clk) disable iff (!rst_n)
        checked_i3 |-> itp_hit == (enable_i3 && hit_expected != '0))
      else
        $error(
            "%m: itp_hit %b, expected hits %b with enable bit %b", itp_hit, hit_expected, enable_i3
        );
    end else begin : g_record_enable
      hit_expected_value :
      assert property (@(posedge clk) disable iff (!rst_n)
        meta_seen && checked_i3 |-> itp_hit == (meta[HC_IR_EN_BIT] && hit_expected != '0))
      else
        $error(
            "%m: itp_hit %b, expected hits %b with record enable bit %b",
            itp_hit,
            hit_expected,
            meta[HC_IR_EN_BIT]
        );
    end
  endgenerate

  target_choice :
  assert property (@(posedge clk) disable iff (!rst_n) itp_hit |-> itp_target == target_expected)
  else
    $error(
        "%m: itp_target %h, expected %h (provider T%0d, alternate T%0d)",
        itp_target,
        target_expected,
        provider,
        alternate
    );

  target_zero_without_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_i3 && hit_expected == '0 |-> itp_target == '0)
  else $error("%m: itp_target %h with no table hit", itp_target);

  // Record of the lookup
  record_valid_is_lookup_valid :
  assert property (@(posedge clk) disable iff (!rst_n) meta_seen |-> meta_valid == valid_i3)
  else $error("%m: record valid %b for a lookup whose valid was %b", meta_valid, valid_i3);

  record_selection :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_seen && checked_i3 |-> meta_hit == hit_expected && meta_provider == provider &&
                                meta_alternate == alternate)
  else
    $error(
        "%m: record hits %b provider %0d alternate %0d, expected %b %0d %0d",
        meta_hit,
        meta_provider,
        meta_alternate,
        hit_expected,
        provider,
        alternate
    );

  record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_seen && valid_i3 && known_all_i3 |->
        (!ENABLE_SEEN || meta[HC_IR_EN_BIT] == enable_i3) &&
        meta[HC_IR_IDX_LSB+:45] == rows_i3 && meta[HC_IR_TAG_LSB+:60] == tags_i3 &&
        meta[HC_IR_CONF_LSB+:10] == conf_expected && meta[HC_IR_U_LSB+:5] == useful_expected &&
        meta[HC_IR_PTGT_LSB+:HC_ITP_TGT_W] == provider_target &&
        meta[HC_IR_ATGT_LSB+:HC_ITP_TGT_W] == alternate_target)
  else
    $error(
        "%m: record of a valid lookup differs from the entries read (EN %b IDX %h TAG %h CONF %h U %b PTGT %h ATGT %h)",
        meta[HC_IR_EN_BIT],
        meta[HC_IR_IDX_LSB+:45],
        meta[HC_IR_TAG_LSB+:60],
        meta[HC_IR_CONF_LSB+:10],
        meta[HC_IR_U_LSB+:5],
        meta[HC_IR_PTGT_LSB+:HC_ITP_TGT_W],
        meta[HC_IR_ATGT_LSB+:HC_ITP_TGT_W]
    );

  // Hits checked, for the testbench report, counted at the unit binding only
  always_ff @(posedge clk) begin
    if (ENABLE_SEEN && rst_n && itp_hit) begin
      hc_chk_pkg::itp_hits++;
      if (target_expected != provider_target) hc_chk_pkg::itp_alternate_targets++;
      if (provider != 3'd0 && stage_bypass[1][provider-3'd1]) hc_chk_pkg::itp_bypass_hits++;
    end
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
