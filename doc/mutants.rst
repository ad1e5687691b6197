Mutant campaign
===============

We check that the tests can catch real bugs by planting one-line faults
(mutants) in the RTL. Each mutant changes one operator or constant on one
line, is applied to a copy of the tree, and is run against the test named
in its row. The campaign holds 48 mutants drawn across the units, half of
them in control logic. Every row in the table below is a deliberate test
bug. It only ever exists in a copy under ``build/mutants``.

Drawing mutants
---------------

A unit's share is drawn once its own tests pass, and it joins CI in the
same landing. For example::

   scripts/mutants.py draw --unit rtl/core/hc_ftq.v --count 8 --control 4

The script lists the candidate lines of the unit. A candidate is a code
line that holds an operator or constant from the list below. Comments,
declarations, port connections, loop headers, bit selects and the
assignment operator itself are never changed. A line counts as control
logic when it holds a condition, a case selector or a ternary, or when it
assigns a signal whose name marks control state (valid, enable, ready,
pointer, count, state, grant, flush and similar). Every other line is data.

``shuf`` then draws the control and data lines with a fixed random source,
so the same table and the same RTL always give the same draw. The fault for
each line is drawn the same way from the operators that apply to it.

====.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Unit
     - Tests
     - Reached
   * - hc_btb
     - ``btb_sets``, ``pred_en``
     - Every way, victim choice, ``PRED_EN`` clear
   * - hc_btb_slots
     - ``slot1_flush``, ``window_loop``, ``ras_call_return``
     - Two slots in one window, slot order, returns
   * - hc_ras, hc_ras_restore
     - ``ras_call_return``, ``ras_wrong_path``, ``ras_overflow``
     - Push and pop in s1, flush repair, overflow
   * - hc_tage
     - The tests of M031 to M033
     - s1 to s3 kills, overrides on four threads
   * - hc_upd_tage
     - The tests of M038
     - ``TAGE_EN`` toggled, training on four threads

The tagged-table units reuse the commands of earlier rows, so a whole run
needs no extra baseline for them.

Two rows cannot change what the block does. M040 starts the window-target
mux from a 95-bit zero, which is cut to the 94-bit variable. M042 gives an
invalid second block slot the jump type instead of 0, and the only reader
of that field, hc_ras, looks at it for a taken second slot alone. Both
carry an equivalence reason, and the ``hc_btb`` and ``hc_btb_slots`` jobs
above prove them. The proof step of the script, run alone on each row,
passed with its refuting change rejected (11 s for M040, 6 s for M042).

The first run of the ten rows (``scripts/mutants.py run --id M039,...,M048
--jobs 2`` with ``JOBS=1``) was made on a machine shared with other
builds. Its five baselines took 593 to 809 s, almost all of it the
Verilator build of the testbench, which every row repeats. M039 was
killed after 1,685 s. M040 reached the 1,800 s wall-clock limit before its
test had finished, which is no kill, so it has no verdict from a full
run yet. The run was stopped while the testbench of M041 and M042 was
still building after 20 minutes, because every row was heading for the
same limit. M041 to M048 have no verdict yet, and their result below
reads ``not run``.

Results
-------

The last run of the whole table (``make mutants`` inside ``make ci``)
took 17 min 0 s with eight jobs on an eight-core machine. Each proof
with its refuting run took one to two minutes, on top of the row's
test.

The rows M001 to M038 come from that run, and M039 and M040 from the
first run of the new rows.

=============  =====
Verdict        Rows
=============  =====
killed         29
equivalent     8
waived         2
timeout        1
not run        8
=============  =====

The proved rows are M001, M002, M005, M006, M008, M027, M035 and M037,
and the waived rows are M009 and M010. M040 timed out, and M041 to M048
are not run yet.

Mutants
-------

.. mutant table begin

.. list-table::
   :header-rows: 1
   :widths: 5 14 5 26 26 7 17 8

   * - Id
     - File
     - Line
     - Old text
     - New text
     - Class
     - Test
     - Result
   * - M001
     - rtl/core/hc_ftq.v
     - 538
     - ``train_cut_valid_q <= 1'b0;``
     - ``train_cut_valid_q <= 1'b1;``
     - control
     - ``dv/unit/ftq/run.sh``
     - equivalent
   * - M002
     - rtl/core/hc_ftq.v
     - 391
     - ``rec_valid_q   <= 1'b0;``
     - ``rec_valid_q   <= 1'b1;``
     - control
     - ``dv/unit/ftq/run.sh``
     - equivalent
   * - M003
     - rtl/core/hc_ftq.v
     - 139
     - ``fl_valid_u1  <= fl_valid & port_enable;``
     - ``fl_valid_u1  <= fl_valid | port_enable;``
     - control
     - ``dv/unit/ftq/run.sh``
     - killed
   * - M004
     - rtl/core/hc_ftq.v
     - 143
     - ``rt_valid_u1  <= rt_valid & port_enable;``
     - ``rt_valid_u1  <= rt_valid | port_enable;``
     - control
     - ``dv/unit/ftq/run.sh``
     - killed
   * - M005
     - rtl/core/hc_ftq.v
     - 131
     - ``fl_handle_u1 <= {IDX_W{1'b0}};``
     - ``fl_handle_u1 <= {IDX_W{1'b1}};``
     - data
     - ``dv/unit/ftq/run.sh``
     - equivalent
   * - M006
     - rtl/core/hc_ftq.v
     - 134
     - ``rt_handle_u1 <= {IDX_W{1'b0}};``
     - ``rt_handle_u1 <= {IDX_W{1'b1}};``
     - data
     - ``dv/unit/ftq/run.sh``
     - equivalent
   * - M007
     - rtl/core/hc_ftq.v
     - 352
     - ``assign entry_discard_u1[e] = fl_ok_u1 & entry_valid[e] & (tid_q == fl_tid_u1) &``
     - ``assign entry_discard_u1[e] = fl_ok_u1 & entry_valid[e] & (tid_q != fl_tid_u1) &``
     - data
     - ``dv/unit/ftq/run.sh``
     - killed
   * - M008
     - rtl/core/hc_ftq.v
     - 399
     - ``taken_q       <= {HC_SLOTS{1'b0}};``
     - ``taken_q       <= {HC_SLOTS{1'b1}};``
     - data
     - ``dv/unit/ftq/run.sh``
     - equivalent
   * - M009
     - rtl/core/hc_ftq_fetch.v
     - 87
     - ``last_tid_q     <= {HC_TID_W{1'b1}};``
     - ``last_tid_q     <= {HC_TID_W{1'b0}};``
     - control
     - ``dv/unit/ftq/run.sh``
     - waived
   * - M010
     - rtl/core/hc_ftq_fetch.v
     - 85
     - ``pres_tid_f1    <= {HC_TID_W{1'b0}};``
     - ``pres_tid_f1    <= {HC_TID_W{1'b1}};``
     - data
     - ``dv/unit/ftq/run.sh``
     - waived
   * - M011
     - rtl/core/hc_ftq_first_free.v
     - 16
     - ``8'b???10000: lowest8 = 3'd4;``
     - ``8'b???10001: lowest8 = 3'd4;``
     - control
     - ``dv/unit/ftq/run.sh``
     - killed
   * - M012
     - rtl/core/hc_upd.v
     - 209
     - ``if (sweep_row == HC_SWEEP_ROWS[HC_BTB_SET_W-1:0] - 1'b1) begin``
     - ``if (sweep_row != HC_SWEEP_ROWS[HC_BTB_SET_W-1:0] - 1'b1) begin``
     - control
     - ``dv/unit/upd/run.sh``
     - killed
   * - M013
     - rtl/core/hc_upd.v
     - 207
     - ``end else if (sweep_active) begin``
     - ``end else if (!(sweep_active)) begin``
     - control
     - ``dv/unit/upd/run.sh``
     - killed
   * - M014
     - rtl/core/hc_upd.v
     - 206
     - ``sweep_row    <= {HC_BTB_SET_W{1'b0}};``
     - ``sweep_row    <= {HC_BTB_SET_W{1'b1}};``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M015
     - rtl/core/hc_upd_pkt.v
     - 246
     - ``end else if (~toward_taken & (old_value != 2'd0)) begin``
     - ``end else if (!(~toward_taken & (old_value != 2'd0))) begin``
     - control
     - ``dv/unit/upd/run.sh``
     - killed
   * - M016
     - rtl/core/hc_upd_pkt.v
     - 219
     - ``| (train_cut_incl_u2 ? (offset <= train_cut_offset_u2) : (offset < train_cut_offset_u2));``
     - ``| (train_cut_incl_u2 ? (offset <= train_cut_offset_u2) : (offset <= train_cut_offset_u2));``
     - control
     - ``dv/unit/upd/run.sh``
     - killed
   * - M017
     - rtl/core/hc_upd_pkt.v
     - 129
     - ``& (found_bits[HC_SLOT_DELTA_LSB+:HC_SLOT_DELTA_W] == target_delta)``
     - ``& (found_bits[HC_SLOT_DELTA_LSB+:HC_SLOT_DELTA_W] != target_delta)``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M018
     - rtl/core/hc_upd_pkt.v
     - 222
     - ``assign slot_at_record[block] = snap_svalid[block] & (offset == rec_offset);``
     - ``assign slot_at_record[block] = snap_svalid[block] | (offset == rec_offset);``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M019
     - rtl/core/hc_upd_pkt.v
     - 149
     - ``: ~(window_slot0[HC_SLOT_OFF_LSB+:HC_OFFSET_W] > window_slot1[HC_SLOT_OFF_LSB+:HC_OFFSET_W]);``
     - ``: ~(window_slot0[HC_SLOT_OFF_LSB+:HC_OFFSET_W] >= window_slot1[HC_SLOT_OFF_LSB+:HC_OFFSET_W]);``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M020
     - rtl/core/hc_upd_wbuf.v
     - 100
     - ``tail_ptr <= tail_ptr + 1'b1;``
     - ``tail_ptr <= tail_ptr + 1'b0;``
     - control
     - ``dv/unit/upd/run.sh``
     - killed
   * - M021
     - rtl/core/hc_upd_wbuf.v
     - 112
     - ``btb_pending[packet] <= btb_pending[packet] & ~btb_go;``
     - ``btb_pending[packet] <= btb_pending[packet] | ~btb_go;``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M022
     - rtl/core/hc_upd_recent.v
     - 63
     - ``assign match[row+1] = visible & (row_key[row*KEY_W+:KEY_W] == key);``
     - ``assign match[row+1] = visible | (row_key[row*KEY_W+:KEY_W] == key);``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M023
     - rtl/core/hc_arb.v
     - 141
     - ``end else if (restart) begin``
     - ``end else if (!(restart)) begin``
     - control
     - ``dv/run_tests.sh 'single_quicksort|four_thread_a|pool_full|flush_grant|reset_traffic|protocol_errors|apb|pred_en'``
     - killed
   * - M024
     - rtl/core/hc_arb.v
     - 133
     - ``end else if (predicted) begin``
     - ``end else if (!(predicted)) begin``
     - control
     - ``dv/run_tests.sh 'single_quicksort|four_thread_a|pool_full|flush_grant|reset_traffic|protocol_errors|apb|pred_en'``
     - killed
   * - M025
     - rtl/core/hc_arb.v
     - 79
     - ``+ {2'b00, reserve[2]} + {2'b00, reserve[3]};``
     - ``+ {2'b1, reserve[2]} + {2'b00, reserve[3]};``
     - data
     - ``dv/run_tests.sh 'single_quicksort|four_thread_a|pool_full|flush_grant|reset_traffic|protocol_errors|apb|pred_en'``
     - killed
   * - M026
     - rtl/core/hc_ghr.v
     - 63
     - ``assign repair_flush_bit = repair_mispredict && (repair_type == HC_TYPE_COND);``
     - ``assign repair_flush_bit = repair_mispredict && (repair_type != HC_TYPE_COND);``
     - control
     - ``dv/unit/ghr/run.sh``
     - killed
   * - M027
     - rtl/core/hc_ghr.v
     - 91
     - ``repair_bits  = {1'b0, repair_taken, repair_slot_taken[1]};``
     - ``repair_bits  = {1'b1, repair_taken, repair_slot_taken[1]};``
     - data
     - ``dv/unit/ghr/run.sh``
     - equivalent
   * - M028
     - rtl/core/hc_regs.v
     - 221
     - ``end else if (read_done && (|sel_low)) begin``
     - ``end else if (read_done || (|sel_low)) begin``
     - control
     - ``dv/run_tests.sh 'single_quicksort|four_thread_a|pool_full|flush_grant|reset_traffic|protocol_errors|apb|pred_en'``
     - killed
   * - M029
     - rtl/core/hc_regs.v
     - 232
     - ``read_value = {WORD_W{1'b0}};``
     - ``read_value = {WORD_W{1'b1}};``
     - data
     - ``dv/run_tests.sh 'single_quicksort|four_thread_a|pool_full|flush_grant|reset_traffic|protocol_errors|apb|pred_en'``
     - killed
   * - M030
     - rtl/core/hc_regs.v
     - 219
     - ``latch_owner_q <= {COUNTERS{1'b0}};``
     - ``latch_owner_q <= {COUNTERS{1'b1}};``
     - data
     - ``dv/run_tests.sh 'single_quicksort|four_thread_a|pool_full|flush_grant|reset_traffic|protocol_errors|apb|pred_en'``
     - killed
   * - M031
     - rtl/core/hc_tage_pred.v
     - 137
     - ``assign slot_alternate_dir[k] = has_alternate ? |(alternate_select & table_dir[k]) :``
     - ``assign slot_alternate_dir[k] = has_alternate ? |(alternate_select | table_dir[k]) :``
     - control
     - ``dv/run_tests.sh 'single_period20|single_quicksort|four_thread_a|override_cost|provider_t4'``
     - killed
   * - M032
     - rtl/core/hc_tage_pred.v
     - 179
     - ``assign new_provider = block_cond & slot_new;``
     - ``assign new_provider = block_cond | slot_new;``
     - data
     - ``dv/run_tests.sh 'single_period20|single_quicksort|four_thread_a|override_cost|provider_t4'``
     - killed
   * - M033
     - rtl/core/hc_tage_hash.v
     - 21
     - ``assign tid_index = {tid, {(HC_FOLD_IDX_W - HC_TID_W) {1'b0}}};``
     - ``assign tid_index = {tid, {(HC_FOLD_IDX_W + HC_TID_W) {1'b0}}};``
     - data
     - ``dv/run_tests.sh 'single_period20|single_quicksort|four_thread_a|override_cost|provider_t4'``
     - killed
   * - M034
     - rtl/core/hc_ghr.v
     - 384
     - ``end else if (clear) begin``
     - ``end else if (!(clear)) begin``
     - control
     - ``dv/unit/ghr/run.sh``
     - killed
   * - M035
     - rtl/core/hc_ghr.v
     - 131
     - ``repair_bits  = {1'b0, repair_taken, repair_slot_taken[1]};``
     - ``repair_bits  = {1'b1, repair_taken, repair_slot_taken[1]};``
     - data
     - ``dv/unit/ghr/run.sh``
     - equivalent
   * - M036
     - rtl/core/hc_upd_tage_slot.v
     - 59
     - ``assign useless[index] = entry_in[index*ENTRY_W+HC_TE_U_LSB+:U_W] == {U_W{1'b0}};``
     - ``assign useless[index] = entry_in[index*ENTRY_W+HC_TE_U_LSB+:U_W] == {U_W{1'b1}};``
     - control
     - ``dv/unit/updt/run.sh``
     - killed
   * - M037
     - rtl/core/hc_upd_tage_slot.v
     - 93
     - ``: counter - {{(CTR_W - 1) {1'b0}}, |counter};``
     - ``: counter - {{(CTR_W + 1) {1'b0}}, |counter};``
     - data
     - ``dv/unit/updt/run.sh``
     - equivalent
   * - M038
     - rtl/core/hc_upd_age.v
     - 79
     - ``end else if (sweep_start) begin``
     - ``end else if (!(sweep_start)) begin``
     - control
     - ``dv/run_tests.sh 'write_wait_aging|age_meet|tage_en'``
     - killed
   * - M039
     - rtl/core/hc_btb.v
     - 139
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - control
     - ``dv/run_tests.sh 'btb_sets|pred_en'``
     - killed
   * - M040
     - rtl/core/hc_btb.v
     - 261
     - ``win_target_mux = {94{1'b0}};``
     - ``win_target_mux = {95{1'b0}};``
     - data
     - ``dv/run_tests.sh 'btb_sets|pred_en'``
     - timeout
   * - M041
     - rtl/core/hc_btb.v
     - 265
     - ``win_type_mux   = win_type_mux | ({6{select_s1[n]}} & way_win_type[6*n+:6]);``
     - ``win_type_mux   = win_type_mux & ({6{select_s1[n]}} & way_win_type[6*n+:6]);``
     - data
     - ``dv/run_tests.sh 'btb_sets|pred_en'``
     - not run
   * - M042
     - rtl/core/hc_btb_slots.v
     - 107
     - ``assign slot_type[5:3] = slot_valid[1] ? branch_type[second_phys] : 3'd0;``
     - ``assign slot_type[5:3] = slot_valid[1] ? branch_type[second_phys] : 3'd1;``
     - control
     - ``dv/run_tests.sh 'slot1_flush|window_loop|ras_call_return'``
     - not run
   * - M043
     - rtl/core/hc_btb_slots.v
     - 115
     - ``assign second_cond = slot_valid[1] && (slot_type[5:3] == HC_TYPE_COND);``
     - ``assign second_cond = slot_valid[1] || (slot_type[5:3] == HC_TYPE_COND);``
     - data
     - ``dv/run_tests.sh 'slot1_flush|window_loop|ras_call_return'``
     - not run
   * - M044
     - rtl/core/hc_ras.v
     - 195
     - ``end else if (s1_hit && pop_s1) begin``
     - ``end else if (s1_hit || pop_s1) begin``
     - control
     - ``dv/run_tests.sh 'ras_call_return|ras_wrong_path|ras_overflow'``
     - not run
   * - M045
     - rtl/core/hc_ras.v
     - 120
     - ``assign repair_branch = (repair_kind == HC_FLUSH_MISPREDICT) && repair_taken;``
     - ``assign repair_branch = (repair_kind == HC_FLUSH_MISPREDICT) || repair_taken;``
     - data
     - ``dv/run_tests.sh 'ras_call_return|ras_wrong_path|ras_overflow'``
     - not run
   * - M046
     - rtl/core/hc_ras_restore.v
     - 44
     - ``assign return_low = {1'b0, end_offset} + (taken_rvc ? 5'd1 : 5'd2);``
     - ``assign return_low = {1'b1, end_offset} + (taken_rvc ? 5'd1 : 5'd2);``
     - control
     - ``dv/run_tests.sh 'ras_call_return|ras_wrong_path|ras_overflow'``
     - not run
   * - M047
     - rtl/core/hc_tage.v
     - 260
     - ``valid_s2           <= 1'b0;``
     - ``valid_s2           <= 1'b1;``
     - control
     - ``dv/run_tests.sh 'single_period20|single_quicksort|four_thread_a|override_cost|provider_t4'``
     - not run
   * - M048
     - rtl/core/hc_upd_tage.v
     - 67
     - ``& (entry[HC_TE_TID_LSB+:HC_TID_W] == train_tid_u2);``
     - ``& (entry[HC_TE_TID_LSB+:HC_TID_W] != train_tid_u2);``
     - data
     - ``dv/run_tests.sh 'write_wait_aging|age_meet|tage_en'``
     - not run

.. mutant table end
