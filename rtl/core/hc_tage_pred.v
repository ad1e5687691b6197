// Final prediction of the s2 block from the tagged rows and the window slots
//
// Every table compares its half-row with the block's tag and thread while the
// counter and new-entry tests run on the same data, so the provider and
// alternate selects only pick single bits. Each conditional window slot then
// gets its final direction, and we cut the final block at its first taken
// slot the same way the BTB cuts the fast one. The block is overridden when
// its end or taken bit differs from the fast block.

`include "hc_widths.vh"

module hc_tage_pred (
    // tagged rows and the block's hashes
    input wire [`HC_TAGE_DATA_ALL_W-1:0] rows,
    input wire [                    6:0] index_low,
    input wire [ `HC_TAGE_TAG_ALL_W-1:0] tag,
    input wire [                    1:0] tid,
    input wire                           tage_en,
    input wire [                    3:0] use_alt_ctr,
    input wire [                    1:0] bim_dir,

    // window slots and the fast block
    input wire [                47:5] pc,
    input wire [                 1:0] win_valid,
    input wire [                 7:0] win_offset,
    input wire [                 5:0] win_type,
    input wire [                 1:0] win_rvc,
    input wire [                 1:0] win_phys,
    input wire [`HC_WIN_TARGET_W-1:0] win_target,
    input wire [                 3:0] fast_end_offset,
    input wire                        fast_taken,

    // lookup
    output wire [6:0] hit,
    output wire [`HC_TAGE_ENTRY_ALL_W-1:0] entry,
    output reg [2:0] provider,
    output reg [2:0] alternate,

    // per block slot, zero unless the slot is conditional
    output wire [1:0] provider_dir,
    output wire [1:0] alternate_dir,
    output wire [1:0] new_provider,
    output wire [1:0] final_dir,

    // final block
    output wire [ 3:0] end_offset,
    output wire        taken,
    output wire        ends_indirect,
    output wire [47:1] next_pc,
    output wire [ 1:0] slot_valid,
    output wire [ 7:0] slot_offset,
    output wire [ 5:0] slot_type,
    output wire [ 1:0] slot_rvc,
    output wire [ 1:0] slot_taken,
    output wire [ 1:0] slot_phys,
    output wire [ 1:0] push_count,
    output wire [ 1:0] push_bits,
    output wire        path_shift,
    output wire [ 1:0] path_bits,
    output wire        override
);

  `include "hc_params.vh"

  localparam [3:0] LastOffset = 4'd15;

  wire [HC_TAGE_TABLES-1:0] table_dir          [0:HC_SLOTS-1];
  wire [HC_TAGE_TABLES-1:0] table_new          [0:HC_SLOTS-1];
  reg  [HC_TAGE_TABLES-1:0] provider_select;
  reg  [HC_TAGE_TABLES-1:0] alternate_select;
  wire                      has_provider;
  wire                      has_alternate;
  wire                      use_alternate;

  wire [      HC_SLOTS-1:0] slot_bim_dir;
  wire [      HC_SLOTS-1:0] slot_provider_dir;
  wire [      HC_SLOTS-1:0] slot_alternate_dir;
  wire [      HC_SLOTS-1:0] slot_new;
  wire [      HC_SLOTS-1:0] slot_final_dir;
  wire [      HC_SLOTS-1:0] slot_cond;
  wire [      HC_SLOTS-1:0] direction;

  wire                      first_taken;
  wire                      second_taken;
  wire [     HC_TYPE_W-1:0] taken_type;
  wire [              47:1] next_window_pc;
  wire [      HC_SLOTS-1:0] block_cond;

  // Tag and thread compare, per-table counters
  genvar i;
  genvar k;
  generate
    for (i = 0; i < HC_TAGE_TABLES; i = i + 1) begin : g_table
      wire [HC_TAGE_DATA_W-1:0] row = rows[HC_TAGE_DATA_W*i+:HC_TAGE_DATA_W];
      wire [HC_TAGE_ENTRY_W-1:0] half = index_low[i] ? row[HC_TAGE_ENTRY_W+:HC_TAGE_ENTRY_W] :
                                                      row[0+:HC_TAGE_ENTRY_W];
      wire not_useful = (half[HC_TE_U_LSB+:HC_TAGE_U_W] == {HC_TAGE_U_W{1'b0}});

      assign entry[HC_TAGE_ENTRY_W*i+:HC_TAGE_ENTRY_W] = half;
      assign hit[i] = (half[HC_TE_TAG_LSB+:HC_TAGE_TAG_W] == tag[HC_TAGE_TAG_W*i+:HC_TAGE_TAG_W])
                   && (half[HC_TE_TID_LSB+:HC_TID_W] == tid);

      for (k = 0; k < HC_SLOTS; k = k + 1) begin : g_slot
        wire [HC_TAGE_CTR_W-1:0] counter = win_phys[k] ? half[HC_TE_CTR1_LSB+:HC_TAGE_CTR_W] :
                                                        half[HC_TE_CTR0_LSB+:HC_TAGE_CTR_W];

        assign table_dir[k][i] = counter[HC_TAGE_CTR_W-1];
        assign table_new[k][i] = not_useful &&
            ((counter == HC_CTR3_WEAK_NT) || (counter == HC_CTR3_WEAK_T));
      end
    end
  endgenerate

  // Provider and alternate
  // Walking up from table 1, each hit demotes the provider so far to alternate.
  integer t;
  always @(*) begin
    provider_select  = {HC_TAGE_TABLES{1'b0}};
    alternate_select = {HC_TAGE_TABLES{1'b0}};
    provider         = {HC_TAGE_NUM_W{1'b0}};
    alternate        = {HC_TAGE_NUM_W{1'b0}};
    for (t = 0; t < HC_TAGE_TABLES; t = t + 1) begin
      if (hit[t]) begin
        alternate_select   = provider_select;
        alternate          = provider;
        provider_select    = {HC_TAGE_TABLES{1'b0}};
        provider_select[t] = 1'b1;
        provider           = t[HC_TAGE_NUM_W-1:0] + 1'b1;
      end
    end
  end

  assign has_provider  = |hit;
  assign has_alternate = |alternate_select;
  assign use_alternate = use_alt_ctr[HC_USEALT_W-1];

  // Directions of the window slots
  generate
    for (k = 0; k < HC_SLOTS; k = k + 1) begin : g_direction
      assign slot_bim_dir[k] = bim_dir[win_phys[k]];
      assign slot_provider_dir[k] = |(provider_select & table_dir[k]);
      assign slot_alternate_dir[k] = has_alternate ? |(alternate_select & table_dir[k]) :
                                                     slot_bim_dir[k];
      assign slot_new[k] = |(provider_select & table_new[k]);
      assign slot_final_dir[k] = !(tage_en && has_provider) ? slot_bim_dir[k] :
                                 (slot_new[k] && use_alternate) ? slot_alternate_dir[k] :
                                                                  slot_provider_dir[k];
      assign slot_cond[k] = (win_type[HC_TYPE_W*k+:HC_TYPE_W] == HC_TYPE_COND);
      assign direction[k] = slot_cond[k] ? slot_final_dir[k] : 1'b1;
    end
  endgenerate

  // Final block
  // Window slot 1 is only valid behind a valid slot 0, so slot 0 goes first.
  assign first_taken = win_valid[0] && direction[0];
  assign second_taken = win_valid[1] && !first_taken && direction[1];
  assign next_window_pc = {pc + 43'd1, 4'd0};

  assign taken = first_taken || second_taken;
  assign end_offset = first_taken ? win_offset[3:0] : second_taken ? win_offset[7:4] : LastOffset;
  assign next_pc = first_taken ? win_target[46:0] :
                   second_taken ? win_target[93:47] : next_window_pc;

  assign taken_type = first_taken ? win_type[2:0] : win_type[5:3];
  assign ends_indirect = taken && ((taken_type == HC_TYPE_IND) || (taken_type == HC_TYPE_INDCALL));

  assign slot_valid[0] = win_valid[0];
  assign slot_valid[1] = win_valid[1] && !first_taken;
  assign slot_offset[3:0] = slot_valid[0] ? win_offset[3:0] : 4'd0;
  assign slot_offset[7:4] = slot_valid[1] ? win_offset[7:4] : 4'd0;
  assign slot_type[2:0] = slot_valid[0] ? win_type[2:0] : 3'd0;
  assign slot_type[5:3] = slot_valid[1] ? win_type[5:3] : 3'd0;
  assign slot_rvc = slot_valid & win_rvc;
  assign slot_taken = {second_taken, first_taken};
  assign slot_phys = slot_valid & win_phys;

  // History bits
  assign block_cond = slot_valid & slot_cond;
  assign push_count = {1'b0, block_cond[0]} + {1'b0, block_cond[1]};
  assign push_bits = block_cond[0] ? slot_taken : {1'b0, slot_taken[1]};
  assign path_shift = taken;
  assign path_bits = end_offset[1:0] ^ pc[6:5];

  // Snapshot directions of the block slots
  assign provider_dir = block_cond & slot_provider_dir;
  assign alternate_dir = block_cond & slot_alternate_dir;
  assign new_provider = block_cond & slot_new;
  assign final_dir = block_cond & slot_final_dir;

  assign override = (end_offset != fast_end_offset) || (taken != fast_taken);

endmodule
