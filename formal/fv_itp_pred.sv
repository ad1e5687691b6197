// Indirect-target prediction: no entry provides for another thread, and the hit,
// target and lookup fields follow the entries read
module fv_itp_pred (
    input logic clk,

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

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  localparam integer TABLES = 5;
  localparam logic [63:0] AGE_MASK = 64'd1 << HC_IE_U_BIT;

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic         itp_hit;
  logic [ 47:1] itp_target;
  logic         lookup_valid_i3;
  logic [225:0] lookup_meta_i3;
  logic [ 44:0] rd_row_i1;
  logic [ 59:0] rd_tag_i1;

  hc_itp_pred u_pred (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_valid_i1(lookup_valid_i1),
      .lookup_tid_i1  (lookup_tid_i1),
      .lookup_pc_i1   (lookup_pc_i1),
      .lookup_fold_i1 (lookup_fold_i1),
      .lookup_path_i1 (lookup_path_i1),
      .ctrl_en        (ctrl_en),
      .wr_en          (wr_en),
      .wr_row         (wr_row),
      .wr_data        (wr_data),
      .wr_mask        (wr_mask),
      .wr_age         (wr_age),
      .itp_hit        (itp_hit),
      .itp_target     (itp_target),
      .lookup_valid_i3(lookup_valid_i3),
      .lookup_meta_i3 (lookup_meta_i3),
      .rd_row_i1      (rd_row_i1),
      .rd_tag_i1      (rd_tag_i1)
  );

  // Writes as hc_itp_upd makes them
  // A buffered or initialization write is a whole row, an aging write clears u.
  always_comb begin
    for (int j = 0; j < TABLES; j++) begin
      if (wr_en[j] && !wr_age[j]) assume (wr_mask[64*j+:64] == '1);
      if (wr_en[j] && wr_age[j]) assume (wr_mask[64*j+:64] == AGE_MASK && wr_data[64*j+:64] == '0);
    end
  end

  // Entries seen in i2
  // The RAM stand-in returns last cycle's data XOR mask. A write to the row being
  // read replaces it by the written entry, or by zero for an aging write.
  logic [TABLES-1:0][63:0] entry_i1;
  logic [TABLES-1:0]       bypass_i1;

  always_comb begin
    for (int j = 0; j < TABLES; j++) begin
      bypass_i1[j] = wr_en[j] && wr_row[9*j+:9] == rd_row_i1[9*j+:9];
      if (!bypass_i1[j]) entry_i1[j] = wr_data[64*j+:64] ^ wr_mask[64*j+:64];
      else if (wr_age[j]) entry_i1[j] = '0;
      else entry_i1[j] = wr_data[64*j+:64];
    end
  end

  // Lookup carried to i3
  logic [1:0]                   stage_valid;
  logic [1:0][       1:0]       stage_tid;
  logic [1:0][      44:0]       stage_rows;
  logic [1:0][      59:0]       stage_tags;
  logic [1:0]                   stage_enable;
  logic [1:0][TABLES-1:0][63:0] stage_entry;
  logic [1:0][TABLES-1:0]       stage_bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[0], lookup_valid_i1};
    stage_tid    <= {stage_tid[0], lookup_tid_i1};
    stage_rows   <= {stage_rows[0], rd_row_i1};
    stage_tags   <= {stage_tags[0], rd_tag_i1};
    stage_enable <= {stage_enable[0], ctrl_en};
    stage_entry  <= {stage_entry[0], entry_i1};
    stage_bypass <= {stage_bypass[0], bypass_i1};
  end

  wire valid_i3 = stage_valid[1];
  wire [1:0] tid_i3 = stage_tid[1];
  wire [59:0] tags_i3 = stage_tags[1];
  wire [TABLES-1:0][63:0] entry_i3 = stage_entry[1];

  // Expected prediction
  logic [TABLES-1:0] own_entry;
  logic [TABLES-1:0] hit_expected;
  logic [2:0] provider;
  logic [2:0] alternate;
  logic [46:0] provider_target;
  logic [46:0] alternate_target;
  logic [46:0] target_expected;
  logic [9:0] conf_expected;
  logic [4:0] useful_expected;

  always_comb begin
    for (int j = 0; j < TABLES; j++) begin
      own_entry[j] = entry_i3[j][HC_IE_TAG_LSB+:HC_ITP_TAG_W] == tags_i3[12*j+:12] &&
                     entry_i3[j][HC_IE_TID_LSB+:HC_TID_W] == tid_i3 &&
                     entry_i3[j][HC_IE_TGT_LSB+:HC_ITP_TGT_W] != '0;
      conf_expected[2*j+:2] = entry_i3[j][HC_IE_CONF_LSB+:HC_ITP_CONF_W];
      useful_expected[j] = entry_i3[j][HC_IE_U_BIT];
    end
    hit_expected = valid_i3 ? own_entry : '0;
    provider = 3'd0;
    alternate = 3'd0;
    for (int j = 0; j < TABLES; j++) begin
      if (hit_expected[j]) begin
        alternate = provider;
        provider  = 3'(j + 1);
      end
    end
    provider_target  = '0;
    alternate_target = '0;
    for (int j = 0; j < TABLES; j++) begin
      if (provider == 3'(j + 1)) provider_target = entry_i3[j][HC_IE_TGT_LSB+:HC_ITP_TGT_W];
      if (alternate == 3'(j + 1)) alternate_target = entry_i3[j][HC_IE_TGT_LSB+:HC_ITP_TGT_W];
    end
    target_expected = provider_target;
    for (int j = 0; j < TABLES; j++) begin
      if (provider == 3'(j + 1) && alternate != 3'd0 &&
          entry_i3[j][HC_IE_CONF_LSB+:HC_ITP_CONF_W] == '0)
        target_expected = alternate_target;
    end
  end

  wire [4:0] meta_hit = lookup_meta_i3[HC_IR_HIT_LSB+:TABLES];
  wire [2:0] meta_provider = lookup_meta_i3[HC_IR_PROV_LSB+:HC_ITP_NUM_W];
  wire [2:0] meta_alternate = lookup_meta_i3[HC_IR_ALT_LSB+:HC_ITP_NUM_W];

  // No entry provides for another thread
  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < TABLES; j++) begin
        if (meta_hit[j] || meta_provider == 3'(j + 1) || meta_alternate == 3'(j + 1))
          assert (valid_i3 && own_entry[j]);
      end
      if (itp_hit) assert (hit_expected != '0);
    end
  end

  // Hit, target and lookup fields
  always_comb begin
    if (rst_n) begin
      assert (itp_hit == (stage_enable[1] && hit_expected != '0));
      if (itp_hit) assert (itp_target == target_expected);
      if (hit_expected == '0) assert (itp_target == '0);
      assert (lookup_valid_i3 == valid_i3);
      assert (meta_hit == hit_expected);
      assert (meta_provider == provider && meta_alternate == alternate);
      if (valid_i3) begin
        assert (lookup_meta_i3[HC_IR_EN_BIT] == stage_enable[1]);
        assert (lookup_meta_i3[HC_IR_IDX_LSB+:45] == stage_rows[1]);
        assert (lookup_meta_i3[HC_IR_TAG_LSB+:60] == tags_i3);
        assert (lookup_meta_i3[HC_IR_CONF_LSB+:10] == conf_expected);
        assert (lookup_meta_i3[HC_IR_U_LSB+:5] == useful_expected);
        assert (lookup_meta_i3[HC_IR_PTGT_LSB+:HC_ITP_TGT_W] == provider_target);
        assert (lookup_meta_i3[HC_IR_ATGT_LSB+:HC_ITP_TGT_W] == alternate_target);
      end
    end
  end

  // A target from the alternate, and a provider written in its own i1 cycle
  always_comb begin
    if (rst_n) begin
      cover (itp_hit && target_expected != provider_target);
      cover (itp_hit && provider == 3'd5 && stage_bypass[1][4] && alternate == 3'd1);
    end
  end

endmodule
