// One block slot's training step on the seven tagged entries. The live
// provider moves its counter, its useful bits and the thread's use-alternate
// counter. A wrong final direction allocates in one of the two lowest free
// tables above the provider or wears down every table above it, unless the
// provider was new and right and only the use-alternate choice failed.

`include "hc_widths.vh"

module hc_upd_tage_slot (
    input wire       step_valid,
    input wire       step_phys,
    input wire       step_taken,
    input wire       provider_dir,
    input wire       alternate_dir,
    input wire       provider_new,
    input wire       final_dir,
    input wire [6:0] provider_live,
    input wire [6:0] above_provider,
    input wire       lfsr_pick,
    input wire [1:0] tid,

    input wire [`HC_TAGE_TAG_ALL_W-1:0] tags,
    input wire [`HC_TAGE_ENTRY_ALL_W-1:0] entry_in,
    input wire [3:0] usealt_in,
    input wire [6:0] alloc_in,

    output wire [`HC_TAGE_ENTRY_ALL_W-1:0] entry_out,
    output wire [                     3:0] usealt_out,
    output wire [                     6:0] alloc_out,
    output wire                            attempt
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = HC_TAGE_TABLES;
  localparam integer ENTRY_W = HC_TAGE_ENTRY_W;
  localparam integer CTR_W = HC_TAGE_CTR_W;
  localparam integer U_W = HC_TAGE_U_W;

  // Provider
  wire provider_found = |provider_live;
  wire directions_differ = provider_dir != alternate_dir;
  wire provider_right = provider_dir == step_taken;
  wire useful_step = step_valid & directions_differ;

  // Use-alternate counter
  wire usealt_step = useful_step & provider_found & provider_new;
  wire alternate_right = alternate_dir == step_taken;

  assign usealt_out = ~usealt_step ? usealt_in
                    : alternate_right ? usealt_in + {3'b000, ~&usealt_in}
                    : usealt_in - {3'b000, |usealt_in};

  // Allocation candidates
  wire [TABLES-1:0] useless;

  genvar index;
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_useless
      assign useless[index] = entry_in[index*ENTRY_W+HC_TE_U_LSB+:U_W] == {U_W{1'b0}};
    end
  endgenerate

  wire [TABLES-1:0] candidates = above_provider & useless;
  wire [TABLES-1:0] lowest = candidates & (~candidates + 1'b1);
  wire [TABLES-1:0] remaining = candidates & ~lowest;
  wire [TABLES-1:0] second = remaining & (~remaining + 1'b1);
  wire [TABLES-1:0] chosen = (lfsr_pick & |remaining) ? second : lowest;

  // Allocation attempt
  // A right new provider means the alternate was used wrongly, and a longer
  // entry would not help, so we leave the tables and the LFSR alone.
  wire alternate_only_wrong = provider_new & provider_right;

  assign attempt = step_valid & (final_dir != step_taken) & ~alternate_only_wrong & |above_provider;

  wire [TABLES-1:0] allocate = attempt ? chosen : {TABLES{1'b0}};
  wire [TABLES-1:0] decay = (attempt & ~|candidates) ? above_provider : {TABLES{1'b0}};

  assign alloc_out = alloc_in | allocate;

  // Fresh entry
  wire [CTR_W-1:0] fresh_counter = step_taken ? HC_CTR3_WEAK_T : HC_CTR3_WEAK_NT;
  wire [CTR_W-1:0] fresh_ctr0 = step_phys ? HC_CTR3_WEAK_NT : fresh_counter;
  wire [CTR_W-1:0] fresh_ctr1 = step_phys ? fresh_counter : HC_CTR3_WEAK_NT;

  // Per-table update
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_table
      wire [ENTRY_W-1:0] entry = entry_in[index*ENTRY_W+:ENTRY_W];
      wire [CTR_W-1:0] ctr0 = entry[HC_TE_CTR0_LSB+:CTR_W];
      wire [CTR_W-1:0] ctr1 = entry[HC_TE_CTR1_LSB+:CTR_W];
      wire [U_W-1:0] useful = entry[HC_TE_U_LSB+:U_W];
      wire [HC_TAGE_TAG_W-1:0] tag = tags[index*HC_TAGE_TAG_W+:HC_TAGE_TAG_W];

      wire provider_step = step_valid & provider_live[index];
      wire [CTR_W-1:0] counter = step_phys ? ctr1 : ctr0;
      wire [CTR_W-1:0] counter_next = step_taken ? counter + {{(CTR_W - 1) {1'b0}}, ~&counter}
                                                 : counter - {{(CTR_W - 1) {1'b0}}, |counter};
      wire [CTR_W-1:0] ctr0_next = (provider_step & ~step_phys) ? counter_next : ctr0;
      wire [CTR_W-1:0] ctr1_next = (provider_step & step_phys) ? counter_next : ctr1;

      wire useful_up = provider_step & useful_step & provider_right;
      wire useful_down = (provider_step & useful_step & ~provider_right) | decay[index];
      wire [U_W-1:0] useful_next = useful_up ? useful + {{(U_W - 1) {1'b0}}, ~&useful}
                                 : useful_down ? useful - {{(U_W - 1) {1'b0}}, |useful}
                                 : useful;

      wire [ENTRY_W-1:0] trained = {
        entry[ENTRY_W-1:HC_TE_TAG_LSB], useful_next, ctr1_next, ctr0_next
      };
      wire [ENTRY_W-1:0] fresh = {tid, tag, {U_W{1'b0}}, fresh_ctr1, fresh_ctr0};

      assign entry_out[index*ENTRY_W+:ENTRY_W] = allocate[index] ? fresh : trained;
    end
  endgenerate

endmodule
