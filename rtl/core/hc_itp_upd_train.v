// Training of one retired block in t3. Every table starts from its newest
// recent-write record for the block's row, or else from the entry as the
// block's record saw it. We update the provider and, on a wrong target, try
// one allocation above it, where lfsr[0] picks between the two lowest tables
// with a clear useful bit. The result is at most one whole-row write per table.

`include "hc_widths.vh"

module hc_itp_upd_train (
    input wire                        train_valid_t3,
    input wire [                 1:0] train_tid_t3,
    input wire                        train_rec_valid_t3,
    input wire [`HC_ITP_RECORD_W-1:0] train_record_t3,
    input wire                        oc_ind,
    input wire                        oc_misp,
    input wire [     `HC_VADDR_W-1:1] oc_target,
    input wire                        lfsr_choice,

    input wire [     `HC_ITP_TABLES-1:0] recent_hit_t3,
    input wire [`HC_ITP_ENTRY_ALL_W-1:0] recent_entry_t3,

    output wire [     `HC_ITP_TABLES-1:0] pkt_write_t3,
    output wire [  `HC_ITP_IDX_ALL_W-1:0] pkt_row_t3,
    output wire [`HC_ITP_ENTRY_ALL_W-1:0] pkt_entry_t3,
    output wire                           alloc_attempt_t3,
    output wire                           alloc_found_t3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = HC_ITP_TABLES;
  localparam integer IDX_W = HC_ITP_IDX_W;
  localparam integer TAG_W = HC_ITP_TAG_W;
  localparam integer CONF_W = HC_ITP_CONF_W;
  localparam integer TGT_W = HC_ITP_TGT_W;
  localparam integer ENTRY_W = HC_ITP_ENTRY_W;
  localparam integer NUM_W = HC_ITP_NUM_W;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};

  // Record fields
  wire                      record_enable = train_record_t3[HC_IR_EN_BIT];
  wire [         NUM_W-1:0] provider = train_record_t3[HC_IR_PROV_LSB+:NUM_W];
  wire [         NUM_W-1:0] alternate = train_record_t3[HC_IR_ALT_LSB+:NUM_W];
  wire [  TABLES*IDX_W-1:0] record_rows = train_record_t3[HC_IR_IDX_LSB+:TABLES*IDX_W];
  wire [  TABLES*TAG_W-1:0] record_tags = train_record_t3[HC_IR_TAG_LSB+:TABLES*TAG_W];
  wire [ TABLES*CONF_W-1:0] record_confs = train_record_t3[HC_IR_CONF_LSB+:TABLES*CONF_W];
  wire [        TABLES-1:0] record_useful = train_record_t3[HC_IR_U_LSB+:TABLES];
  wire [         TGT_W-1:0] provider_target = train_record_t3[HC_IR_PTGT_LSB+:TGT_W];
  wire [         TGT_W-1:0] alternate_target = train_record_t3[HC_IR_ATGT_LSB+:TGT_W];
  wire [         TGT_W-1:0] used_target = train_record_t3[HC_IR_USED_LSB+:TGT_W];
  // The hit vector and the block-end flag play no part in training.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        TABLES-1:0] record_hits = train_record_t3[HC_IR_HIT_LSB+:TABLES];
  wire                      record_ind = train_record_t3[HC_IR_IND_BIT];
  /* verilator lint_on UNUSEDSIGNAL */

  wire                      trains = train_valid_t3 & train_rec_valid_t3 & oc_ind & record_enable;
  wire [         TGT_W-1:0] actual = oc_misp ? oc_target : used_target;

  // Base entries
  wire [TABLES*ENTRY_W-1:0] base_entries;
  wire [        TABLES-1:0] provider_select;
  wire [        TABLES-1:0] above_provider;
  wire [        TABLES-1:0] free;

  genvar index;
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_base
      localparam [NUM_W-1:0] NUMBER = index + 1;
      wire [TGT_W-1:0] seen_target = (provider == NUMBER) ? provider_target
          : (alternate == NUMBER) ? alternate_target : {TGT_W{1'b0}};
      wire [ENTRY_W-1:0] seen_entry = {
        record_useful[index],
        record_confs[index*CONF_W+:CONF_W],
        train_tid_t3,
        record_tags[index*TAG_W+:TAG_W],
        seen_target
      };
      wire [ENTRY_W-1:0] entry = recent_hit_t3[index]
          ? recent_entry_t3[index*ENTRY_W+:ENTRY_W] : seen_entry;

      assign base_entries[index*ENTRY_W+:ENTRY_W] = entry;
      assign provider_select[index] = provider == NUMBER;
      assign above_provider[index] = NUMBER > provider;
      assign free[index] = ~entry[HC_IE_U_BIT];
    end
  endgenerate

  // Provider entry and tag
  reg     [ENTRY_W-1:0] provider_base;
  reg     [  TAG_W-1:0] provider_tag;
  integer               table_number;

  always @* begin
    provider_base = {ENTRY_W{1'b0}};
    provider_tag  = {TAG_W{1'b0}};
    for (table_number = 0; table_number < TABLES; table_number = table_number + 1) begin
      provider_base = provider_base
          | (base_entries[table_number*ENTRY_W+:ENTRY_W] & {ENTRY_W{provider_select[table_number]}});
      provider_tag = provider_tag
          | (record_tags[table_number*TAG_W+:TAG_W] & {TAG_W{provider_select[table_number]}});
    end
  end

  wire [TGT_W-1:0] base_target = provider_base[HC_IE_TGT_LSB+:TGT_W];
  wire [TAG_W-1:0] base_tag = provider_base[HC_IE_TAG_LSB+:TAG_W];
  wire [1:0] base_tid = provider_base[HC_IE_TID_LSB+:2];
  wire [CONF_W-1:0] base_conf = provider_base[HC_IE_CONF_LSB+:CONF_W];
  wire base_useful = provider_base[HC_IE_U_BIT];

  // Provider update
  wire provider_holds = (|provider_select) & (base_tag == provider_tag)
                      & (base_tid == train_tid_t3) & (|base_target);
  wire target_match = base_target == actual;
  wire provider_right = provider_target == actual;
  wire alternate_right = (alternate != {NUM_W{1'b0}}) & (alternate_target == actual);

  reg [CONF_W-1:0] conf_next;
  reg [TGT_W-1:0] target_next;
  reg useful_next;

  always @* begin
    conf_next   = base_conf;
    target_next = base_target;
    if (target_match) begin
      if (base_conf != CONF_MAX) conf_next = base_conf + 1'b1;
    end else if (base_conf != {CONF_W{1'b0}}) begin
      conf_next = base_conf - 1'b1;
    end else begin
      target_next = actual;
    end

    useful_next = base_useful;
    if (provider_right & ~alternate_right) useful_next = 1'b1;
    else if (~provider_right & alternate_right) useful_next = 1'b0;
  end

  // A wrong target always changes the entry, through conf or the target, so
  // only a right one needs the saturation and u checks.
  wire provider_write = trains & provider_holds
                      & (~target_match | (base_conf != CONF_MAX) | (useful_next != base_useful));
  wire [ENTRY_W-1:0] provider_entry = {useful_next, conf_next, base_tid, base_tag, target_next};

  // Allocation
  wire attempt = trains & oc_misp & (provider < TABLES[NUM_W-1:0])
               & ((provider == {NUM_W{1'b0}}) | ~provider_right);
  wire [TABLES-1:0] candidates = above_provider & free;
  wire [TABLES-1:0] lowest = candidates & (~candidates + 1'b1);
  wire [TABLES-1:0] others = candidates & ~lowest;
  wire [TABLES-1:0] second = others & (~others + 1'b1);
  wire [TABLES-1:0] chosen = (lfsr_choice & (|others)) ? second : lowest;
  wire [TABLES-1:0] alloc_write = {TABLES{attempt}} & chosen;

  // Packet
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_packet
      wire [ENTRY_W-1:0] alloc_entry = {
        1'b0, {CONF_W{1'b0}}, train_tid_t3, record_tags[index*TAG_W+:TAG_W], actual
      };

      assign pkt_write_t3[index] = (provider_write & provider_select[index]) | alloc_write[index];
      assign pkt_entry_t3[index*ENTRY_W+:ENTRY_W] = provider_select[index] ? provider_entry
          : alloc_entry;
    end
  endgenerate

  assign pkt_row_t3       = record_rows;
  assign alloc_attempt_t3 = attempt;
  assign alloc_found_t3   = |candidates;

endmodule
