Mutant campaign
===============

We check that the tests can catch real bugs by planting one-line faults
(mutants) in the RTL. Each mutant changes one operator or constant on one
line, is applied to a copy of the tree, and is run against the test named
in its row. The campaign holds 30 mutants drawn across the units, half of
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

======================  ==================================================
Operator                Change
======================  ==================================================
eq-to-ne, ne-to-eq      ``==`` and ``!=`` swapped
lt-to-le, le-to-lt      ``<`` and ``<=`` swapped (comparisons only)
gt-to-ge, ge-to-gt      ``>`` and ``>=`` swapped
and-to-or, or-to-and    ``&&`` and ``||`` swapped
band-to-bor             binary ``&`` becomes ``|``
bor-to-band             binary ``|`` becomes ``&``
xor-to-and              binary ``^`` becomes ``&``
add-to-sub              binary ``+`` becomes ``-``
sub-to-add              binary ``-`` becomes ``+``
const-bit-flip          bit 0 of a constant inverted (``4'd8`` becomes ``4'd9``)
invert-condition        ``if (c)`` becomes ``if (!(c))``
======================  ==================================================

The rows are appended to ``dv/mutants/mutants.tsv`` and to the table on this
page, with the unit's own testbench as the default test (``dv/unit/ftq/run.sh``
for hc_ftq). Units without one need ``--test`` with a top-level test command.
A later draw only adds rows, and never draws a line that already has one.

Running mutants
---------------

``make mutants`` runs the whole table with one job per core and fails
unless every row ends as killed, equivalent or waived. Set ``MUTANT_JOBS``
to change the job count. On an 8-core machine it calls::

   scripts/mutants.py run --jobs 8 --timeout 900

``--id M007,M012`` runs a few rows. Every test command is first run once on
an unmutated copy (the baseline). If a baseline fails, the rows under that
test are marked ``baseline-fail`` and the run fails. Each mutant is then
copied to ``build/mutants/<id>``, linted with Verilator and run with its
test from the root of the copy.

By default the copies are taken from the working tree. While other work is
in progress in the same tree, we copy a commit instead and lay our own
uncommitted test files over it, for example::

   scripts/mutants.py run --commit HEAD --overlay dv/unit/upd --jobs 8

The Verilator builds in the copies use ``-O0`` for the generated C++,
passed to Verilator's make through ``MAKEFLAGS``. The unit testbenches
inline every task into one very large function, and at the default ``-Os``
the hc_upd testbench alone takes over four minutes to compile. The
simulations are short, so the unoptimized build is much faster overall.
``--cxx-opt`` selects another level.

==============  ==============================================================
Verdict         Meaning
==============  ==============================================================
killed          The test exited with an error. A cycle watchdog in the testbench
                counts, because it fails the test.
equivalent      The test passed, the row is marked equivalent and eqy proved it.
waived          The test passed and the row carries a written waiver.
survived        The test passed with the fault in place.
no-build        Lint failed, or the test's build reported the mutated line.
timeout         The wall-clock limit (``--timeout``) ran out. This is not a kill.
baseline-fail   The test fails without the fault, so the mutant is not judged.
gone            The row's line is no longer in the RTL.
==============  ==============================================================

Verdicts go to ``build/mutants/results.tsv``, which is not committed, and
``--record`` copies them into the result column below. A row leaves the
table only when its line is gone from the RTL or it does not build, and
only with ``--update-table``. A moved line is found again by its text.

Survivors
---------

A survivor gets a new test, or is shown equivalent to the original. The
``waiver`` column of ``dv/mutants/mutants.tsv`` holds the reason for every
exception. A reason that begins with ``equivalent`` makes the run prove
the row with eqy. A reason that begins with ``open`` marks a survivor that
we believe equivalent but have not proved: the run reports it, does not
fail on it, and the README lists it as a known issue. Any other reason is
a waiver, and at most two rows may carry one.

The first run of the table started three minutes before the table was
committed. The committed table is the file that was drawn, unchanged, and
the verdicts below come from runs after the commit. The first run left 11
survivors. Their handling is listed
here.

=====  ========================================================================
Id     Handling
=====  ========================================================================
M019   Killed by the new hc_upd unit test ``equal``. It retires a mispredicted
       taken jump beside a BTB entry whose two slots hold one offset, and
       checks that slot 1 is replaced.
M009   Waived. The fetch side may start its round robin at any thread after
       reset, and the testbench predicts only each thread's program order.
M010   Waived. ``ft_tid`` is undefined while ``ft_valid`` is low.
       ``pres_tid_f1`` is reloaded on the first clock after reset, while
       ``pres_valid_f1`` still holds ``ft_valid`` low.
M001   Proved equivalent with eqy (see below). ``train_cut_valid_q`` is
       reloaded on the first clock after reset, and until then
       ``train_valid_u2`` is low.
M002   Open. ``rec_valid_q`` of a free entry is seen only in a packet with
       ``train_valid_u2`` low, because allocation clears it. No proof yet.
M006   Open. The reset value of ``rt_handle_u1`` reaches
       ``train_handle_u2`` only while ``train_valid_u2`` is low. No proof yet.
M008   Open. The taken bit of an unresolved slot reaches
       ``train_taken_u2``, which hc_upd reads only for resolved slots. No
       proof yet.
M005   Open. The reset value of ``fl_handle_u1`` is read only under
       ``fl_valid_u1``, which is low until the first clock after reset. No
       proof yet.
M027   Open, although it is equivalent. ``repair_bits[2]`` reaches the
       history only when the repair count is 3, and the mutated case has a
       count of 2. No proof yet (see below).
M028   Killed by the top-level ``apb`` test, which reads a counter's low
       word, writes its high word, reads ``ID`` and then expects the latched
       high word.
M030   Killed by the top-level ``apb`` test, which writes a counter's high
       word right after reset and reads it back before any low-word read.
=====  ========================================================================

Equivalence proofs
------------------

A reset value that only ever sits under a low qualifier differs at the
hc_ftq ports, so we compare the unit through ``dv/mutants/eqy/hc_ftq_masked.v``
instead. The wrapper gates every field the way its consumers read it and
packs each port group into one word, with the qualifier inverted in the top
bit. Without the inversion eqy would cut the design at the qualifier's
output net and compare the fields against a free qualifier.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Field
     - Compared only when
     - Consumer
   * - ``ft_*`` payload, tid and handle
     - ``ft_valid``
     - Fetch unit. The fields are undefined while ``ft_valid`` is low.
   * - ``repair_*`` and ``repair_ckpt``
     - ``repair_valid``
     - hc_arb, hc_tage, hc_ghr and hc_ras act only on ``repair_valid`` with a matching tid.
   * - ``train_*``
     - ``train_valid_u2``
     - hc_upd
   * - ``train_taken_u2[s]``
     - ``train_valid_u2`` and ``train_resolved_u2[s]``
     - hc_upd_pkt reads a slot's taken bit only when that slot trains.
   * - ``train_cut_offset_u2`` and ``train_cut_incl_u2``
     - ``train_valid_u2`` and ``train_cut_valid_u2``
     - hc_upd_pkt ``inside_cut``
   * - ``train_rec_u2``
     - ``train_valid_u2`` and ``train_rec_valid_u2``
     - hc_upd_pkt ``rec_present``
   * - ``train_handle_u2``
     - ``train_valid_u2``
     - Nothing reads it in hc_bpu_top.
   * - ``alloc_handle_s3``, ``thread_entries`` and ``err_*``
     - always
     - Compared unmasked.

The four RAMs are replaced in the proof by ``dv/mutants/eqy/hc_ram_1r1w.v``,
which zeroes the read address while ``rd_en`` is low and the write address,
data and mask while ``wr_en`` is low, and leaves the array itself as a black
box. The real RAM ignores those pins in the same cycles. eqy then compares
the pins of the array, and both designs read the same words whenever their
enabled accesses agree.

Each proved row has a harness ``dv/mutants/eqy/<id>.eqy``. Its first lines
name the top module, the source files and at least one refuting change,
written as old text ``==>`` new text. The rest is ordinary eqy match,
partition and strategy sections. The script reads the committed unit as gold
and the mutated copy as gate, flattens both and runs eqy. It then runs the
same harness once for every refuting change, and each of those runs must
fail. A harness that passes a refuting change cannot catch anything, so the
row stays a survivor. To run one row::

   scripts/mutants.py prove --id M001

``make mutants`` calls the same code for every surviving row whose reason
begins with ``equivalent``.

For M001 the harness leaves ``train_valid_q``, ``train_cut_valid_q`` and
the nets that carry them unmatched, so both registers fall into the
``train_view`` partition of gold and of gate. The partition closes by
temporal induction (eqy's ``sat`` strategy, induction length 2), which is an
unbounded proof. ``abc pdr`` through eqy's ``sby`` strategy is kept as a
fallback and is not needed. The refuting change resets ``train_valid_q`` to
1, and eqy rejects it in the ``train_view`` partitions.

==========  ========================  ===========  ==========================
Row         Result                    Wall clock   Refuting change
==========  ========================  ===========  ==========================
M001        proved, unbounded         2 min 40 s   ``train_valid_q`` reset 1,
                                                   rejected in 2 min 25 s
==========  ========================  ===========  ==========================

The times were measured with ``scripts/mutants.py prove --id M001`` on an
8-core machine, with eqy running four jobs. The whole command took 5 min 8 s.
Every hc_ftq proof splits into about 6,500 partitions, and most of the time
goes into starting one solver per partition.

The other five rows have no passing proof, so they stay survivors and
``make mutants`` fails on them:

* M002 and M008 need an invariant that spans many cycles. The gold and gate
  copies of ``rec_valid_q`` (M002) differ only while the entry is free, and
  those of ``taken_q`` (M008) only while the slot is unresolved. The harness
  must therefore leave ``free_q`` or ``resolved_q`` of all 64 entries
  unmatched as well, and ``abc pdr`` has to find the invariant. Neither
  harness has been written or run.
* M005 and M006 change a handle register whose readers reach the per-entry
  state, the thread rings and the RAM pins. Every one of those nets has to be
  left unmatched up to a qualified point. Neither harness has been written or
  run.
* M027 needs the history buffer compared, because nothing reads it at the
  hc_ghr ports. A run with ``repair_bits`` and ``write_bits`` unmatched, the
  history kept and eqy's ``sat`` strategy at induction length 2 produced
  four 1,024-bit partitions of about 3.6 million variables each. They ended
  unknown after 12 minutes. A proof must split the history into smaller
  partitions first.

Results
-------

The last run of the whole table (``scripts/mutants.py run --jobs 8``, the
command behind ``make mutants``) took 10 min 18 s with 8 jobs on an
8-core machine, of which about five minutes are the M001 eqy proof. Row
M028 was then run again alone, after the ``apb`` test gained its latch
check.

=============  =====
Verdict        Rows
=============  =====
killed         22
equivalent     1
waived         2
open           5
=============  =====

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
     - open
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
     - open
   * - M006
     - rtl/core/hc_ftq.v
     - 134
     - ``rt_handle_u1 <= {IDX_W{1'b0}};``
     - ``rt_handle_u1 <= {IDX_W{1'b1}};``
     - data
     - ``dv/unit/ftq/run.sh``
     - open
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
     - open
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
     - open
   * - M028
     - rtl/core/hc_regs.v
     - 224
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

.. mutant table end
