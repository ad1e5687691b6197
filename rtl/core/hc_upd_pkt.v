// We rebuild the BTB view of the block's set from the recent-row records and
// the snapshot, find the way that holds the window for this thread, and let
// the flush record pick one masked BTB write. The bimodal entry starts from
// the newest record or the snapshot and steps the resolved conditional slots
// when the tagged training allows it.

`include "hc_widths.vh"

module hc_upd_pkt (
    input wire                  train_valid_u2,
    input wire [           1:0] train_tid_u2,
    input wire [`HC_SNAP_W-1:0] train_snap_u2,
    input wire [           1:0] train_resolved_u2,
    input wire [           1:0] train_taken_u2,
    input wire                  train_cut_valid_u2,
    input wire [           3:0] train_cut_offset_u2,
    input wire                  train_cut_incl_u2,
    input wire                  train_rec_valid_u2,
    input wire [ `HC_REC_W-1:0] train_rec_u2,
    input wire [           1:0] lfsr_way_u2,
    input wire                  bim_step_en_u2,

    output wire [      `HC_BTB_SET_W-1:0] btb_set_u2,
    output wire [                   12:0] bim_idx_u2,
    input  wire [                    3:0] recent_btb_hit_u2,
    input  wire [`HC_BTB_ENTRY_ALL_W-1:0] recent_btb_entry_u2,
    input  wire                           recent_bim_hit_u2,
    input  wire [                    3:0] recent_bim_entry_u2,

    output wire                       btb_valid_u2,
    output wire [                1:0] btb_way_u2,
    output wire [`HC_BTB_ENTRY_W-1:0] btb_entry_u2,
    output wire [`HC_BTB_ENTRY_W-1:0] btb_mask_u2,
    output wire                       btb_alloc_u2,
    output wire                       bim_valid_u2,
    output wire [                3:0] bim_entry_u2,
    output wire [                1:0] bim_changed_u2,

    output wire [1:0] stat_cond_u2,
    output wire       stat_misp_u2
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REGION_W = HC_VADDR_W - HC_REGION_LSB;
  localparam integer FIELDS_W = HC_SLOT_OFF_LSB;

  // Snapshot fields
  wire                      snap_hit = train_snap_u2[HC_SN_HIT_BIT];
  wire [               1:0] snap_way = train_snap_u2[HC_SN_WAY_LSB+:2];
  wire [   HC_BTB_WAYS-1:0] snap_valids = train_snap_u2[HC_SN_VALIDS_LSB+:HC_BTB_WAYS];
  wire [HC_BTB_ENTRY_W-1:0] snap_entry = train_snap_u2[HC_SN_ENTRY_LSB+:HC_BTB_ENTRY_W];
  wire [HC_BIM_ENTRY_W-1:0] snap_bim = train_snap_u2[HC_SN_BIM_LSB+:HC_BIM_ENTRY_W];
  wire [      HC_SLOTS-1:0] snap_phys = train_snap_u2[HC_SN_PHYS_LSB+:HC_SLOTS];
  wire [      HC_SLOTS-1:0] snap_svalid = train_snap_u2[HC_SN_SVALID_LSB+:HC_SLOTS];
  // The start offset inside the window plays no part in training.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    HC_VADDR_W-1:1] start_pc = train_snap_u2[HC_SN_START_LSB+:HC_VADDR_W-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Table hashes
  wire [  HC_BTB_TAG_W-1:0] btb_tag = start_pc[26:15] ^ start_pc[38:27];

  assign btb_set_u2 = start_pc[14:5] ^ {train_tid_u2, 8'b0};
  assign bim_idx_u2 = {start_pc[15:5] ^ start_pc[26:16], train_tid_u2};

  // Flush record
  wire [HC_FLUSH_KIND_W-1:0] rec_kind = train_rec_u2[HC_RC_KIND_LSB+:HC_FLUSH_KIND_W];
  wire [HC_OFFSET_W-1:0] rec_offset = train_rec_u2[HC_RC_OFF_LSB+:HC_OFFSET_W];
  wire [HC_TYPE_W-1:0] rec_type = train_rec_u2[HC_RC_TYPE_LSB+:HC_TYPE_W];
  wire rec_rvc = train_rec_u2[HC_RC_RVC_BIT];
  wire rec_taken = train_rec_u2[HC_RC_TAKEN_BIT];
  wire [HC_VADDR_W-1:1] rec_pc = train_rec_u2[HC_RC_PC_LSB+:HC_VADDR_W-1];

  wire rec_present = train_valid_u2 & train_rec_valid_u2;
  wire rec_mispredict = rec_present & (rec_kind == HC_FLUSH_MISPREDICT);
  wire rec_notbranch = rec_present & (rec_kind == HC_FLUSH_NOTBRANCH);

  // Target region against the block
  // A taken indirect jump or call out of reach is kept as a far slot, with
  // delta 10 and zero target bits, and compares equal to any other far target.
  wire [REGION_W-1:0] region_diff = rec_pc[HC_VADDR_W-1:HC_REGION_LSB] - start_pc[HC_VADDR_W-1:HC_REGION_LSB];
  wire in_reach = (region_diff == {REGION_W{1'b0}})
                | (region_diff == {{(REGION_W-1){1'b0}}, 1'b1})
                | (&region_diff);
  wire rec_indirect = (rec_type == HC_TYPE_IND) | (rec_type == HC_TYPE_INDCALL);
  wire far_target = rec_taken & rec_indirect & ~in_reach;
  wire target_storable = in_reach | far_target;
  wire [HC_SLOT_DELTA_W-1:0] target_delta = far_target ? HC_DELTA_FAR : region_diff[HC_SLOT_DELTA_W-1:0];
  wire [HC_SLOT_TGT_W-1:0] stored_bits = far_target ? {HC_SLOT_TGT_W{1'b0}} : rec_pc[HC_REGION_LSB-1:1];

  wire [HC_SLOT_W-1:0] new_slot = {1'b1, rec_offset, rec_type, rec_rvc, target_delta, stored_bits};

  // Way views
  wire [HC_BTB_WAYS-1:0] snap_way_hit = snap_hit ? (4'b0001 << snap_way) : 4'b0000;
  wire [HC_BTB_WAYS-1:0] view_valid;
  wire [HC_BTB_WAYS-1:0] view_owner;
  wire [HC_BTB_WAYS*HC_BTB_ENTRY_W-1:0] view_entries;

  genvar way;
  generate
    for (way = 0; way < HC_BTB_WAYS; way = way + 1) begin : g_view
      wire from_record = recent_btb_hit_u2[way];
      wire known = from_record | snap_way_hit[way];
      wire [HC_BTB_ENTRY_W-1:0] entry = from_record ? recent_btb_entry_u2[way*HC_BTB_ENTRY_W+:HC_BTB_ENTRY_W] : snap_entry;

      assign view_valid[way] = known ? entry[HC_BTB_VALID_BIT] : snap_valids[way];
      assign view_owner[way] = known
                             & entry[HC_BTB_VALID_BIT]
                             & (entry[HC_BTB_TID_LSB+:HC_TID_W] == train_tid_u2)
                             & (entry[HC_BTB_TAG_LSB+:HC_BTB_TAG_W] == btb_tag);
      assign view_entries[way*HC_BTB_ENTRY_W+:HC_BTB_ENTRY_W] = entry;
    end
  endgenerate

  // Window way
  wire window_found = |view_owner;
  wire [1:0] window_way = view_owner[0] ? 2'd0 : view_owner[1] ? 2'd1 : view_owner[2] ? 2'd2 : 2'd3;
  wire [HC_BTB_ENTRY_W-1:0] window_entry = view_entries[window_way*HC_BTB_ENTRY_W+:HC_BTB_ENTRY_W];
  wire [HC_SLOT_W-1:0] window_slot0 = window_entry[HC_BTB_SLOT0_LSB+:HC_SLOT_W];
  wire [HC_SLOT_W-1:0] window_slot1 = window_entry[HC_BTB_SLOT1_LSB+:HC_SLOT_W];

  // Slot at the record offset
  wire [HC_SLOTS-1:0] slot_at_offset;

  assign slot_at_offset[0] = window_slot0[HC_SLOT_VALID_BIT] & (window_slot0[HC_SLOT_OFF_LSB+:HC_OFFSET_W] == rec_offset);
  assign slot_at_offset[1] = window_slot1[HC_SLOT_VALID_BIT] & (window_slot1[HC_SLOT_OFF_LSB+:HC_OFFSET_W] == rec_offset);

  wire slot_found = |slot_at_offset;
  wire found_slot = ~slot_at_offset[0];
  wire [HC_SLOT_W-1:0] found_bits = found_slot ? window_slot1 : window_slot0;

  wire same_target = target_storable
                   & (found_bits[HC_SLOT_DELTA_LSB+:HC_SLOT_DELTA_W] == target_delta)
                   & (found_bits[HC_SLOT_TGT_LSB+:HC_SLOT_TGT_W] == stored_bits);
  wire kind_differs = (found_bits[HC_SLOT_TYPE_LSB+:HC_TYPE_W] != rec_type)
                    | (found_bits[HC_SLOT_RVC_BIT] != rec_rvc);
  wire slot_stale = kind_differs | (rec_taken & ~same_target);

  // BTB decision
  // A not-taken outcome says nothing about the target, so it rewrites only
  // type and compressed flag.
  wire clear_notbranch = rec_notbranch & window_found & slot_found;
  wire rewrite = rec_mispredict & window_found & slot_found & slot_stale;
  wire rewrite_kind = rewrite & ~rec_taken;
  wire rewrite_fields = rewrite & rec_taken & target_storable;
  wire rewrite_clear = rewrite & rec_taken & ~target_storable;
  wire insert = rec_mispredict & rec_taken & window_found & ~slot_found & target_storable;
  wire allocate = rec_mispredict & rec_taken & ~window_found & target_storable;

  // Window loops
  // A conditional that branches back into its own window at or before itself
  // is kept on an insert, because its next iteration is fetched before a
  // retired re-insertion could reach the table. A jump or other always-taken
  // branch in the loop body, stored or being inserted, disqualifies it.
  wire [HC_SLOTS-1:0] window_loop;

  genvar candidate;
  generate
    for (candidate = 0; candidate < HC_SLOTS; candidate = candidate + 1) begin : g_loop
      wire [HC_SLOT_W-1:0] slot_bits = (candidate == 0) ? window_slot0 : window_slot1;
      wire [HC_SLOT_W-1:0] other_bits = (candidate == 0) ? window_slot1 : window_slot0;
      wire [HC_OFFSET_W-1:0] loop_end = slot_bits[HC_SLOT_OFF_LSB+:HC_OFFSET_W];
      wire [HC_OFFSET_W-1:0] loop_start = slot_bits[HC_SLOT_TGT_LSB+:HC_OFFSET_W];
      wire [HC_OFFSET_W-1:0] other_offset = other_bits[HC_SLOT_OFF_LSB+:HC_OFFSET_W];

      wire backward = slot_bits[HC_SLOT_VALID_BIT]
                    & (slot_bits[HC_SLOT_TYPE_LSB+:HC_TYPE_W] == HC_TYPE_COND)
                    & (slot_bits[HC_SLOT_DELTA_LSB+:HC_SLOT_DELTA_W] == {HC_SLOT_DELTA_W{1'b0}})
                    & (slot_bits[HC_SLOT_TGT_LSB+HC_OFFSET_W+:HC_SLOT_TGT_W-HC_OFFSET_W] == start_pc[HC_REGION_LSB-1:HC_OFFSET_W+1])
                    & (loop_start <= loop_end);

      wire other_exits = other_bits[HC_SLOT_VALID_BIT]
                       & (other_bits[HC_SLOT_TYPE_LSB+:HC_TYPE_W] != HC_TYPE_COND)
                       & (other_offset >= loop_start)
                       & (other_offset < loop_end);
      wire record_exits = (rec_type != HC_TYPE_COND) & (rec_offset >= loop_start) & (rec_offset < loop_end);

      assign window_loop[candidate] = backward & ~other_exits & ~record_exits;
    end
  endgenerate

  // Insert victim
  // A lone window loop stays, otherwise equal offsets replace slot 1, the one
  // s1 ignores.
  wire insert_slot = ~window_slot0[HC_SLOT_VALID_BIT] ? 1'b0
                   : ~window_slot1[HC_SLOT_VALID_BIT] ? 1'b1
                   : (window_loop[0] ^ window_loop[1]) ? window_loop[0]
                   : ~(window_slot0[HC_SLOT_OFF_LSB+:HC_OFFSET_W] > window_slot1[HC_SLOT_OFF_LSB+:HC_OFFSET_W]);

  wire [1:0] alloc_way = ~view_valid[0] ? 2'd0
                       : ~view_valid[1] ? 2'd1
                       : ~view_valid[2] ? 2'd2
                       : ~view_valid[3] ? 2'd3
                       : lfsr_way_u2;

  // Slot written in the window way
  wire target_slot = insert ? insert_slot : found_slot;
  wire [HC_SLOT_W-1:0] target_bits = target_slot ? window_slot1 : window_slot0;

  reg [HC_SLOT_W-1:0] written_slot;
  reg [HC_SLOT_W-1:0] written_mask;

  always @* begin
    written_slot = target_bits;
    written_mask = {HC_SLOT_W{1'b0}};

    if (insert) begin
      written_slot = new_slot;
      written_mask = {HC_SLOT_W{1'b1}};
    end else if (rewrite_kind) begin
      written_slot[HC_SLOT_RVC_BIT] = rec_rvc;
      written_slot[HC_SLOT_TYPE_LSB+:HC_TYPE_W] = rec_type;
      written_mask[HC_SLOT_RVC_BIT] = 1'b1;
      written_mask[HC_SLOT_TYPE_LSB+:HC_TYPE_W] = {HC_TYPE_W{1'b1}};
    end else if (rewrite_fields) begin
      written_slot[FIELDS_W-1:0] = new_slot[FIELDS_W-1:0];
      written_mask[FIELDS_W-1:0] = {FIELDS_W{1'b1}};
    end else if (rewrite_clear | clear_notbranch) begin
      written_slot[HC_SLOT_VALID_BIT] = 1'b0;
      written_mask[HC_SLOT_VALID_BIT] = 1'b1;
    end
  end

  // Entry after the write
  localparam integer HEAD_W = HC_BTB_ENTRY_W - HC_BTB_TAG_LSB;

  wire [HC_BTB_ENTRY_W-1:0] alloc_entry = {
    1'b1, train_tid_u2, btb_tag, {HC_SLOT_W{1'b0}}, new_slot
  };
  wire [HC_BTB_ENTRY_W-1:0] slot_entry = target_slot
      ? {window_entry[HC_BTB_ENTRY_W-1:HC_BTB_TAG_LSB], written_slot, window_slot0}
      : {window_entry[HC_BTB_ENTRY_W-1:HC_BTB_SLOT1_LSB], written_slot};
  wire [HC_BTB_ENTRY_W-1:0] slot_mask = target_slot
      ? {{HEAD_W{1'b0}}, written_mask, {HC_SLOT_W{1'b0}}}
      : {{(HEAD_W + HC_SLOT_W) {1'b0}}, written_mask};

  assign btb_valid_u2 = clear_notbranch | rewrite | insert | allocate;
  assign btb_way_u2   = allocate ? alloc_way : window_way;
  assign btb_entry_u2 = allocate ? alloc_entry : slot_entry;
  assign btb_mask_u2  = allocate ? {HC_BTB_ENTRY_W{1'b1}} : slot_mask;
  assign btb_alloc_u2 = allocate;

  // Block slots from the snapshot
  wire [HC_OFFSET_W-1:0] snap_offset0 = snap_entry[HC_BTB_SLOT0_LSB+HC_SLOT_OFF_LSB+:HC_OFFSET_W];
  wire [HC_OFFSET_W-1:0] snap_offset1 = snap_entry[HC_BTB_SLOT1_LSB+HC_SLOT_OFF_LSB+:HC_OFFSET_W];
  wire [HC_TYPE_W-1:0] snap_type0 = snap_entry[HC_BTB_SLOT0_LSB+HC_SLOT_TYPE_LSB+:HC_TYPE_W];
  wire [HC_TYPE_W-1:0] snap_type1 = snap_entry[HC_BTB_SLOT1_LSB+HC_SLOT_TYPE_LSB+:HC_TYPE_W];
  wire [HC_SLOTS-1:0] slot_trains;
  wire [HC_SLOTS-1:0] slot_at_record;

  genvar block;
  generate
    for (block = 0; block < HC_SLOTS; block = block + 1) begin : g_block
      wire [HC_OFFSET_W-1:0] offset = snap_phys[block] ? snap_offset1 : snap_offset0;
      wire [HC_TYPE_W-1:0] slot_type = snap_phys[block] ? snap_type1 : snap_type0;
      wire conditional = snap_svalid[block] & (slot_type == HC_TYPE_COND);
      wire inside_cut = ~train_cut_valid_u2
                      | (train_cut_incl_u2 ? (offset <= train_cut_offset_u2) : (offset < train_cut_offset_u2));

      assign slot_trains[block] = train_valid_u2 & conditional & train_resolved_u2[block] & inside_cut;
      assign slot_at_record[block] = snap_svalid[block] & (offset == rec_offset);
    end
  endgenerate

  // Bimodal counters
  wire [HC_BIM_ENTRY_W-1:0] bim_base = recent_bim_hit_u2 ? recent_bim_entry_u2 : snap_bim;
  wire fresh_conditional = (insert | allocate) & (rec_type == HC_TYPE_COND);
  wire fresh_slot = allocate ? 1'b0 : insert_slot;

  genvar counter;
  generate
    for (counter = 0; counter < HC_SLOTS; counter = counter + 1) begin : g_counter
      localparam [0:0] INDEX = counter;
      wire [1:0] old_value = bim_base[2*counter+:2];
      wire from_first = slot_trains[0] & (snap_phys[0] == INDEX);
      wire from_second = slot_trains[1] & (snap_phys[1] == INDEX);
      wire toward_taken = from_first ? train_taken_u2[0] : train_taken_u2[1];
      wire step = bim_step_en_u2 & (from_first | from_second);
      reg [1:0] new_value;

      always @* begin
        new_value = old_value;
        if (step) begin
          if (toward_taken & (old_value != 2'd3)) begin
            new_value = old_value + 2'd1;
          end else if (~toward_taken & (old_value != 2'd0)) begin
            new_value = old_value - 2'd1;
          end
        end
        if (fresh_conditional & (fresh_slot == INDEX)) begin
          new_value = HC_CTR2_NEW;
        end
      end

      assign bim_entry_u2[2*counter+:2] = new_value;
      assign bim_changed_u2[counter] = new_value != old_value;
    end
  endgenerate

  assign bim_valid_u2 = train_valid_u2 & (|bim_changed_u2);

  // Statistics
  wire misp_conditional = rec_mispredict & (rec_type == HC_TYPE_COND);
  wire unseen_conditional = misp_conditional & ~(|slot_at_record);

  assign stat_cond_u2 = {1'b0, slot_trains[0]} + {1'b0, slot_trains[1]} + {1'b0, unseen_conditional};
  assign stat_misp_u2 = misp_conditional;

endmodule
