// Tagged-table part of the u2 packet. We start each table from its newest
// recent record or the snapshot entry, train block slot 0 and then slot 1 on
// what slot 0 left, and write back only the fields that moved. The thread's
// use-alternate counter goes through the same two steps.

`include "hc_widths.vh"

module hc_upd_tage (
    input wire                  train_valid_u2,
    input wire [           1:0] train_tid_u2,
    input wire [`HC_SNAP_W-1:0] train_snap_u2,
    input wire [           1:0] train_resolved_u2,
    input wire [           1:0] train_taken_u2,
    input wire                  train_cut_valid_u2,
    input wire [           3:0] train_cut_offset_u2,
    input wire                  train_cut_incl_u2,
    input wire [          15:0] lfsr_u2,
    input wire [          15:0] usealt_ctr,

    output wire [`HC_TAGE_IDX_ALL_W-1:0] tage_idx_u2,
    input wire [6:0] recent_hit_u2,
    input wire [`HC_TAGE_ENTRY_ALL_W-1:0] recent_entry_u2,

    output wire [                     6:0] tage_wr_valid_u2,
    output wire [`HC_TAGE_ENTRY_ALL_W-1:0] tage_wr_entry_u2,
    output wire [`HC_TAGE_ENTRY_ALL_W-1:0] tage_wr_mask_u2,
    output wire                            usealt_wr_u2,
    output wire [                     3:0] usealt_value_u2,
    output wire                            alloc_attempt_u2,
    output wire                            bim_step_en_u2
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = HC_TAGE_TABLES;
  localparam integer ENTRY_W = HC_TAGE_ENTRY_W;
  localparam integer ENTRIES_W = TABLES * ENTRY_W;
  localparam integer TAGS_W = TABLES * HC_TAGE_TAG_W;
  localparam integer NUM_W = HC_TAGE_NUM_W;

  // Snapshot fields
  wire                 snap_tage_en = train_snap_u2[HC_SN_TAGE_EN_BIT];
  wire [    NUM_W-1:0] snap_provider = train_snap_u2[HC_SN_PROV_LSB+:NUM_W];
  wire [ HC_SLOTS-1:0] snap_provider_dir = train_snap_u2[HC_SN_PDIR_LSB+:HC_SLOTS];
  wire [ HC_SLOTS-1:0] snap_alternate_dir = train_snap_u2[HC_SN_ADIR_LSB+:HC_SLOTS];
  wire [ HC_SLOTS-1:0] snap_provider_new = train_snap_u2[HC_SN_NEWP_LSB+:HC_SLOTS];
  wire [ HC_SLOTS-1:0] snap_final_dir = train_snap_u2[HC_SN_FDIR_LSB+:HC_SLOTS];
  wire [   TAGS_W-1:0] snap_tags = train_snap_u2[HC_SN_TTAG_LSB+:TAGS_W];
  wire [ENTRIES_W-1:0] snap_entries = train_snap_u2[HC_SN_TENT_LSB+:ENTRIES_W];
  wire [ HC_SLOTS-1:0] snap_phys = train_snap_u2[HC_SN_PHYS_LSB+:HC_SLOTS];
  wire [ HC_SLOTS-1:0] snap_svalid = train_snap_u2[HC_SN_SVALID_LSB+:HC_SLOTS];

  assign tage_idx_u2 = train_snap_u2[HC_SN_TIDX_LSB+:TABLES*HC_TAGE_IDX_W];

  // Base entries
  wire [ENTRIES_W-1:0] base_entries;
  wire [   TABLES-1:0] provider_live;
  wire [   TABLES-1:0] above_provider;

  genvar index;
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_base
      localparam [NUM_W-1:0] NUMBER = index + 1;
      wire [ENTRY_W-1:0] entry = recent_hit_u2[index]
          ? recent_entry_u2[index*ENTRY_W+:ENTRY_W] : snap_entries[index*ENTRY_W+:ENTRY_W];
      wire holds_block = (entry[HC_TE_TAG_LSB+:HC_TAGE_TAG_W] == snap_tags[index*HC_TAGE_TAG_W+:HC_TAGE_TAG_W])
                       & (entry[HC_TE_TID_LSB+:HC_TID_W] == train_tid_u2);

      assign base_entries[index*ENTRY_W+:ENTRY_W] = entry;
      assign provider_live[index] = (snap_provider == NUMBER) & holds_block;
      assign above_provider[index] = NUMBER > snap_provider;
    end
  endgenerate

  // Trained block slots
  localparam integer SLOT0_LSB = HC_SN_ENTRY_LSB + HC_BTB_SLOT0_LSB;
  localparam integer SLOT1_LSB = HC_SN_ENTRY_LSB + HC_BTB_SLOT1_LSB;

  wire [HC_OFFSET_W-1:0] snap_offset0 = train_snap_u2[SLOT0_LSB+HC_SLOT_OFF_LSB+:HC_OFFSET_W];
  wire [HC_OFFSET_W-1:0] snap_offset1 = train_snap_u2[SLOT1_LSB+HC_SLOT_OFF_LSB+:HC_OFFSET_W];
  wire [HC_TYPE_W-1:0] snap_type0 = train_snap_u2[SLOT0_LSB+HC_SLOT_TYPE_LSB+:HC_TYPE_W];
  wire [HC_TYPE_W-1:0] snap_type1 = train_snap_u2[SLOT1_LSB+HC_SLOT_TYPE_LSB+:HC_TYPE_W];
  wire [HC_SLOTS-1:0] slot_trains;

  genvar block;
  generate
    for (block = 0; block < HC_SLOTS; block = block + 1) begin : g_block
      wire [HC_OFFSET_W-1:0] offset = snap_phys[block] ? snap_offset1 : snap_offset0;
      wire [HC_TYPE_W-1:0] slot_type = snap_phys[block] ? snap_type1 : snap_type0;
      wire conditional = snap_svalid[block] & (slot_type == HC_TYPE_COND);
      wire inside_cut = ~train_cut_valid_u2
                      | (train_cut_incl_u2 ? (offset <= train_cut_offset_u2) : (offset < train_cut_offset_u2));

      assign slot_trains[block] = train_valid_u2 & snap_tage_en & conditional & train_resolved_u2[block] & inside_cut;
    end
  endgenerate

  // Only bit 2 of the LFSR picks a tagged victim.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           14:0] lfsr_unused = {lfsr_u2[15:3], lfsr_u2[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Use-alternate counter of the thread
  wire [HC_USEALT_W-1:0] usealt_base = usealt_ctr[train_tid_u2*HC_USEALT_W+:HC_USEALT_W];

  // Slot 0
  // Slot 0 only allocates above the provider, so the provider entry still
  // holds its tag for slot 1 and one compare on the base entries serves both.
  wire [  ENTRIES_W-1:0] slot0_entries;
  wire [HC_USEALT_W-1:0] slot0_usealt;
  wire [     TABLES-1:0] slot0_alloc;
  wire                   slot0_attempt;

  hc_upd_tage_slot u_slot0 (
      .step_valid    (slot_trains[0]),
      .step_phys     (snap_phys[0]),
      .step_taken    (train_taken_u2[0]),
      .provider_dir  (snap_provider_dir[0]),
      .alternate_dir (snap_alternate_dir[0]),
      .provider_new  (snap_provider_new[0]),
      .final_dir     (snap_final_dir[0]),
      .provider_live (provider_live),
      .above_provider(above_provider),
      .lfsr_pick     (lfsr_u2[2]),
      .tid           (train_tid_u2),
      .tags          (snap_tags),
      .entry_in      (base_entries),
      .usealt_in     (usealt_base),
      .alloc_in      ({TABLES{1'b0}}),
      .entry_out     (slot0_entries),
      .usealt_out    (slot0_usealt),
      .alloc_out     (slot0_alloc),
      .attempt       (slot0_attempt)
  );

  // Slot 1
  wire [  ENTRIES_W-1:0] final_entries;
  wire [HC_USEALT_W-1:0] final_usealt;
  wire [     TABLES-1:0] final_alloc;
  wire                   slot1_attempt;

  hc_upd_tage_slot u_slot1 (
      .step_valid    (slot_trains[1]),
      .step_phys     (snap_phys[1]),
      .step_taken    (train_taken_u2[1]),
      .provider_dir  (snap_provider_dir[1]),
      .alternate_dir (snap_alternate_dir[1]),
      .provider_new  (snap_provider_new[1]),
      .final_dir     (snap_final_dir[1]),
      .provider_live (provider_live),
      .above_provider(above_provider),
      .lfsr_pick     (lfsr_u2[2]),
      .tid           (train_tid_u2),
      .tags          (snap_tags),
      .entry_in      (slot0_entries),
      .usealt_in     (slot0_usealt),
      .alloc_in      (slot0_alloc),
      .entry_out     (final_entries),
      .usealt_out    (final_usealt),
      .alloc_out     (final_alloc),
      .attempt       (slot1_attempt)
  );

  // Writes and masks
  // An allocation always writes its whole entry, even one that rebuilds the
  // base bit for bit, because the record and the RAM may disagree.
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_write
      wire [ENTRY_W-1:0] base = base_entries[index*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] after = final_entries[index*ENTRY_W+:ENTRY_W];
      wire ctr0_moved = after[HC_TE_CTR0_LSB+:HC_TAGE_CTR_W] != base[HC_TE_CTR0_LSB+:HC_TAGE_CTR_W];
      wire ctr1_moved = after[HC_TE_CTR1_LSB+:HC_TAGE_CTR_W] != base[HC_TE_CTR1_LSB+:HC_TAGE_CTR_W];
      wire useful_moved = after[HC_TE_U_LSB+:HC_TAGE_U_W] != base[HC_TE_U_LSB+:HC_TAGE_U_W];
      wire changed = after != base;
      wire [ENTRY_W-1:0] field_mask = {
        {(ENTRY_W - HC_TE_TAG_LSB) {1'b0}},
        {HC_TAGE_U_W{useful_moved}},
        {HC_TAGE_CTR_W{ctr1_moved}},
        {HC_TAGE_CTR_W{ctr0_moved}}
      };

      // Gated by the train valid so that a snapshot read that was never
      // written cannot make the write valid unknown in gate-level runs
      assign tage_wr_valid_u2[index] = train_valid_u2 & (changed | final_alloc[index]);
      assign tage_wr_mask_u2[index*ENTRY_W+:ENTRY_W] = final_alloc[index] ? {ENTRY_W{1'b1}}
                                                     : ~changed ? {ENTRY_W{1'b0}}
                                                     : field_mask;
    end
  endgenerate

  assign tage_wr_entry_u2 = final_entries;

  // Use-alternate write
  assign usealt_wr_u2 = final_usealt != usealt_base;
  assign usealt_value_u2 = final_usealt;

  assign alloc_attempt_u2 = slot0_attempt | slot1_attempt;

  // The bimodal step yields to a tagged provider even when its entry is gone.
  assign bim_step_en_u2 = ~snap_tage_en | (snap_provider == {NUM_W{1'b0}});

endmodule
