Hogchoker-BPU verification plan
===============================

The block is checked against one transaction-level reference model
written in C++ from the specification (``spec.rst`` and
``interface.rst``). The SystemVerilog testbench drives the ports from a
fetch-unit model, a backend model and an APB driver, watches a few
internal points, and passes every event to the model through DPI-C in
cycle order. The model computes every prediction and every table write
itself, and the testbench stops at the first disagreement.

Observation points
------------------

The model must see the events that the ports do not show: each s0
grant, each FTQ allocation, each tagged read and override, each table
write and each write-buffer decision. The top level has these wires for the testbench (hierarchical
names under ``hc_bpu_top``). They are driven from the signals that
really reach the arbiter output, the FTQ and the RAM wrappers.

==========================  =====  ============================================
Wire                        Width  Meaning
==========================  =====  ============================================
``mon_grant_valid``         1      A thread is granted in s0 this cycle
``mon_grant_tid``           2      Granted thread
``mon_grant_pc``            48     PC driven for the granted thread
``mon_alloc_valid``         1      A block is written into the FTQ this cycle
``mon_alloc_tid``           2      Its thread
``mon_alloc_handle``        6      Its entry
``mon_btb_rd_en``           1      BTB ways are read in s0 this cycle
``mon_btb_rd_row``          10     BTB set read
``mon_bim_rd_en``           1      Bimodal row read in s0 this cycle
``mon_bim_rd_row``          9      Bimodal row read
``mon_btb_wr_en``           4      BTB way write enables this cycle
``mon_btb_wr_row``          10     BTB set written
``mon_btb_wr_data``         77     Write data (entry layout)
``mon_btb_wr_mask``         77     Write mask
``mon_bim_wr_en``           1      Bimodal row written this cycle
``mon_bim_wr_row``          9      Bimodal row written
``mon_bim_wr_data``         64     Write data
``mon_bim_wr_mask``         64     Write mask
``mon_pkt_enqueue``         1      A training packet entered the write buffer
``mon_pkt_drop``            1      A training packet was dropped
``mon_sweep_busy``          1      The initialization sweep is running
``mon_tage_rd_en``          1      The tagged tables are read in s1 this cycle
``mon_tage_rd_row``         70     Row read, 10 bits per table
``mon_tage_wr_en``          7      Tagged table write enables this cycle
``mon_tage_wr_row``         70     Rows written
``mon_tage_wr_data``        308    Write data, 44 bits per table
``mon_tage_wr_mask``        308    Write mask
``mon_tage_wr_age``         7      The table's write comes from the aging sweep
``mon_age_busy``            1      An aging sweep is running
``mon_override_valid``      1      An override acts in s3 this cycle
``mon_override_tid``        2      Its thread
``mon_usealt``              16     Use-alternate counters, 4 bits per thread
``mon_grant_stall``         1      No grant this cycle because of the write wait
                                   bound
``mon_wait_blocked``        1      A write of the oldest packet or of the aging
                                   sweep waits for a read of its row
``mon_ind_override_valid``  1      The override in s3 this cycle is an indirect
                                   override (thread on ``mon_override_tid``)
``rst_sync_n``              1      Internal reset after the synchronizer
==========================  =====  ============================================

Table ``i`` (1 to 7) of a per-table bus sits at bits ``(i-1)*W`` upward,
with ``W`` the width of one table's field.

The indirect-target predictor has wires of its own under ``hc_itp_top``.
Table ``j`` (1 to 5) sits at bits ``(j-1)*W`` in the same way.

==========================  =====  ============================================
Wire                        Width  Meaning
==========================  =====  ============================================
``mon_lookup_valid``        1      The i1 lookup is valid (``itp_lk_valid``,
                                   ready and no initialization sweep)
``mon_lookup_rows``         45     Row read, 9 bits per table
``mon_lookup_tags``         60     Tag compared, 12 bits per table
``mon_record_wr_en``        1      A record is written this cycle
``mon_record_wr_handle``    6      Its handle
``mon_record_wr_valid``     1      The valid bit written with it
``mon_record_wr_data``      274    The record fields (``HC_IR_*``)
``mon_train_valid``         1      A training is in t3
``mon_train_rec_valid``     1      Its record was valid
``mon_wr_en``               5      Table write enables this cycle
``mon_wr_row``              45     Rows written
``mon_wr_data``             320    Write data, 64 bits per table
``mon_wr_mask``             320    Write mask
``mon_wr_source``           10     2 bits per table: 0 write buffer, 1 aging
                                   sweep, 2 initialization sweep
``mon_pkt_enqueue``         1      A t4 packet entered the write buffer
``mon_pkt_drop``            1      A t4 packet was dropped
``mon_init_busy``           1      The initialization sweep is running
``mon_age_busy``            1      An aging sweep is running
``mon_lfsr``                16     Allocation LFSR before this cycle's step
==========================  =====  ============================================

Event order
-----------

In each cycle the testbench samples the ports and the observation points
and calls the model in the order below, which is the order in which the
specification defines their effects.

#. Start of cycle. The four use-alternate counters on ``mon_usealt`` are
   compared with the model's (``hcm_usealt``). These are the values that
   the s2 stage reads in this cycle. The predictor's ``mon_lfsr`` is
   compared with ``hcm_itp_lfsr``. A retire or outcome that the
   testbench drives into the predictor itself goes to the model here
   (``hcm_itp_port_retire``, ``hcm_itp_port_outcome``).
#. Control-register writes, for an APB write to ``CTRL`` or
   ``AGE_PERIOD`` whose access phase is this cycle (``hcm_ctrl_write``
   with all four ``CTRL`` bits, ``hcm_age_period``), then the same for the
   predictor's registers (``hcm_itp_ctrl_write``, ``hcm_itp_age_period``).
   A write without the low byte strobe passes the unchanged value.
#. Tagged read of the block in s1 (``hcm_tage_read``), called in every
   cycle with ``mon_tage_rd_en`` and the seven rows.
#. Override of the block in s3 (``hcm_override``), only in cycles with
   ``mon_override_valid``.
#. Grant, FTQ allocation and fetch-target transfer.
#. Predictor lookup, output and indirect override in every cycle
   (``hcm_itp_lookup``, ``hcm_itp_predict``, ``hcm_itp_ind_override``),
   then the allocation export and the record write in the cycles that have
   them (``hcm_itp_alloc``, ``hcm_itp_record``).
#. Write-buffer decision and table writes: BTB, bimodal, then tagged
   tables 1 to 7 (``hcm_tage_write``). The source is 2 while
   ``mon_sweep_busy`` is high, 1 when the table's ``mon_tage_wr_age`` bit
   is set and 0 for a buffered write.
#. Predictor training: the retire and outcome exports, the write-buffer
   decision and the table writes, T1 first (``hcm_itp_retire``,
   ``hcm_itp_outcome``, ``hcm_itp_packet``, ``hcm_itp_write`` with the
   source from ``mon_wr_source``).
#. Resolve, flush, retire and end of cycle. Then ``mon_train_valid``,
   and ``mon_train_rec_valid`` in a cycle with a training, are compared
   with the model's t3 training (``hcm_itp_training``).

Unit testbenches
----------------

Only the hardest units have testbenches of their own, each written by a
verifier who did not read that unit's RTL body. The hc_upd unit
testbench takes every expected table write, drop, use-alternate value
and statistic from the reference model's training rules (``train()``
and the recent-row records in ``dv/model/hc_rules.cc``), called through
DPI-C from a cycle model of the write buffer, aging sweep and write wait
bound written from the specification (``dv/unit/upd/upd_ref.cc``). The
BTB write is the exception, because the model does not know far slots
yet (below). The hc_ftq unit testbench compares every port, cycle by cycle, with a queue
model written from the specification in SystemVerilog
(``dv/unit/ftq/ftq_model_pkg.sv``), which holds the per-thread rings, the
free entries and each entry's resolve, cut and flush-record state. The
hc_ghr testbench compares head, path and all 21 folds of every thread in
every cycle with a history model of its own, and the hc_upd_tage
testbench compares the u2 tagged computation with the model's training
rules (both below). The hc_upd and hc_ftq testbenches drive every input of
an idle port (the training bundle of hc_upd while ``train_valid_u2`` is
low, and the allocation, resolve, flush and retire ports of hc_ftq) with a
new random value in each cycle, so a value that reaches state without its
valid shows up in the comparison. Each ``run.sh`` prints its pass and fail
counts and exits non-zero on a failure.

hc_ghr testbench
~~~~~~~~~~~~~~~~

The hc_ghr testbench (``dv/unit/ghr/tb_ghr.sv``) and its history model
(``dv/unit/ghr/ghr_ref.cc``, called through DPI-C) were written from the
specification (History, Flush repair, and the folds and override of
Tagged tables) and from the unit's port list, without reading the RTL of
hc_ghr or its fold modules. The model keeps each thread's 1,024-bit
buffer, head and path, and applies an s1 push, an override and a repair
as the specification states them. It keeps no folds of its own. Whenever
a thread's history changes it folds the newest 640 bits afresh, so every
fold the design builds incrementally is compared with the definition
``F(W, L)``. Each run starts with a self-test of the model that compares
its folds, which are added up in chunks of the fold width, with a
bit-by-bit fold and with the incremental rule over 3,000 random pushes.

Only the s1 thread's state reaches the ports, so at the start of every
cycle the testbench steps ``tid_s1`` through the four threads before it
drives the cycle's own inputs, and compares ``head_s1``, ``path_s1`` and
the 21 folds in ``fold_s1`` for every thread that has had its first
restart. A thread's folds are left out only in the cycle after a repair
of it (the refold cycle), and they must be repaired in the next cycle,
the first in which the thread's next block can be in s1. After a restart
they must be zero at once. When the cycle's s1 block lives, the s1
outputs are compared again with all of the cycle's inputs applied. The
outgoing bits have no port, so they are checked through the folds after
every push and override that uses them.

The stimulus keeps to the pipeline. A block moves from s1 to s3 in two
cycles unless a repair of its thread (s1 to s3) or an override of its
thread (s1 and s2) kills it. An override comes only from a live s3 block
and carries that block's pre-block head and path. A thread has no s1
block in the cycle after a repair of it, and a flush names one of the
thread's last 32 blocks from the second cycle after it left s3. Blocks
are built from window slots with types and directions, so push counts,
push bits, path bits and checkpoints are those a real block can have.
Repair, override and s1 push are all driven in one cycle for one thread,
and the model applies them with repair over override over push. The
design is built with ``--x-initial unique`` and run with
``+verilator+rand+reset+2``, so a thread's history is checked only after
its first restart.

The directed test covers these cases, and it fails if any of them was
not reached:

* for every history length, an s1 push of two bits whose two outgoing
  bits lie on either side of the buffer wrap (head at ``L - 1``), an
  override of that block that pushes two bits from the same head, and a
  flush at slot 1 of that two-conditional block,
* a repair whose restored head lies just past the wrap, so that all seven
  refolded windows, the 640-bit one too, span it,
* s1 pushes of 0, 1 and 2 bits on every thread, each overridden where a
  different final block exists, and repairs that push 0 to 3 bits,
* repair, override and s1 push of one thread in one cycle, each pair of
  them, and the three for three different threads,
* two and three back-to-back flushes of one thread, with other threads
  pushing in the refold cycle, a lookup in the second cycle after a
  flush and an override of the first block fetched after it,
* a reset asserted in mid-traffic with a refold and blocks in flight,
  then restarts from the first cycle after it and pushes and an override
  right behind them.

The random runs use fixed seeds and the plusargs ``+push``, ``+override``
and ``+flush`` (percent of cycles with an s1 block, of s3 blocks given a
different final block, of cycles with a flush), ``+restart`` (percent of
flushes that are restarts), ``+threads``, ``+cycles``, ``+reset_at`` and
``+min_wraps``, the head wraps that every active thread must reach.

==================  ========  =====================================  ==================
Run                 Cycles    Knobs                                  Head wraps needed
==================  ========  =====================================  ==================
``directed``        4,100     directed cases                         none
``seed1`` to 4      20,000    push 70, override 20, flush 8          1 per thread
``long``            40,000    flush 4                                4 per thread
``single_thread``   20,000    one thread, flush 6, override 40       10
``busy_flush``      20,000    push 90, flush 40, override 30         none
``busy_override``   20,000    push 95, flush 10, override 80         none
``mid_reset``       12,000    reset at cycle 6,000, flush 15,        none
                              restart 5
==================  ========  =====================================  ==================

``dv/unit/ghr/run.sh`` passes all ten runs in ``make test``. Run by hand
on an earlier tree, it took 109 s of CPU time on the shared machine,
about 70 s of it for the Verilator build. No make target reports that
time, and the log of that run is not kept.

The hc_upd test ``window_loop`` trains 28 blocks whose BTB view holds two
valid slots and meets a taken miss at an offset without a slot, and
checks which slot is replaced. The views hold a window loop beside a
forward branch in either physical slot, with the inserted branch before,
at the start of, inside and after the loop body, a non-conditional other
slot inside and outside the body, two loops, neither (a target one past
the branch, in the next window or region, a backward jump) and equal
offsets. One more case inserts a loop and then, from the same stale
snapshot, a branch after it, so the loop is seen through the recent-row
record. The expected slot of each case is written in the test from the
rule, and every write is also compared with the model as in the other
tests. Random runs draw one record target and one slot target in four
inside the block's own window, mostly at or before the branch.
``upd_ref.cc`` classifies every insert beside two valid slots with a
second implementation of the rule and fails on a different slot. It also
counts the inserts where the rule, or one of its two exclusions, changed
the slot, and a random run fails when any of the three counts stays at
zero.

We ran the unit testbench and the top-level test ``window_loop`` against
copies of the model with the rule broken. Every listed unit run failed
both on the second implementation and on the comparison with the design.
Before the random targets were added, the eight random runs passed with
the rule dropped.

===========================================  =====================================================
Change to the model copy                     Failing runs
===========================================  =====================================================
Window-loop choice dropped (larger offset)   hc_upd ``window_loop``, random seeds 1 to 8, top-level
                                             ``window_loop`` (cycle 1,080)
Other-slot exclusion dropped                 hc_upd ``window_loop``, random seeds 1 to 8
Inserted-branch exclusion dropped            hc_upd ``window_loop``, random seeds 1 to 8
===========================================  =====================================================

The program ``windowloop`` holds only conditional branches, so the
top-level test does not reach either exclusion. It passed with the
other-slot exclusion dropped.

Far slots in the hc_upd testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``upd_ref.cc`` works out the BTB write of every retired block again from
the specification (BTB update), with far slots: a taken indirect jump or
call whose target is out of reach is stored with delta 10 and zero target
bits, and slot targets are compared as delta and target bits. This write
replaces the one of the shared training rules, and a far allocation steps
the LFSR once. Where neither a far record nor a far slot at the record's
offset takes part, the two writes must be equal, and a run fails
otherwise.

The directed test ``far`` inserts a far indirect jump beside a valid slot,
repeats it with another far target (no write), gives it a near target,
makes it far again as an indirect call, clears it with a far jump target
and allocates a new entry for a far indirect call. The expected writes are
written in the test from the rule. In the random runs three in ten taken
indirect records get a far target, three in ten crafted indirect slots
are far, and a record at a far slot's offset takes that slot's type and
flag and a new far target half of the time. A random run fails when no
far insert, far allocation, far retarget, kept far slot or far slot given
a near target was seen.

We ran ``far`` and random seed 1 against the hc_upd_pkt of the tree
before far slots, and against one that stores the record's target bits
for a far slot. Both runs failed in both cases.

hc_upd_tage testbench
~~~~~~~~~~~~~~~~~~~~~

hc_upd_tage and hc_upd_tage_slot are combinational, so the testbench
(``dv/unit/updt``) drives one u2 bundle at a time and plays the
recent-row lookup itself. For every bundle it calls the model's
``train()`` through DPI-C (``dv/unit/updt/updt_ref.cc``), with the
recent records as the model's own records and no flush record, and
compares:

* the seven write enables, and the entry and mask of every write,
* the thread's use-alternate counter as hc_upd will hold it after the
  cycle (a write of an unchanged value is allowed),
* ``alloc_attempt_u2`` against the model's LFSR step,
* ``bim_step_en_u2`` whenever a slot trains, the only time hc_upd uses it,
* ``tage_idx_u2`` against the snapshot's indexes.

The testbench was written again from the specification and the model,
and the one written with the RTL was removed unread. We kept a unit
testbench because the top-level cover points show allocations and
providers but not the cases below, so dropping it could not be shown to
lose nothing. The directed tests also state the expected result of each
case from the rule (``expect_write`` and the like), so a fault shared by
the model and the design would still fail them.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``provider``
     - Counter up and down on either physical slot, saturation at 7 and
       0, useful up and down when the directions differ and its
       saturation at 3 and 0, useful kept when they agree
   * - ``skip``
     - Provider entry with another tag or thread in the snapshot or in a
       record (nothing trained, allocation still tried), and a record
       that holds the provider when the snapshot does not
   * - ``usealt``
     - New provider with the alternate right and wrong, saturation at 15
       and 0, provider not new, directions equal, provider gone, no
       provider
   * - ``allocate``
     - Lowest and second-lowest candidate on ``lfsr[2]``, a single
       candidate with ``lfsr[2]`` set, candidates with gaps, T6 and T7
       providers, the new entry's counters for either slot and outcome,
       a whole-entry write equal to the base entry
   * - ``exception``
     - A right new provider overruled by the use-alternate counter, also
       with the provider gone from its row and at T7, against a wrong new
       provider and a right provider that is not new
   * - ``decay``
     - No candidate with no provider (all seven tables), above T4, and on
       recent records rather than the snapshot
   * - ``masks``
     - Records as the base entry, a record that makes or removes a
       candidate, useful moved up by slot 0 and down by slot 1 (not
       written), one table allocated by both slots
   * - ``two_slots``
     - Slot 1 allocating over slot 0's allocation, decay by slot 0 then
       allocation by slot 1, the use-alternate counter stepped twice
   * - ``qualify``
     - Unresolved and non-conditional slots, inclusive and exclusive
       cuts at the slot offset, slot 1 alone, no block slot,
       ``TAGE_EN`` clear, no block in u2, per-thread counter selection
   * - ``random``
     - Seeds 1 to 8, 20,000 bundles each

Random bundles come from ``updt_draw`` on a fixed seed. About 70% of
them are built as s2 would build them (hits, provider and alternate from
the entries, directions and the new-provider bit from their counters,
the final direction from the use-alternate counter), and the rest are
drawn field by field, except that a bundle without a provider never
marks one as new. Each table has a recent record in a quarter of the
bundles, mostly the snapshot entry with its tag, thread, counters or
``u`` moved, so the provider skip and a changed candidate set are
common. The reference counts the rules that the expected packets met
(lowest and second-lowest allocation, decay, skip, the exception with
and without a skip, use-alternate up, down and saturated, counter and
useful saturation, recent base, two trained slots, partial masks, no
write), and a random run fails when any count stays at zero. Seed 1
meets the rarest, the exception with a skip, 28 times.

``dv/unit/updt/run.sh`` builds once and runs the nine directed tests and
eight seeds (17 runs). Run by hand on an earlier tree, whose log is not
kept, it used about 100 CPU seconds, nearly all of them in the build. Of
the two mutant rows that name it, M036 (an entry counts as free when its
``u`` is 3) fails all 17 runs, and M037 passes them and is proved
equivalent (``python3 scripts/mutants.py run --id M036,M037``).

hc_itp_upd testbench
~~~~~~~~~~~~~~~~~~~~

The training unit of the indirect-target predictor has a testbench of its
own (``dv/unit/itpupd/tb_hc_itp_upd.sv``), because the top level reaches
a buffer drop, a port meeting or a swept recent record only by chance.
It drives the t3 record, the outcome and the aging controls directly and
compares every output in every cycle with a cycle model of the unit
(``dv/unit/itpupd/itp_upd_ref.cc``, called through DPI-C). The model was
written from the indirect-target predictor specification (Training, Write
buffer, Write port, Aging, Initialization sweep and Reset). It keeps the
recent-write records, the t4 packet, the buffer as a queue of packets with
their pending writes, the priority bits, the aging count and row pointers,
the initialization row and the LFSR. It checks the enable, row, data, mask
and source of all five write ports, ``init_busy``, ``age_busy``,
``lfsr``, the t3 statistics and the t4 enqueue and drop.

Note that the testbench and its model were written by the unit's designer,
not by a separate verifier, so a misreading of the specification that both
share would pass the comparison. The directed tests therefore also state
each expected write, from the rule, in the test itself. The bound checker
``hc_chk_itp_upd`` (``dv/checkers/hc_chk_itp_upd.sv``) asserts that a
buffered write and an aging row each wait at most one cycle, that the
oldest packet leaves within two write cycles, that a drop happens only
with four packets held, and the sweep and LFSR rules. Idle inputs carry new
random values in every cycle, and flops without a reset start from random
values (``--x-initial unique`` and ``+verilator+rand+reset+2``).

The model takes these readings where the specification does not spell
the order out:

* A training in t3 reads the recent-write records as they were at the
  start of the cycle, so it still sees a ``u`` bit that an aging write
  clears in that cycle.
* The aging count reaches the period when it is at or above
  ``2^AGE_PERIOD``, so lowering ``AGE_PERIOD`` below the count starts a
  sweep at the next counted training.
* Every training with ``ind`` set counts toward aging, whatever its record.
* A training needs both the t3 valid and the outcome valid.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``provider``
     - Confidence up with ``u`` set, saturated with nothing to write,
       saturated with ``u`` set, down with ``u`` cleared by a right
       alternate, target replaced at 0 with ``u`` kept, provider and
       alternate both right, a provider target of zero, EN clear, ``ind``
       clear, no record and no outcome valid, with their statistics
   * - ``alloc``
     - Lowest or second-lowest of five free tables on four LFSR values,
       two candidates with a gap, one candidate with ``lfsr[0]`` clear and
       set, no candidate (the LFSR still steps), provider update and
       allocation in one packet, a T5 provider, a right provider whose
       confidence choice was wrong
   * - ``recent``
     - A stale record one cycle behind an allocation of its row, the
       newest of three writes to one row, the row pushed out by four
       newer writes, a recent ``u`` that removes a candidate, a recent
       entry of another thread or tag that stops the provider update
   * - ``sweep_clear``
     - An aging write that clears ``u`` in a held record while a write to
       another row of the table is pushed, and one that meets a push to
       its own row, whose new record keeps ``u``
   * - ``arbitration``
     - Twelve packets meeting the sweep on T2 and T3, the winner checked
       against a priority bit kept by the test, every write of a packet
       that won one port and lost the other
   * - ``full``
     - One allocation per cycle during a sweep, drops with four packets
       held, the buffered writes in enqueue order, the recent record of a
       dropped packet
   * - ``init``
     - 512 cycles of all-zero writes to every row of the five tables,
       aging triggers inside the sweep ignored, a reset in the middle of
       an aging sweep and a training in the first cycle after it
   * - ``aging``
     - Start in the cycle after the count reaches ``2^AGE_PERIOD``,
       trainings without ``ind`` or with ``AGE_EN`` clear not counted, a
       trigger during a sweep ignored with the count restarted, ``AGE_EN``
       cleared in mid-sweep, 512 cycles and rows 0 to 511 without
       contention, ``AGE_PERIOD`` lowered below the count
   * - ``random``
     - Seeds 1 to 8, 20,000 cycles each after the initialization sweep

The random runs draw six rows per table, three tags and five targets, so
most trainings find a recent record. Every 500 cycles they may flip
``AGE_EN``, draw ``AGE_PERIOD`` from 0 to 3 and start a burst of one
trained block per cycle. A burst sets ``AGE_EN`` and an ``AGE_PERIOD`` of
0, so it fills the buffer while a sweep takes half of each port. Even
seeds also reset the unit in mid-traffic, at least once halfway. Records come with random
providers, alternates, counters and ``u`` bits, and 3% of them are random
bits throughout. A random run fails when one of 22 model events (among
them each allocation outcome, a recent base, a swept record, a drop, each
side winning a port meeting, the start and end of a sweep and a two-write
packet) was never reached, or on an even seed without a reset.

``dv/unit/itpupd/run.sh`` builds once and runs the eight directed tests and
eight seeds. All 16 runs passed on this tree, in about a minute of wall
time and 76 s of CPU time on the shared machine, most of it in the build. The log
is not kept.

We ran the testbench against copies of the unit with one line changed.
In a first round, three of the changes failed only random runs, and the
directed cases in ``sweep_clear``, ``arbitration`` and ``provider`` that
catch them were added. With the testbench as it is now, every change
fails at least one directed test and random seeds 1 and 2 at 10,000
cycles, except where the table says otherwise. The directed results come
from a run before the last change to the random stimulus (bursts set the
aging controls), which left the directed tests as they are.

=============================================================  ==============================================
Change to the unit copy                                        Failing runs
=============================================================  ==============================================
``lfsr[0]`` choice inverted                                    ``alloc``, ``init``, random
Confidence steps past 3                                        ``provider``, random
``u`` cleared whenever the provider is wrong                   ``provider``, ``alloc``, ``arbitration``, random
Thread left out of the provider check                          ``recent``, random
Allocation also when the provider held the target              ``alloc``, random
Recent records never used                                      ``recent``, ``sweep_clear``, ``full``, random
Allocation attempted above a T5 provider                       ``alloc``, random
Saturated provider written only on a wrong target              ``provider``, random
Oldest record of the row chosen                                ``recent``, ``sweep_clear``, random
Aging clears no record                                         ``sweep_clear``, random
Held records not cleared in a cycle with a push                ``sweep_clear``, random seed 1
Buffer full at three packets                                   ``full``, random
Priority bit never flips                                       ``arbitration``, ``full``, random
Priority bit read inverted                                     ``sweep_clear``, ``arbitration``, ``full``,
                                                               random
Packet leaves when any of its writes goes                      ``arbitration``, random
Trigger during a sweep restarts the sweep                      ``aging``, random
Trigger during a sweep keeps the count                         ``aging``, random
Period reached only above ``2^AGE_PERIOD``                     ``sweep_clear``, ``arbitration``, ``full``,
                                                               ``init``, ``aging``, random
Initialization sweep one row short                             every run
Aging mask on bit 62                                           ``sweep_clear``, ``arbitration``, ``full``,
                                                               ``init``, ``aging``, random
LFSR steps on every training                                   every run
``NO_RECORD`` counted without the outcome valid                ``provider``, random
Every training counted toward aging                            ``aging``, random
=============================================================  ==============================================

The unit is not yet in ``rtl/hc_bpu.f`` or under a top level, so make lint
and make elab do not reach it. It was linted on its own with the flags of
make lint (Verilator ``-Wall`` with ``lint/verilator.vlt``, with and
without ``SYNTHESIS``, and slang) and read by Yosys with the checks of make
elab, all without a warning.

Tests
-----

``dv/run_tests.sh`` builds the testbench once with Verilator (the design,
the bound checkers and the model) and runs every test below on a fixed
seed, from random initial state and with assertions on. It runs as many
tests at once as the machine has cores, or ``JOBS`` when that is set. It
prints one line per test in list order and a final count, and it exits
non-zero if any test failed. A single test can be selected with a name
pattern, for example ``dv/run_tests.sh four_thread``.

A run of the whole list, as in ``make test``, builds with coverage into
``build/coverage`` and leaves the data that ``make coverage`` merges. A
filtered run, as in the mutant rows, builds without coverage into
``build/tb``, because instrumentation roughly doubles the simulation time.
``COVERAGE=0`` or ``COVERAGE=1`` overrides that choice and ``BUILD_DIR`` the
folder. ``make gates-top`` runs filtered and sets ``BUILD_DIR`` to
``build/gates_top``. Logs are written to ``logs`` in the build folder.

``TB_OPT`` sets the optimization of the generated C++, ``-O2`` by default.
``make gates-top`` sets ``-O0``, because the netlist's huge functions take
gcc too long at ``-O2``. A plain build applies it to all of the code. A
coverage build applies it to the simulated code only and compiles the
one-time code that registers the coverage points at ``-O0``. There
``TB_OPT`` must be a single ``-O`` option, and anything else stops the run
with an error.

The fetch model drives ``ft_ready`` at random and keeps one hold register
per thread that toggles at random. The backend model walks the committed
trace of each thread through every transferred block and raises the first
divergence as a mispredict or not-a-branch flush. Blocks after a divergence
are decoded from the program image as wrong path, and some of their
branches are resolved with random outcomes before the flush removes them.
Correct-path branches are resolved out of order, random replay flushes
rewind the trace, and blocks retire in order once resolved. A test ends
when every thread has retired its trace or the first 3,000 trace lines
(fewer where the table says so). The testbench then reads every counter and
``STATUS`` over APB and compares them with the model. Every test also
checks from outside that an allocation always finds a free entry, that no
thread holds more than 32 entries and that ``ft_valid`` never meets a set
hold bit. Knobs and programs are plusargs, listed in the script.

While the valid of resolve, flush or retire is low, the testbench drives
every other input of that port with a new random value in each cycle, and
does the same with ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata``,
``apb_pstrb`` and ``apb_pprot`` while ``apb_psel`` is low. These values come
from a generator of their own, so a seed's traffic is unchanged.
``+idle_zero`` turns these random payloads off to tell whether a failure
comes from them. The APB signals then keep the address and data of the last
transfer.
The cover point ``need_idle_payloads`` counts the idle port cycles with a new
value, and a test without any fails.

The testbench also keeps a shadow of the BTB, built from the writes seen
at ``mon_btb_wr_*``, and looks up every grant in it. A block that ends
in a return and was granted with ``CTRL.RAS_EN`` clear must show the
target held in that return's slot as its next PC. This check runs in
every test. Return statistics are counted on the correct path at retire.
A return is mispredicted when its block retires with a mispredict flush
record at the return's offset, and it is *overflowed* when calls went 16
levels deeper than the return's own call before it ran, so its stack
entry was overwritten.

Programs under ``dv/tests/cases/tb`` are written by
``dv/tests/cases/tb/gen_cases.py``, which assembles and runs them.

A disagreement with the model stops the test. With ``+keep_going`` the
test goes on for up to 20 disagreements and then fails, which shows
whether the design makes a missing write later. ``+verbose`` prints
every cycle's grant, allocation, transfer and table events.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Finding or target
   * - ``single_<trace>``
     - Every trace of the suite and ``bringup`` alone on thread 0, bit-exact
       against the model
     - R2, R4
   * - ``four_thread_a``, ``_b``, ``_c``
     - Four different traces (2,000 lines each), random ``ft_ready`` and
       holds, bit-exact
     - R2, target 3 run
   * - ``zero_bubble``
     - One thread on ``hotloop``. Every correct-path block predicted taken
       must have its successor granted in the next cycle, and the fraction
       is printed. A block that was overridden, or whose next cycle was an
       empty grant cycle, is counted apart, because both bubbles are part of
       the specification
     - Target 1
   * - ``pool_full``
     - Long holds and slow retire on four threads, thread 3 never retires.
       The FTQ must reach 64 entries, and the other threads must finish
     - R1
   * - ``flush_grant``
     - Flushes and grants of one thread in the same cycle (at least 20)
     - Corner case, flush and prediction of one thread
   * - ``slot1_flush``
     - Flushes at slot 1 of a block with two conditional slots (at least 5,
       program ``twocond``)
     - R4
   * - ``window_loop``
     - ``windowloop`` alone, bit-exact. A one-window loop whose backward
       branch is preceded by two forward branches that take turns being
       taken, so every iteration misses on the one that the entry lacks.
       The insert meets the loop slot and the other forward branch, and
       the loop slot must stay
     - BTB update, window loop
   * - ``rvc_calls``
     - ``fnptr`` and ``rvcall``, with at least 50 compressed indirect calls
       and 50 compressed returns executed
     - R5
   * - ``replay_reuse``
     - Frequent replays. At least 20 replays in front of a resolved branch
       and 20 reallocations of an entry that left with an unresolved slot
     - R6
   * - ``reset_traffic``
     - Reset in mid-traffic with random inputs while ``bpu_ready`` is low.
       In the first cycle of ``bpu_ready`` a restart flush, a retire of an
       inactive thread (``ERR_HANDLE``) and an APB read of ``ID`` that must
       complete in that cycle
     - R7
   * - ``btb_miss_loop``
     - ``hotloop`` with retire delayed by 60 to 100 cycles, so the loop
       branch misses the BTB many times while its instances are in flight
       (at least 8 mispredicts)
     - R3
   * - ``protocol_errors``
     - Stale resolves, flushes and retires and retires of a block that is
       not the oldest, up to three in a cycle. ``STATUS`` and ``PROTO_ERR``
       are compared with the model, which also sees that nothing else
       changed
     - Protocol errors
   * - ``apb``
     - ``ID`` and reset values, ``PSLVERR`` on undefined addresses and on a
       write to ``ID``, byte strobes, unused bits, W1C, the latched high
       word, ordered pair reads across 2^32, and a write to the high word of
       ``PROTO_ERR`` at 16 offsets from an increment, of which exactly one
       must lose the increment
     - Register map
   * - ``pred_en``
     - ``CTRL.PRED_EN`` cleared and set at random times during four-thread
       traffic, bit-exact
     - ``CTRL`` timing
   * - ``throughput``
     - Four threads on ``stream``. After 1,500 cycles of warm-up the
       allocations over 2,500 cycles are counted and printed as
       ``target1 blocks_per_cycle=<x>``. The test fails below 0.95 or if a
       flush falls inside the window
     - Target 1, R8
   * - ``ras_call_return``
     - ``leafcall``, where leaves return in their first instruction and are
       called from several sites, including calls at offset 15. At least
       300 returns granted in the cycle after their call and predicted
       right
     - Return stacks
   * - ``ras_wrong_path``
     - ``fnptr`` and ``calls`` with flushes 10 to 40 cycles late. At least
       50 wrong-path calls and 20 wrong-path returns transferred before
       their flush, and at least 5 mispredict flushes each of calls and
       returns
     - Flush repair of the stack
   * - ``ras_overflow``
     - ``calls`` (depth 21). At least 5 overflowed returns mispredicted
       and repaired
     - Corner case, RAS overflow followed by a mispredicted return
   * - ``ras_deep_recursion``
     - ``ackermann`` (6,000 lines, depth 61) with frequent replays. At
       least 500 returns from a depth over 16
     - Return stacks
   * - ``ras_four_thread``
     - ``fnptr``, ``calls``, ``ackermann`` and ``quicksort`` together with
       holds, at least 50 returns in every thread
     - Per-thread stacks
   * - ``ras_en``
     - ``CTRL.RAS_EN`` cleared and set at random times during four-thread
       traffic. At least 200 returns predicted from the BTB, and at least
       20 stack predictions that differ from the BTB target
     - ``CTRL`` timing
   * - ``returns_on_<p>``, ``returns_off_<p>``
     - ``calls``, ``fnptr`` and ``ackermann`` (6,000 lines) and
       ``quicksort`` (10,000 lines) alone, with ``RAS_EN`` set and clear.
       Each prints ``returns <p> executed=<n> mispredicted=<m> rate=<r>``
       and needs at least 200 returns
     - Return misprediction rate

Every test runs with ``CTRL.TAGE_EN`` and ``CTRL.AGE_EN`` set, their
reset values, unless it writes ``CTRL`` itself. A test that writes
``CTRL`` passes all four bits to the model.

Tagged tables
~~~~~~~~~~~~~

Each tagged table is shown providing on a loop whose exit needs its
history length. In ``period<P>`` the inner branch falls through once
every ``P`` conditional branches, so only a history of ``P`` branches
sees the exit coming and the shortest table that can provide is the
first one whose length is at least ``P``. The patterns are ``period4``,
``period20``, ``period100`` and ``period500`` from the trace suite and
``period10``, ``period50`` and ``period250`` from ``gen_cases.py``. Each
runs on all four threads, so that four allocation chains climb the
tables independently. Provider counts come from the model
(``hcm_provider_count``, the conditional slots trained at retire whose
provider was each table, 0 for the bimodal base). The testbench also
prints the blocks in s2 by provider, taken from ``tage_hit_s2``, which
include wrong-path and killed blocks.

Note that every table longer than the shortest one that can tell the
exit can hold it too. The first of them that predicts the exit right
keeps it, because the longest hit provides and a right prediction
allocates nothing. On ``period10`` the allocation chains used to climb
past T2 to T3, because a right new T2 entry overruled by the
use-alternate counter still allocated above it. With the allocation
exception of the specification (Training of the tagged tables) T2
provides 789 slots there. ``exit8`` puts the exit
of a loop 8 branches after the exit of a short loop before it, which T2
sees and T1 does not, and places branches on bits 2 to 8 of the outer
count just beyond T2's 11 bits. A longer table then sees a new history
every four iterations and holds the exit for four iterations at most, so
the exit keeps allocating until T2 holds it. The exit block holds no
other branch.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Requirement
   * - ``provider_t1`` to ``_t7``
     - ``period4``, ``10``, ``20``, ``50``, ``100``, ``250`` and ``500`` on four
       threads, bit-exact. Table ``i`` must provide for at least 10 slots.
       ``provider_t7`` (12,000 lines) must also check the T7 folds at least
       1,000 times while their 640-bit window spans the buffer wrap
     - Synthetic patterns, corner case of the 640-bit fold
   * - ``provider_t2_exit8``
     - ``exit8`` on four threads, 3,000 lines (150 iterations a thread),
       bit-exact. T2 must provide at least 300 slots, half of the 600 loop
       exits. The count-bit branches can add T2 slots of their own, so the
       count alone does not prove that T2 holds the exit
     - Synthetic patterns
   * - ``tage_en``
     - Four threads with ``TAGE_EN`` and ``AGE_EN`` each cleared and set at
       random, ``AGE_PERIOD`` at 6, at least one sweep
     - ``CTRL`` timing
   * - ``override_cost``
     - ``period4`` alone with fast retire, at least 200 overrides. For an
       override in cycle ``x`` of a block granted in ``x-3`` the thread's
       grants of ``x-1`` and ``x-2`` are killed, and the thread must be
       granted again in ``x`` unless a flush or an empty grant cycle
       intervenes. Overrides after the thread reached the end of its trace
       are not judged, because it then retires nothing and its credit can
       run out. The histogram of the next grant is printed
     - Target 1, override cost
   * - ``write_wait``
     - ``alternate`` alone: a loop inside one window whose inner branch
       alternates, 4,000 branches with fast retire. The longest run of
       ``mon_wait_blocked`` plus the cycle of the write must stay at or
       below six cycles, and at least one empty grant cycle must occur.
       ``DROPPED`` is printed
     - Bounded write wait (R9, S9)
   * - ``write_wait_aging``
     - The same with ``AGE_PERIOD`` at 4, at least two complete sweeps. Each
       sweep must write rows 0 to 1,023 of every table in order and end
       within 1,024 cycles plus its buffer-write and blocked cycles
     - Aging bound (R9)
   * - ``sweep_wait``
     - ``period250`` alone with fast retire, 20,000 lines and ``AGE_PERIOD``
       at 0, so that at least 15 sweeps run one after the other. The inner
       loop sits in one window, so between its exits s1 reads the same rows
       of the shorter tables in every cycle, and each sweep passes those
       rows. ``DROPPED``, the longest wait of a tagged write of the oldest
       packet, the longest wait of a sweep row and the longest sweep are
       printed, and the test fails past 12, 12 and 12,288 cycles. At least
       one sweep row must have waited both for a read and for a buffered
       write of its table
     - Aging sweep against a row read in every s1 (S15)
   * - ``age_meet``
     - Four threads with ``AGE_PERIOD`` at 4. At least three allocations
       and aging writes on one row within 16 cycles of each other
     - Corner case, an aging sweep meeting an allocation
   * - ``cross_thread_row``
     - ``twin0`` on thread 0 and ``twin1`` on thread 1, two copies of a
       one-window loop 16 KB apart. Address bit 14 flips index bit 9 as the
       thread ID does, so both threads read the same tagged rows. At least 5
       allocations into a row that the other thread read within 16 cycles
     - Corner case, a tight loop and a cross-thread allocation on one row
   * - ``oldest_flush``
     - Four threads with fast retire. At least 20 flushes of a thread's
       oldest block presented in the cycle of, or the cycle after, the
       enqueue of the packet of the block before it
     - Corner case, a flush of the oldest block while its table set is
       being written
   * - ``throughput_hotloop``
     - Four threads on ``hotloop``, the ``throughput`` measurement on a
       one-window loop, over 2,400 cycles after 2,800 cycles of warm-up, by
       when every thread has pushed more than 640 history bits.
       ``DROPPED`` is printed
     - Target 1
   * - ``repair_others``
     - Four threads with fast retire. No flush processing cycle may pass
       without a grant while another thread is running, except an empty
       grant cycle
     - Target 4
   * - ``restart_retire``
     - Five restart flushes presented with a retire of the same thread's
       oldest block. The retire must be a protocol error in the model and
       in the design
     - S3
   * - ``outside_cut``
     - At least 20 flushes at an offset outside the kept range of a block
       whose mispredict was already flushed (past the cut, or before the
       start offset), each followed in the next cycle by that mispredict
       again. Bit-exact against the model
     - S4

``sweep_wait`` reaches the case of design review S15 only once. In its 19
sweeps one sweep row waited both for reads and for a buffered write of
its table. One thread in a one-window loop trains its tagged entries only
until their counters saturate, so buffered writes to the table whose row
it reads stay rare, and a run in which every oldest packet writes that
table is not reached. The ``wbuf`` proof covers the bound for any
sequence of requests.

``flush_grant`` (a flush and a grant of one thread in one cycle) runs
with the tagged tables as it is. ``repair_latency`` requires the next
grant of a thread running alone exactly two cycles after each of at
least 100 flushes. It runs ``strsearch`` (4,000 lines, about 1,000
flushes), because ``period4`` now mispredicts only about ten times.

Targets 2 and 3
~~~~~~~~~~~~~~~

Conditional MPKI is ``1000 * MISP_T / RETIRED_T`` from the APB
counters. ``mpki_<trace>`` runs the first 20,000 lines of every trace of
the suite alone on thread 0, with the default knobs. The script cuts
the same lines out of the trace and runs ``hc_model_run``, the
immediate-update reference, on them. ``mpki_four_a`` to ``_c`` run the
three four-thread sets with 20,000 lines per thread and compare every
thread with its ``mpki_<trace>`` run. ``mpki_suite`` adds the
mispredictions and instructions of all ``mpki_<trace>`` runs and
compares the suite's MPKI with the reference's. The ``mpki_<trace>``
seeds count up from 60 in the order of the trace list in
``dv/run_tests.sh``. A new trace is added at the end of that list, so
the traces already there keep their seeds and their results.

.. list-table::
   :header-rows: 1

   * - Test
     - Fails when
   * - ``mpki_<trace>``
     - MPKI more than 5% above the reference
   * - ``mpki_suite``
     - Suite MPKI more than 5% above the reference
   * - ``mpki_four_a``, ``_b``, ``_c``
     - A thread's MPKI more than 20% above its single-thread run

A ratio is judged only when the run it is compared with has enough
mispredictions for the margin to lie outside the spread between seeds:
2,000 for target 2 and 500 for target 3. We measured that spread once,
by hand, running six traces at 20,000 lines on seeds 1 to 4 with the
tagged tables, on the design before the BTB window-loop rule. No make
target repeats that sweep, and its logs are not kept.

=========  ==============  ======
Trace      Mispredictions  Spread
=========  ==============  ======
quicksort  5,869 to 5,921  0.9%
strsearch  3,490 to 3,520  0.9%
ackermann  2,602 to 2,650  1.8%
lzpack     3,001 to 3,064  2.1%
hashprobe  3,996 to 4,165  4.2%
interp     428 to 478      11%
=========  ==============  ======

Above 2,000 mispredictions the spread mostly stays near 2%, so a 5%
margin is outside it, and at about 450 a 20% margin is still twice the
spread. ``hashprobe`` is the exception. Its spread is close to the
margin, so a ratio near 1.05 there can pass on one seed and fail on
another.

Ten traces reach 2,000 reference mispredictions in their first 20,000
lines and are judged on their own: ``quicksort``, ``strsearch`` and
``calls``, the five data-dependent programs ``bstree``, ``heapsort``,
``hashprobe``, ``lzpack`` and ``editdist``, and ``callbacks`` and
``indhist11`` (3,150 and 2,136). ``vdispatch`` comes close with 1,880,
and its ratio was 1.12 on its seed, so it would miss target 2 if it were
judged. ``ackermann`` is in the seed table above, but since the BTB
window-loop rule its reference run mispredicts 1,680 times, so it is no
longer judged. The others have fewer (the ``period`` loops, ``sieve``,
``pair``, ``matmul`` and ``crc32`` fewer than 50). Their ratio is
printed and marked as too few to judge, and they count in
``mpki_suite``, which is always judged.

Target 2 per trace
~~~~~~~~~~~~~~~~~~

Each row comes from the test ``mpki_<trace>`` of ``make test`` on its own
seed. The ratio is the design's MPKI over the reference's, and for a
trace too small to judge the reference run's mispredictions are given in
parentheses. Between seeds the ratio moves by about 2% at 2,000 reference
mispredictions and by over 10% at a few hundred, which is why a trace
needs 2,000 to be judged.

==========  ===========  ==============  =====  ============
Trace       Design MPKI  Reference MPKI  Ratio  Judged
==========  ===========  ==============  =====  ============
quicksort   56.03        55.91           1.00   yes
strsearch   48.80        51.07           0.96   yes
calls       25.42        46.84           0.54   yes
bstree      39.48        39.09           1.01   yes
heapsort    26.90        26.83           1.00   yes
editdist    47.55        62.50           0.76   yes
hashprobe   43.59        41.41           1.053  yes, missed
lzpack      31.02        27.75           1.118  yes, missed
ackermann   27.06        25.45           1.063  no (1,680)
fnptr       18.28        18.09           1.01   no (1,417)
interp      3.23         2.98            1.08   no (361)
==========  ===========  ==============  =====  ============

``mpki_lzpack`` and ``mpki_hashprobe`` fail and are listed as known
failures. This is after two attempts. Before the BTB window-loop rule the
same tests gave 1.10 and 1.036, and hashprobe, which passed on its own
seed, ranged from 1.033 to 1.077 over seeds 1 to 4 in a sweep run by hand.
The second attempt added the BTB window-loop rule and the allocation
exception for a right new provider (specification, BTB update and
Training of the tagged tables), which brought ackermann
(``mpki_ackermann``) from 1.145 to 1.063 and made ``provider_t2`` pass,
but left these two traces where they were.

The split of the two gaps was measured once on an earlier tree, with a
timed copy of the reference run that is not in the tree and that no make
target repeats. That copy reproduced the design's MPKI within 2% and put
87 to 96% of both gaps on BTB slot insertion at retire. A window with
three branches keeps two of them, and after a replacement the next loop
iteration is predicted two or three cycles after the flush, before the
retired re-insertion reaches the BTB. In that copy, delayed tagged and
bimodal training cost 12 to 42 mispredictions of the 270 to 300 on
lzpack. The lzpack gap is now 324 mispredictions (3,077 against 2,753 in
``mpki_lzpack``). In the same copy a per-thread overlay that lets lookups
see a flushed taken branch before its write lands brought every judged
ratio to 1.021 or less, but raised the suite MPKI by 6.7% (calls and
editdist lose what the delay gives them), so it was not built.

``ackermann`` reaches 1.063, above the 5% of target 2, but its reference
run now mispredicts 1,680 times, below the 2,000 at which a trace is
judged, so ``mpki_ackermann`` passes without judging it. Twelve of the
twenty traces stay below 2,000 reference mispredictions and are judged
only through the suite total.

On ``calls`` and ``editdist`` the ratio mostly measures when slot
replacements land. Their hot windows hold four and three branches, two of
which keep replacing each other in one slot. The immediate-update model
writes each replacement before the next block is predicted, so it misses
both on every pass. It mispredicts all 2,532 conditionals of calls that
it sees (``mpki_calls``), and an earlier run, whose log is not kept,
counted 5,704 of the 6,078 mispredictions of editdist (``mpki_editdist``)
as such misses. The design predicts the next block before the write
lands, which hides half of them.

Return mispredictions
~~~~~~~~~~~~~~~~~~~~~

The tests ``returns_on_<program>`` and ``returns_off_<program>`` of
``make test`` give the return mispredictions over executed returns, with
the return stacks on and off:

=========  =======  ========  =========
Program    Returns  Stack on  Stack off
=========  =======  ========  =========
calls      2,095    0.22      0.45
fnptr      721      0.25      0.57
quicksort  224      0.03      0.48
ackermann  1,173    0.78      0.66
=========  =======  ========  =========

A BTB entry holds two branch slots per 32-byte window, so windows with
more branches (in ``calls`` and ``ackermann``) keep evicting each other's
slots. Most ackermann return mispredictions are returns that the BTB does
not hold. The window at 0x10020 holds six branches and an entry keeps
two, so the return at 0x10030 and the jump at 0x1003c keep replacing each
other. The rest come from recursion deeper than 16.

Indirect-target predictor
-------------------------

The testbench places ``hc_itp_top`` beside ``hc_bpu_top``, with every
``itp_*`` port connected by name and the BPU's clock and reset. The
predictor's APB port is a second bus, driven by the same APB driver with
a select, and it gets fresh random payloads while ``apb_psel`` is low, as
the BPU's does. So every test of this page runs with the predictor
attached, and the BPU's own tests above measure targets 1, 3 and 4 of
the BPU with it. Every cycle the testbench calls the model's predictor
checks in the order of the event list. At the end it reads the 17
predictor counters and ``STATUS`` over APB and compares them with
``hcm_itp_counter``.

Only in ``itp_reset_traffic`` does the testbench drive lookups of its
own into the predictor, and only in ``itp_alloc_retire_meet`` retires
and outcomes of its own (below). Otherwise the predictor's inputs are
the BPU's exports.

``+no_itp`` holds ``itp_hit`` and ``itp_target`` low at the BPU and calls
``hcm_itp_enable(0)``, so the BPU runs as if no predictor were attached.
The predictor itself still runs. The model then has no predictor, so the
lookup, record, packet and table-write calls are left out,
``hcm_itp_predict`` gets what the BPU sees, and the predictor's counters
are compared with the counts seen at the ports instead of the model's
(below). The counters that the ports do not show (``ALLOCS``,
``ALLOC_FAIL`` and ``NO_RECORD``) are then only printed.

Besides the model, the testbench checks the predictor on its own, from
the specification:

* It hashes every lookup from the ``itp_lk_*`` ports and compares the
  rows and tags with ``mon_lookup_rows`` and ``mon_lookup_tags``.
  ``mon_lookup_valid`` must equal ``itp_lk_valid`` outside the
  initialization sweep once ``itp_ready`` is high.
* It keeps a shadow of the five tables from the write observation points
  and works out the hit and target of every lookup, with the written
  entry on a same-cycle buffered write to the row, zeros on an aging
  write, the zero-target rule and ``CTRL.EN`` as written over APB. Two
  cycles later ``itp_hit`` and ``itp_target`` must agree.
* Initialization writes clear rows 0 to 511 in order, only while
  ``mon_init_busy`` is high. Aging writes have data 0 and a mask on bit 63
  only, go to rows 0 to 511 of each table in order, only while
  ``mon_age_busy`` is high, and a sweep ends within 1,024 cycles of its
  first write. Buffered writes are whole rows.
* The allocation export equals the FTQ allocation (``mon_alloc_*``). A
  block that ends at an indirect slot with a hit exports the predictor's
  target. ``itp_al_ovr`` needs an indirect end and a hit, and it comes
  exactly with ``mon_ind_override_valid``, which needs
  ``mon_override_valid`` of the same thread. ``itp_rt_valid`` follows a
  retire without protocol error by one cycle with its thread and handle,
  and ``itp_oc_valid`` follows it by two more. ``itp_ready`` equals
  ``bpu_ready`` in every cycle.
* In the cycle that processes a flush of a thread, neither an override
  nor an allocation of that thread takes place.
* The testbench works out the s1 block of every grant from BTB and
  bimodal shadows built from the write observation points. A transferred
  block that had no override must end where its s1 block ends, with the
  same taken bit and, unless it ends in a return predicted from the
  stack, the same next PC. A far slot block must go to the predictor's
  target with a hit and to the next window without one. A block end that
  moved from a taken branch onto an indirect slot needs an override.
* An allocation and a retire of one handle in one cycle must give a
  training without a record two cycles later. The next retire of that
  handle must train with a record when the allocation's lookup was valid.
* The counters that the ports show are counted from them: ``IND`` and
  ``MISP`` from the outcome export and the testbench's own outcomes, ``USED`` from allocations that end at
  an indirect slot in a cycle with ``itp_hit``, ``OVERRIDES`` from
  ``itp_al_ovr`` and ``DROPPED`` from ``mon_pkt_drop``. An APB write to a
  counter replaces that cycle's increment. The registers must equal these
  counts at the end of every test.
* A return after an indirect call that the predictor overrode, on the
  correct path and within the stack's depth, must not be predicted as a
  return with a wrong target while ``RAS_EN`` is set.

We made two of these checks fail once to see that they can, in a build
of the testbench with its expected values changed by hand. With swept
entries counted as hits, ``itp_zero_tag`` stopped at cycle 1,033 on the
output check. With counter writes that keep the cycle's increment,
``itp_apb`` stopped on ``IND_T0``. No script repeats these runs.

Programs
~~~~~~~~

``gen_cases.py`` writes the directed programs, and a ``.segment``
directive starts an image segment of its own, as ``mktrace.py`` does for
the far code of ``farcall``.

==============  ======================================================================
Program         Content
==============  ======================================================================
``indhot``      A one-window loop whose only branch is an indirect jump to itself. The
                jump's path bits are zero, so every lookup is the one whose
                mispredict allocated the entry and the predictor hits in every block
``indloop``     A one-window loop whose indirect jump goes to the start of the window
                or to its second halfword, switching every 128 iterations, so every
                block reads the same rows and each switch retrains them
``farjump``     Indirect jumps between two segments 8 MB apart, one way with two
                targets told apart by the branch before it, the way back with one
``zerotag``     An indirect jump in window ``0x10020``. Placed at ``0x2022000`` its
                address bits 16:5 equal bits 28:17, and no branch enters the
                history, so every thread-0 lookup of it has a zero tag in every table
``tagejump``    A branch at offset 3 taken three times in four and an indirect jump at
                offset 4 with two targets
``twoind``      Two indirect jumps in one window, reached at offsets 0 and 1
``indcall``     An indirect call with two callees, told apart by the branch before
                it, so the predictor overrides the BTB's last target on most calls
``indrand``     Four windows that each jump to one of the four, chosen by a linear
                congruential sequence
==============  ======================================================================

Tests
~~~~~

Every test below is bit-exact against the model. ``$fast`` stands for
the fast front end and retire of ``zero_bubble``, and ``mix`` for
``indcall``, ``indrand``, ``twoind`` and ``tagejump`` on threads 0 to 3.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Case
   * - ``single_vdispatch`` to ``single_indhist285``
     - Each indirect workload alone (3,000 lines)
     - Workloads
   * - ``itp_four_a``, ``_b``, ``_c``
     - ``vdispatch``, ``threaded``, ``callbacks`` and ``farcall``, then
       ``indhist11`` to ``indhist127``, then ``indhist285``, ``fnptr``,
       ``interp`` and ``vdispatch`` with replays, 2,000 lines each with
       holds
     - Workloads on four threads
   * - ``itp_no_itp``
     - ``itp_four_a`` with ``+no_itp``
     - The BPU without the predictor
   * - ``itp_handle_reuse``
     - ``indcall`` with ``$fast``. At least 100 allocations of a handle in
       the cycle after its retire export
     - A retire of handle h and the earliest reallocation of h
   * - ``itp_reset_traffic``
     - ``mix``. After 1,500 to 3,000 cycles the test waits for an indirect
       override while row 510 or 511 of a table holds an entry, and asserts
       ``rst_n`` 0.15 ns before the clock edge of that cycle. Both ID
       registers are read in the first cycle of ready. In every cycle of
       the predictor's initialization sweep the testbench drives a lookup
       of its own into the predictor (the BPU has none then) whose row in
       some table still holds an entry that hits, a lookup that hit before
       the reset where one fits, or else one made up from the hash formulas.
       At least 100 such lookups, one of them in the last two sweep cycles,
       must give no hit. The first grant must come in the first cycle
       without the BPU's sweep, with a valid lookup in the next cycle
     - I1, I3, a reset in mid-traffic and a lookup in the first grantable
       cycle
   * - ``itp_hot_loop``
     - ``indloop`` with ``$fast``. At least 20 buffered writes to the row a
       lookup reads in the same cycle, and ``DROPPED`` must stay 0
     - I2, a one-window indirect loop
   * - ``itp_far``, ``itp_far_off``
     - ``farjump`` with the predictor (at least 100 far slot blocks with a
       hit and 2 without) and with ``+no_itp`` (at least 100 without)
     - I4, a far target with and without a hit
   * - ``itp_zero_tag``
     - ``zerotag`` at ``0x2022000``. At least 100 thread-0 lookups whose
       zero tag meets a swept entry (tag 0, thread 0, target 0)
     - I5
   * - ``itp_end_moved``
     - ``tagejump``. At least 20 blocks whose s1 block ends at the branch
       and whose final block ends at the indirect jump
     - A tagged override that moves the end onto an indirect slot
   * - ``itp_flush_override``
     - ``indcall`` and ``twoind``. Up to 40 times, when the testbench's own
       prediction expects an indirect override of a thread in the next
       cycle, it presents a replay of that thread's youngest block. At
       least 20 flushes processed in the cycle of an expected indirect
       override
     - A flush of the thread in the cycle of an indirect override
   * - ``itp_age_meet``
     - ``mix`` with the predictor's ``AGE_PERIOD`` at 2. At least two
       sweeps, three aging writes within 16 cycles of an allocation on one
       row, and an aging write to a row read in the same cycle
     - An aging sweep meeting an allocation
   * - ``itp_two_slots``
     - ``twoind``. At least 100 blocks ending at each of the two slots
     - Two indirect slots in one window
   * - ``itp_call_ras``
     - ``indcall``. At least 200 indirect overrides and 200 returns after
       an overridden call, none predicted as a return with a wrong target
     - An indirect call overridden to a new target, return stack afterwards
   * - ``itp_apb``
     - ``SWEEP_BUSY`` set right after reset and polled until it clears,
       reset values, ``PSLVERR`` with a zero read on 13 undefined
       addresses (one unaligned) and on writes to ``ID`` and ``STATUS``,
       strobes, unused bits, the latched high word, then ``indloop`` with
       ``CTRL.EN`` clear for 400 cycles (at least 20 hits masked), the
       predictor's ``AGE_PERIOD`` at 2 (``AGE_BUSY`` read set at least
       once) and 16 writes of ``IND_T0`` during traffic, at least one of
       them in a cycle with an increment
     - Predictor registers
   * - ``itp_dropped``
     - ``indrand`` on four threads with ``$fast``, retire held for 300
       cycles in every 400 and ``AGE_PERIOD`` at 0. At least one dropped
       packet
     - A dropped update
   * - ``itp_override_cost``
     - ``indcall`` with ``$fast``, as ``override_cost`` for the indirect
       overrides (at least 200), printed as ``itp_target1``
     - Predictor target 1
   * - ``itp_throughput``
     - ``indhot`` on four threads, the ``throughput`` measurement, at least
       1,000 predictor hits
     - Target 1 with the predictor hitting
   * - ``itp_alloc_retire_meet``
     - ``mix`` with ``$fast``. In 5% of the cycles in which the BPU
       allocates and exports no retire, the testbench retires the
       allocated handle at the predictor's ports itself, with an indirect
       misprediction as its outcome two cycles later. At least 20 such
       meetings, 5 of them on a record that was still valid (its block was
       flushed), and 10 met records trained later by their block's retire
     - An allocation and a retire of one handle in one cycle, which the
       BPU never presents

Targets
~~~~~~~

Indirect-target MPKI is ``1000 * MISP_T / RETIRED_T``, the predictor's
target mispredictions over the BPU's retired instructions. The tests run
the first 20,000 lines of a trace as ``mpki_<trace>`` does.

* ``itp_mpki_<trace>`` runs ``fnptr``, ``interp`` and the indirect
  workloads alone and compares the MPKI with the ``ind_misp`` and
  ``instructions`` columns of ``hc_model_run`` on the same lines
  (predictor target 2). A ratio is judged with the limits of BPU target 2
  (5%, from 2,000 reference mispredictions), which we did not measure
  again for indirect branches.
* ``itp_off_<trace>`` runs the same trace on the same seed with
  ``+no_itp`` and fails unless the predictor's run has fewer target
  mispredictions (predictor target 3). It runs for ``interp``,
  ``vdispatch``, ``threaded`` and the five ``indhist`` traces, whose
  targets depend on history.
* ``itp_mpki_four_a`` to ``_c`` run the three four-thread sets and
  compare every thread with its ``itp_mpki_<trace>`` run (predictor
  target 4, 20% from 500 mispredictions).
* ``mpki_four_d`` is BPU target 3 on ``itp_four_a``.

Measured on this tree with ``COVERAGE=0 JOBS=2 dv/run_tests.sh``:

=============  =========  =========  ======  ===========  ====================
Trace          Predictor  Reference  Ratio   Judged       Disabled (target 3)
=============  =========  =========  ======  ===========  ====================
fnptr          45.22      42.82      1.056   missed
interp         26.19      27.48      0.953   yes          3,173 against 4,702
farcall        40.44      40.49      0.999   yes
vdispatch      14.92      13.50      1.105   no (1,258)   1,390 against 3,193
callbacks      7.34       6.50       1.130   no (517)
threaded       2.85       2.74       1.040   no (450)     468 against 7,135
indhist11      0.25       0.25       1.000   no (32)      32 against 1,946
indhist25      0.29       0.29       1.000   no (32)      32 against 1,048
indhist57      0.26       0.26       1.000   no (26)      26 against 490
indhist127     0.27       0.27       1.000   no (26)      26 against 238
indhist285     0.30       0.30       1.000   no (28)      28 against 120
=============  =========  =========  ======  ===========  ====================

Target 4 is met where judged. The largest judged increase is
``interp`` in ``itp_mpki_four_c`` (1.179), then ``vdispatch`` in
``itp_mpki_four_a`` (1.140). ``threaded`` rose by 1.63 in
``itp_mpki_four_a`` and ``indhist285`` by 1.61 in ``itp_mpki_four_c``,
both on fewer than 500 mispredictions alone, so they are not judged.

Target 2 on fnptr
^^^^^^^^^^^^^^^^^

``itp_mpki_fnptr`` misses target 2 with 3,542 target mispredictions
against 3,354 in the reference run. We replayed the logged run through a
copy of the predictor model, which reproduced every table write (15,714)
and the misprediction count exactly, and then changed one thing at a
time. The replay tool and the logging were not committed.

=======================================  ==========  =========================================
Cause                                    Extra       How it was found
=======================================  ==========  =========================================
Indirect call at 0x100de with no BTB     +113        715 lookups without a slot against 602
slot, so the predictor is not consulted              in the reference
History from the BPU's slots             +67         the predictor trained at once on the
                                                     real run's block stream gives 3,534
Retire-time training of the predictor    +8          real run against that immediate replay
Stale records, recent-write bypass       0           bypass depth 0 to 64 and a table read at
                                                     t3 all give 3,542
Allocation failures, dropped packets     0           none in either run
Hash collisions                          negligible  at most 32 shared rows and tags per table
=======================================  ==========  =========================================

The window of 0x100de holds three branches (0x100c2, 0x100ce and 0x100de)
in two slots, and an insertion replaces the slot with the larger offset,
which is the call. The BPU inserts it again only at retire, while the
reference does so before the next block. Which not-taken conditionals
hold slots also decides which of them enter the history, so table 1 sees
1,035 contexts in the real run against 802 in the reference. This is the
mechanism of the ``mpki_lzpack`` miss.

The judged run is also an unlucky seed. Over 32 LFSR seeds and 10
testbench seeds the reference averages 3,373 (sd 21) and the real run
3,520 (about 20), a ratio of 1.043. The ten testbench seeds give 1.034 to
1.057, and eight of them fail, so the 2,000-misprediction limit does not
keep the seed spread inside the 5% margin on this trace.

As the second attempt, we tried these rule changes in the replay on every
judged trace: new entries at confidence 1, allocation in the lowest
candidate table, the alternate only above confidence 0, no allocation
over a confident provider, aging periods of 2^11 and 2^12 and aging off,
all 16 path bits in the index, and path bits in the tag. None moved the
seed-free ratio by more than a few tenths of a percent, and several broke
predictor target 4 on ``interp`` or ``threaded``. A variant that passes on
the judged seed passes by the draw, so the rules were left as they are.
Taking table 1's history from the BPU's table 1 folds (5 bits) instead
gave a seed-free 1.020 on fnptr and fewer mispredictions on ``interp`` and
``farcall``, but raised ``indhist11`` from 32 to 434 mispredictions. It
changes the history lengths of the plan and was not adopted.

An indirect override in ``itp_override_cost`` killed two grants every
time (1,174 for 587 overrides), and the thread was granted again in the
override cycle after every one, so it costs two cycles as a tagged
override does. ``itp_throughput`` gave 1.00 blocks per cycle with 11,992
predictor hits.

The BPU's own targets, with the predictor attached, from the same run of
the whole list (159 passed and 3 known failures):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Test
   * - Blocks per cycle, four threads without redirects
     - 1.00 and 1.00
     - ``throughput``, ``throughput_hotloop``
   * - Taken BTB hits with the successor granted in the next cycle
     - 1,490 of 1,490
     - ``zero_bubble``
   * - Blocks killed per tagged override
     - 1.999
     - ``override_cost``
   * - Largest judged four-thread MPKI increase
     - 1.3% (``calls``)
     - ``mpki_four_a`` to ``_d``
   * - Flushes followed by the thread's next grant two cycles later
     - 1,113 of 1,113
     - ``repair_latency``
   * - Flush cycles in which another thread lost a grant
     - 0
     - ``repair_others``
   * - Suite MPKI against the reference
     - 17.58 against 18.17
     - ``mpki_suite``

Bound checkers
--------------

The checkers in ``dv/checkers`` are bound into the design and run as
concurrent assertions in every test. They see only the ports, the
observation wires and the internal names that the design keeps for
them.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - What it checks
   * - ``hc_chk_fetch``
     - ``hc_bpu_top``
     - Fetch-target order and hold, FTQ credit, no grant during the sweep,
       a flush processing cycle of the thread or an empty grant cycle
       (``mon_grant_stall``). Every block granted three cycles earlier is
       allocated unless a repair or an override killed it, and nothing else
       is, so an override kills exactly its thread's blocks in s1 and s2.
       An override always allocates its own block
   * - ``hc_chk_ready``
     - ``hc_bpu_top`` and ``hc_itp_top``
     - ``bpu_ready`` or ``itp_ready`` and APB response rules around reset
   * - ``hc_chk_tables``
     - ``hc_bpu_top`` and ``hc_upd``
     - No table write meets a read of its row (s0 for the BTB and bimodal,
       s1 for the tagged tables), the sweep writes every row of every table
       with its initial value, and an aging write has data 0 and a mask on
       the useful column of both entries, the high column first and then
       the low one in turn
   * - ``hc_chk_train``
     - ``hc_ftq``
     - Lowest free entry at allocation, protocol errors, and that each entry
       trains once, in order, and never after a discard
   * - ``hc_chk_folds``
     - ``hc_ghr``
     - Every fold register of every thread equals a fold computed in the
       checker from the thread's history buffer and head, in every cycle
       from the thread's first restart, except the cycle after a repair of
       that thread. No s1 push or override moves a thread's folds in that
       refold cycle
   * - ``hc_chk_wait``
     - ``hc_bpu_top``
     - No tagged write meets an s1 read of its row. A BTB or bimodal write
       of the oldest packet waits at most six cycles, and a tagged one at
       most six, or twelve when a sweep ran in a cycle of its wait. With no
       s1 read a pending tagged write goes unless the sweep takes its
       port. Nothing is granted in an empty grant cycle. The aging sweep
       writes its rows in order whenever its port is free, and the buffer
       never wins two meetings in a row in one table. A sweep row waits at
       most twelve cycles, and at most six in a row for reads, and a sweep
       runs for at most 12,288 cycles
   * - ``hc_chk_ftq_order``
     - ``hc_ftq``
     - A reference queue of live entries, their threads and their age:
       allocation of free entries only, free bitmap equal to the live
       entries, a flush discards exactly the younger blocks of its thread,
       a retire takes its thread's oldest live block, every retire trains
       once in the next cycle, and no entry changes thread while it is
       allocated
   * - ``hc_chk_push``
     - ``hc_upd``
     - No packet, enqueue, drop, per-table enqueue valid or recent-row push
       without ``train_valid_u3``. The write buffer count rises only after an
       enqueue,
       and the use-alternate counters, the allocation LFSR and the aging
       branch count move only after a cycle with ``train_valid_u2``, so
       garbage on the idle training inputs cannot move them
   * - ``hc_chk_provider``
     - ``hc_tage``
     - A table that hits in s2 holds an entry with the block's thread ID
   * - ``hc_chk_itp_ports``
     - ``hc_itp_top``
     - ``itp_hit`` is low in reset, until ``itp_ready`` and during the
       initialization sweep, and comes only from a valid lookup two cycles
       earlier. A lookup is valid exactly when ``itp_lk_valid`` and
       ``itp_ready`` are high and the sweep is not running. The outcome comes
       exactly two cycles after a retire taken while ready, and a retire
       before ``itp_ready`` trains nothing. The record write follows the
       allocation port while ready. When an allocation and a retire name one
       handle in one cycle, the record is written, and two cycles later the
       training finds no record and leaves no packet
   * - ``hc_chk_itp_lookup``
     - ``hc_itp_top`` and ``hc_itp_pred``
     - A shadow of the five tables is kept from the write ports with their
       masks. For every i3 lookup the checker takes the rows it read, with
       the written entry in place of the RAM data on a same-row buffer write
       and zero on an aging write. Every table that the record names as
       hitting, provider or alternate holds the lookup's thread and tag and
       a target other than zero, so no entry provides for another thread.
       ``itp_target`` is the provider's target, or the alternate's when the
       provider's confidence is 0, and zero without a hit. ``itp_hit`` is the
       hit masked by the lookup's enable bit (at ``hc_itp_top`` the enable
       bit is seen only in the record of an allocated block). The record
       fields equal the entries read, and a valid lookup never reads a row
       that no whole-row write has reached since reset
   * - ``hc_chk_itp_records``
     - ``hc_itp_top`` and ``hc_itp_rec``
     - Each handle is armed by an allocation with the lookup's valid bit and
       disarmed by the read of a training in the retire cycle. A training
       comes exactly two cycles after its read, trains with a valid record
       only when its handle was armed, and never loses an armed record. A
       read that meets an allocation of its handle finds no record, and the
       allocation arms the handle. At
       ``hc_itp_rec`` the training names the handle and thread read and
       carries the record allocated
   * - ``hc_chk_itp_writes``
     - ``hc_itp_top`` and ``hc_itp_upd``
     - The initialization sweep starts right after the internal reset, runs
       exactly 512 cycles and writes row ``n`` of every table with zeros in
       its cycle ``n``, and nothing else writes during it. An aging write
       clears only ``u`` of the next row of its table, a sweep row gives its
       port up only to a buffered write and for one cycle at most, and a
       sweep ends after the last row of every table, within 1,024 cycles.
       Buffered writes are whole rows. The checker keeps a lower and an upper
       bound on the packets held: it fails a buffered write with no packet,
       a cycle with packets and neither a buffered nor an aging write, an
       oldest packet held back two cycles in a row, a packet still held
       seven cycles after its enqueue, an enqueue into a full buffer and a
       drop with room. At ``hc_itp_upd`` it also ties its sweep counters to
       the unit's sweep row, t4 packet, aging row pointers and priority
       bits, and its packet bounds and enqueue history to the buffer's
       count, pointers and pending writes, as the two proofs do
   * - ``hc_chk_itp_train``
     - ``hc_itp_upd``
     - The t3 statistics follow the training and its outcome, an allocation
       is attempted exactly as the specification's rule says, the LFSR
       starts at its seed and steps once per attempt, a packet needs a
       training of a valid, enabled record with ``ind`` set in the cycle
       before, and an aging sweep starts only after a counted training
   * - ``hc_chk_ghr``, ``hc_chk_ras``, ``hc_chk_arb``, ``hc_chk_wbuf``,
       ``hc_chk_ftq_rings``
     - their units
     - The concurrent versions of the formal properties (section Formal
       proofs), with the override restore in ``hc_chk_ghr`` and
       ``hc_chk_ras`` and the empty grant cycle in ``hc_chk_arb``

Verilator simulates two states, so the checkers' assertions against
unknown values on the fetch-target payload and the APB read data cannot
fire in the top-level tests. Unknown values at the ports are the job of
the gate-level testbenches (section Gate-level tests).

The wait checker of hc_upd_wbuf is not wholly independent of its RTL. A
few wire declarations of the unit were known from a search for its bound
signal names when the checker was written, and the change of
``hc_chk_wbuf`` for the shared tagged port was written with that RTL at
hand. Every other checker, the model, the top-level testbench and the
four unit testbenches were written without reading the RTL they check,
apart from the ``g_state`` and ``g_buffer_state`` blocks of
``hc_chk_itp_writes`` (below).

The indirect-target checkers see ``hc_itp_top`` only through its ports
and ``mon_*`` wires, and its units mostly through their ports. The
``g_state`` and ``g_buffer_state`` blocks of ``hc_chk_itp_writes`` name
registers of hc_itp_upd and were written with its RTL at hand (sections
Sweep proof of hc_itp_upd and Buffer proof of hc_itp_upd). The write
buffer's packets themselves are not seen, so ``hc_chk_itp_writes`` keeps
a lower and an upper bound on the packets held instead of following each
packet. While no aging write has happened the bounds are equal and the
buffer checks are exact. During a sweep a packet whose writes span two
cycles makes the lower bound fall too early, so the buffer rules are
then weaker than the specification. The checks for unknown control
outputs in ``hc_chk_itp_ports`` can fire only in a four-state simulator,
not in the Verilator builds.

Every top-level test now builds ``hc_itp_top`` beside the BPU, so these
checkers run in all of them (section Indirect-target predictor). Before
that, the indirect-target checkers were run against ``hc_itp_top`` in a
random harness outside the tree that keeps to the interface (lookups from 24 block contexts, one of
them with tag 0 in T1, allocations, retires in order per thread, outcomes,
control writes with aging periods of 2 to 1,024 trainings, and a reset in
mid-traffic every 20,000 to 25,000 cycles). Six seeds of 200,000 cycles,
two of 100,000 cycles that look up one block every cycle, and one of
100,000 cycles with light traffic passed. Every property apart from the
checks for unknown values was also made to fail once by forcing one
observed value wrong in that harness, and each of those runs reported
its assertion.

The fold checker builds the thread's newest 640 bits from the buffer at
``head`` and adds them up in chunks of the fold width, so it costs a few
hundred word operations per thread and cycle instead of one per history
bit. It counts the cycles in which it checked the T7 folds while their
window spanned the buffer wrap (``0 < head < 640``), and ``provider_t7``
requires a minimum.

Coverage
--------

The top-level tests of ``make test`` run on a build with Verilator's
``--coverage-line``, ``--coverage-toggle`` and ``--coverage-user``, in
``build/coverage``, and every test leaves its own data file next to its
log. Their verdicts and target figures are those of ``make test``, so each
test runs once in CI. ``make coverage`` runs ``scripts/coverage.py``, which
merges the data of all tests with ``verilator_coverage`` into
``build/coverage/merged.dat``. The figures per file and in total, the
uncovered lines and branches, the toggle figures per module and the cover
points are written to ``build/coverage/report.txt``, and annotated sources
to ``build/coverage/annotated``.

At the end of a coverage run, ``dv/run_tests.sh`` writes ``build/coverage/manifest.txt``
with a SHA-256 digest of everything the build and the verdicts read (``rtl/``,
``dv/tb``, ``dv/checkers``, ``dv/model``, ``dv/tests``, the script itself and
the Verilator and g++ versions), the tests it ran, ``TB_EXTRA``,
``STOP_AT_FAIL`` and the totals. The script takes the data
only when the digest and test list equal those that
``dv/run_tests.sh --manifest`` prints for the current tree, the build was a
coverage build with no extra arguments and no test was left out, and every
log, result and data file is newer than the testbench binary. Otherwise it
says why and runs the whole list again with ``COVERAGE=1``, so
``make coverage`` also works alone. Data that still fails these checks after
that run fails the target. A run in which a source changed while the tests
ran leaves no manifest.

Instrumentation roughly doubles the simulation time (100 CPU seconds
against 48 for six of the tests, compared once by hand on an earlier tree
whose logs are not kept), and every module is measured for toggles,
because Verilator 5.052 can turn toggle coverage off only together with
line coverage, by file or line range. The coverage build compiles Verilator's
one-time code at ``-O0``, because the functions that register the coverage
points take gcc many minutes at ``-O2``. The simulated code is compiled at
``TB_OPT`` (``-O2`` by default).

After an edit of the exclusion list, ``python3 scripts/coverage.py
--report-only`` writes the report again from the data of the last run. Such
a report always ends in FAIL, because no test was run.

Only the design is measured. ``dv/tb/coverage.vlt`` turns coverage off for
everything under ``dv/``, so the testbench, the checkers and the model add no
points. The unit testbenches are not part of the merge.

How the figures are computed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator gives each point a file, a line, a type (``line`` or ``branch``)
and the range of statement lines that it stands for. We first add up the
points of one source location over every instance of the module, so the four
BTB ways or the FTQ RAMs count once. Then:

* Branch coverage is the share of ``branch`` points with a nonzero count.
  Verilator makes one for each arm of an ``if`` (the ``else`` arm too, where
  the source has none), for each ``case`` item and for each arm of a ``?:``,
  including the ones in continuous assignments.
* Line coverage counts source lines. Every line in the statement range of a
  ``line`` or ``branch`` point is in the total, and it is covered when at
  least one of those points has a nonzero count.

* Toggle coverage has two points per signal bit, one for a rise and one for
  a fall, and a point is hit when its count is nonzero. The points of one
  signal bit are added up over every instance of the module, as for lines,
  so a bit counts as toggled when it toggled in any instance. Verilator
  leaves out signals wider than 256 bits (``--coverage-max-width``), which
  drops the RAM arrays and two wide ports (``rows`` of ``hc_tage_pred`` and
  ``train_snap_u2`` of ``hc_upd_tage``). Every field that these modules
  read from those ports goes through a narrower wire, which is measured.

Note that Verilator puts no line point on a continuous assignment. Much of
the datapath is written with ``assign``, so line and branch coverage see it
only through its ``?:`` arms, and toggle coverage is what measures it.
Expression coverage (``--coverage-expr``) would reach those assignments
too, but we leave it off. We tried it once by hand. In Verilator 5.052
it stops with an internal error on the checkers' assertion messages, and
with ``dv/`` excluded one generated C++ file was still compiling after
eight minutes.

Toggle coverage is gated for the ten modules that are mostly continuous
logic: ``hc_tage_pred``, ``hc_tage_hash``, ``hc_ghr_fold_push``,
``hc_ghr_fold_tree``, ``hc_upd_tage``, ``hc_upd_tage_slot``,
``hc_ras_restore`` and ``hc_btb_slots`` in the BPU, and ``hc_itp_hash``
and ``hc_itp_pred`` in the indirect-target predictor. The report lists
the unhit toggle points of these modules as signal bit ranges with the
missing directions. The other modules are listed with their figures only.

The predictor's compare and select have no module of their own. The tag,
thread and target compares of the five tables and the provider and
alternate choice sit in hc_itp_pred, beside the same-row bypass and the
flops that carry the lookup from i1 to i3. We gate hc_itp_pred whole
rather than split the RTL for coverage, because the rest of it is
datapath of the same kind, and its hashes and RAMs are instances of
hc_itp_hash and hc_ram_1r1w, which are counted under their own names.
Its RAM read data (``ram_entry_i2``) and the write data and mask ports
are wider than 256 bits and are not measured, but each table's entry is
measured through the 64-bit wire ``entry`` of its generate block, and
the write data through ``write_data``.

``make coverage`` fails when line or branch coverage of ``rtl/`` is below
90%, when toggle coverage of any gated module is below 90% of its points
that are not excluded, when a cover point stays at zero over the whole
suite or is declared by a ``require()`` call in ``dv/tb/tb_top.sv`` and
printed by no test, or when a step could not run. A failed test, a test
without a data file, a failed merge, a data file without RTL points, a
record of the merged file that does not parse, a gated module without
toggle points, a missing exclusion list or an exclusion that matches no
point all count as steps that could not run.

Cover points
~~~~~~~~~~~~

Every ``need_*`` check of the testbench also prints ``cover <name> <count>``
in every test, whether or not that test sets a minimum. The script adds the
counts up over the suite and lists, for each cover point, the total, the
number of tests that reached it and the largest count of a single test. For
example, ``need_slot1`` is reached by 60 tests while only ``slot1_flush``
requires it. Counts of the kind ``need_depth`` or ``need_occupancy`` are
maxima per test, so only their largest value means anything.

Exclusions
~~~~~~~~~~

Excluded code is placed between ``/* verilator coverage_off */`` and
``/* verilator coverage_on */`` with its reason written above it.

.. list-table::
   :header-rows: 1

   * - File
     - Code
     - Reason
   * - ``hc_regs.v``
     - Function ``counter_offset``
     - It is called only to set each counter's ``OFFSET`` localparam, so it
       never runs in simulation
   * - ``hc_ghr.v``
     - Repair push patterns ``3'b010`` and ``3'b110``
     - A block holds slot 1 only behind a not-taken conditional slot 0 at a
       lower offset, so slot 1 below the flush offset never comes without
       slot 0

Toggle points are excluded in ``dv/tb/toggle_exclusions.txt``, one line
per signal or bit list with its reason, and the report prints the list with
the number of points that each line removed. A line may name a signal of a
gated module only, and a line that matches no point fails the run. Only
bits that no legal stimulus can move are listed:

* ``hc_tage_hash``: bits 8 to 0 of ``tid_index``, which is the thread ID
  shifted into the top two index bits.
* ``hc_itp_hash``: bits 6 to 0 of ``tid_index``, the same for the nine
  index bits of the predictor.
* ``hc_itp_pred``: bit 4 of ``alternate_select_i2``. The alternate is
  always a lower table than the provider, so T5 is never the alternate.
* ``hc_ghr_fold_push``: ``exit_first`` and ``exit_second`` of every table
  and fold kind, except bit ``LENGTH % WIDTH``, which carries the bit that
  leaves the history. The other bits are zero by construction.
* ``hc_ghr_fold_tree``: the pad taps that lie past the history length in
  every instance that has them (tap 58 of bits 2 to 10, tap 53 of bit 11,
  both only in the 640-bit folds).

Tests added for coverage
~~~~~~~~~~~~~~~~~~~~~~~~

The trace programs are all smaller than 1 KB and start at ``0x10000``, so
without help no address bit above bit 16 would ever toggle. ``+place<t>``
moves thread t's program to another address, together with every address
of its trace. ``high_address`` puts ``fnptr`` at ``0xffffffdfff00`` and
``calls`` at ``0x5555555fff80``, so that both run across a 2 MB target
region boundary, ``ackermann`` at ``0xaaaaaaaa8000``, and leaves
``quicksort`` at ``0x10000``. Every address bit then differs between two
of the threads.

The trace programs are all smaller than 1 KB, so every thread's windows
fell into separate BTB sets and no entry was ever held in ways 1 to 3. The
program ``btbsets`` has a taken jump in five windows 8 KB apart (at
``0x10020`` and every ``0x2000`` up to ``0x18020``). The thread ID flips set
bits 9:8, so four threads running it put five entries into each of four sets
and keep replacing them. ``swapjump`` has a jump at offset 2 of its loop
window, and ``swapcond`` has a never-taken ``blt`` at the same address.
After a program switch from one to the other, the stale jump slot
mispredicts as not taken and training rewrites only its type and RVC bits.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Code reached
   * - ``btb_sets``
     - ``btbsets`` on four threads with holds, bit-exact. At least 20 grants
       that hit each of ways 1, 2 and 3 in the BTB shadow, and 20 training
       allocations into a full set
     - BTB ways 1 to 3, victim choice, window way in ``hc_upd_pkt``
   * - ``kind_rewrite``
     - ``swapjump`` then ``swapcond`` on threads 0 and 1. At least two BTB
       writes whose mask holds only one slot's type and RVC bits
     - Type rewrite in ``hc_upd_pkt``
   * - ``ram_seed``
     - The ``four_thread_b`` traces (1,000 lines) with ``+ram_seed``, which
       changes the power-up contents of every RAM
     - Seed plusarg of ``hc_ram_1r1w``
   * - ``high_address``
     - ``fnptr``, ``calls``, ``ackermann`` and ``quicksort`` on four threads
       with holds, bit-exact, the first three moved with ``+place``
     - PC, target and return-address bits 47 to 17, the next and previous
       target regions of ``hc_btb_slots``
   * - ``high_address_far``
     - ``farcall`` on threads 0 to 2, moved to ``0x5555555fff80`` and
       ``0xaaaaaaa00000`` on the first two, and ``vdispatch`` at
       ``0x7ffffffe0000``, with holds, bit-exact
     - Image segments that move with their program, indirect targets 8 MB
       from the block

Results
~~~~~~~

Measured by ``JOBS=2 make coverage`` on this tree with the
indirect-target predictor attached, before ``itp_reset_traffic`` drove
lookups of its own during the predictor's sweep. It covered the 158
top-level tests that pass and leave a data file. ``mpki_suite`` passes
but only adds up the other MPKI runs, and the three known failures leave
no data file. The merge and report took 1,727 s.

.. list-table::
   :header-rows: 1

   * - Figure
     - Covered
     - Total
     - Share
   * - Lines
     - 1,134
     - 1,134
     - 100%
   * - Branches
     - 571
     - 572
     - 99.8%

Every line and branch of the predictor's units is covered. The branch not
taken is the ``then`` arm at ``hc_upd_tage_slot.v`` line 81. The toggle
figures of the gated modules, after the exclusions:

================  ==========  ======
Module            Toggles     Share
================  ==========  ======
hc_btb_slots      1342/1350   99.4%
hc_ghr_fold_push  3480/3480   100%
hc_ghr_fold_tree  1664/1664   100%
hc_ras_restore    546/546     100%
hc_tage_hash      1552/1552   100%
hc_tage_pred      2278/2288   99.6%
hc_upd_tage       3930/4126   95.2%
hc_upd_tage_slot  2418/2464   98.1%
================  ==========  ======

The unhit points of the gated modules are listed in the report (mostly
bits 21:8 of the field masks of hc_upd_tage and a few wires of the
allocation choice in hc_upd_tage_slot). They were not analysed one by
one, because every gated module is above the gate. The modules outside
the gate are reported too and were not analysed. The lowest are
hc_itp_upd at 61.2%, hc_itp_regs at 62.7% and hc_regs at 64.2%.
hc_itp_hash, not yet gated then, had 94.4%.

The two predictor modules joined the gate after that run. The
``make coverage`` of the two-core ``.ci/run`` on this tree (section
Continuous integration of the sign-off document) then gave every module
the figures above again, and these for the predictor's two:

================  ==========  ======  ========
Module            Toggles     Share   Excluded
================  ==========  ======  ========
hc_itp_hash       238/238     100%    14
hc_itp_pred       5768/5768   100%    2
================  ==========  ======  ========

Without the exclusions the two modules have 94.4% and 99.97%. Before that
run, a partial run of the 41 ``itp_`` tests alone had left bits 46:23,
21, 19:16 and 14:12 of ``provider_target_i2``, ``alternate_target_i2`` and
``predict_target_i2`` unhit (96.6%), because no ``itp_`` test hits on a
target with those bits set. ``high_address_far`` does, since it runs
``vdispatch`` at ``0x7ffffffe0000`` and ``farcall`` moved high.

The top-level test ``window_loop`` reaches neither exclusion of the BTB
window-loop rule, because its program holds only conditional branches.
Only the hc_upd unit testbench checks them, in its ``window_loop`` test
and its random runs.

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``formal/``. Each job wraps
one unit in a harness (``formal/fv_<unit>.sv``) that drives its inputs
freely, constrains them to what the rest of the block can present, and
checks the unit with immediate assertions. Most properties are proved
unbounded by k-induction. The harnesses read the unit's internal state
by hierarchical name where the induction needs it, so a proof holds
from any state that the assertions allow and not only from reset. Each
job also has a cover task that shows the harness can reach the case it
was written for. The target stops on any task that ends as failed,
unknown, timed out or in error.

The same properties run in simulation as concurrent assertions in
``dv/checkers`` (``hc_chk_proofs.sv``, ``hc_chk_ftq_order.sv``,
``hc_chk_tage.sv`` and the ``hc_chk_wait`` block of
``hc_chk_train.sv``), bound into ``hc_ghr``, ``hc_ras``,
``hc_upd_wbuf``, ``hc_arb`` and ``hc_ftq``, so every top-level test
checks them in real traffic. The indirect-target jobs have theirs in
``hc_chk_itp_lookup.sv``, ``hc_chk_itp_records.sv`` and
``hc_chk_itp_writes.sv``, bound into ``hc_itp_pred``, ``hc_itp_rec`` and
``hc_itp_upd``.

The indirect-target harnesses were written from the ports of their unit
alone, so where k-induction would need internal state to rule out
unreachable states, ``itp_rec`` is proved by abc pdr instead. The
``sweeps`` and ``buffer`` tasks of ``itp_upd`` are the exception. They
name registers of the unit in helper invariants (sections Sweep proof of
hc_itp_upd and Buffer proof of hc_itp_upd).

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
     - Engine
     - Depth
     - Run time
   * - ``arb``
     - A grant goes only to a thread that is active, out of the sweep, not
       being repaired and within the credit rule, and some thread is
       granted whenever one is eligible and no empty grant cycle is
       requested. Nothing is granted in an empty grant cycle and the round
       robin holds through it. A thread that stays eligible is granted
       within four cycles of grant opportunities. The next PC follows the
       priority repair, override, s1 bypass, held value, checked against a
       reference of each thread's held PC.
     - smtbmc yices
     - unbounded (induction, 3)
     - 20 s
   * - ``wbuf``
     - The buffer never holds more than four packets. Every BTB, bimodal
       and tagged write is a pending write of the oldest accepted packet,
       with its row, way or half, data and mask. No write meets an s0 read
       (BTB, bimodal) or an s1 read (tagged) of its row. Each accepted
       write goes out exactly once. Blocked cycles are counted as the
       specification says, the empty grant request follows the fourth.
       The tagged port goes to the buffer or the sweep exactly as a
       reference priority bit says, the sweep writes only a requested row
       that no s1 block reads, and the two never write one table in one
       cycle. A BTB or bimodal write, and a tagged write that meets no
       sweep request, waits at most six cycles, and a tagged write or a
       sweep row at most twelve. Four quiet cycles drain the buffer
       without a sweep, eight with one.
     - smtbmc bitwuzla
     - unbounded (induction, 2)
     - 36 to 84 s
   * - ``ghr``
     - At a buffer of 32 bits and fold lengths 3, 5, 7, 11, 13, 17 and 20,
       every fold of every thread equals a fresh fold of its history
       buffer in every cycle except its refold cycle, and ``fold_s1`` is
       the folds of the s1 thread. Head, path and buffer follow the
       specification's next state for a repair (checkpoint, slot and flush
       bits), a restart, an override (pre-block state and the final bits)
       and an s1 push, with repair over override over push. The s2 and
       s3 copies belong to the block whose head they hold.
     - smtbmc bitwuzla
     - unbounded (induction, 2)
     - 7 min 34 s
   * - ``ras``
     - Every cycle, each thread's pointer and 16 entries equal the
       specification's result of the cycle before (push, pop, repair
       with its own push or pop, override with the final block's push or
       pop, restart). The top register equals the entry at the pointer in
       every cycle, and after a repair or override it equals the restored
       top.
     - smtbmc bitwuzla
     - unbounded (induction, 2)
     - 1 min 44 s
   * - ``ftq``
     - The harness runs hc_ftq at eight entries with two threads (four
       ring positions each, two entries reserved per thread), and again
       with four threads (one reserved). It keeps a reference queue of its
       own: which entries are live, the thread that allocated each one,
       and which of two live entries of a thread is older. Under the
       credit rule an allocation always takes a free entry, and the free
       bitmap equals the reference's live entries. Every live entry keeps
       its thread and sits in that thread's ring at its own position,
       fetched exactly when it lies before the fetch position, and ring
       order is allocation order. A flush discards exactly the live
       blocks of its thread that are younger than the flushed one, and
       all of them on a restart. A retire that trains takes its thread's
       oldest live block and never one that the same cycle's flush
       discards, every such retire gives one training packet in the next
       cycle, and no entry trains twice in one allocation or after it was
       discarded. The cover task fills the queue after both rings have
       wrapped, at step 13.
     - smtbmc bitwuzla
     - unbounded (induction, 4)
     - 5 min 18 s (four threads), 1 min 57 s (two)
   * - ``itp_pred``
     - At full size, with every table RAM replaced by a stand-in that
       reads out the data XOR mask written to it in the cycle before, so
       that each entry compared in i2 is free and known to the harness. A
       write to the row read in the i1 cycle gives the written entry, or
       zero for an aging write. Every table that the i3 lookup fields name
       as hitting, provider or alternate holds the lookup's thread and tag
       and a target other than zero, and ``itp_hit`` is never high without
       such a table. ``itp_hit`` is the hit masked by the enable bit,
       ``itp_target`` is the provider's target, or the alternate's when the
       provider's confidence is 0, and zero without a hit, and the valid,
       enable, rows, tags, hits, provider, alternate, confidences, useful
       bits and targets of the lookup fields follow the entries.
     - smtbmc bitwuzla
     - unbounded (induction, 4)
     - 4 s
   * - ``itp_rec``
     - At the full 64 handles, against a reference of armed handles (armed
       by an allocation with the lookup's valid bit, disarmed by the read
       of a training, the allocation winning when both meet on one
       handle). Every training comes exactly two cycles after its read,
       with the handle and thread read. A training has a valid record only
       when its handle was armed or allocated with a valid lookup in the
       read cycle, and an armed handle that met no allocation trains with
       a valid record. The proof allows a valid record to a read that meets
       an allocation, so that such a read finds none is checked only in
       simulation (``hc_chk_itp_records``). The cover task trains one
       handle twice, with an allocation between.
     - abc pdr
     - unbounded
     - 2 s
   * - ``itp_upd``
     - At full size (five tables of 512 rows). Task ``sweeps``: the
       initialization sweep starts right after reset, runs exactly 512
       cycles, writes row ``n`` of every table with zeros in its cycle
       ``n``, and nothing else writes, no aging sweep runs and no packet
       comes during it. An aging write has data 0 and a mask on ``u`` only
       and goes to the next row of its table, a pending sweep row gives
       its port up only to a buffered write and never two cycles in a
       row, and an aging sweep ends right after the last row of every
       table. Buffered writes are whole rows. Helper invariants tie the
       harness's sweep counters to the unit's row pointers. Task
       ``buffer``: the lower
       and upper bounds on the packets held, as in ``hc_chk_itp_writes``,
       allow every buffered write, drop and enqueue, a cycle with packets
       has a buffered or an aging write, the oldest packet is never held
       back two cycles in a row, and no packet is held seven cycles after
       its enqueue. Helper invariants tie the bounds to the buffer's count
       and each held packet to its place in the enqueue history. The cover
       task fills the buffer during an aging sweep
       and shows each side losing one meeting and writing in the next
       cycle.
     - smtbmc bitwuzla (``sweeps``, ``buffer``), btor btormc (cover)
     - unbounded (``sweeps`` and ``buffer`` by induction, 2), cover to
       depth 540
     - 3 min 34 s and 4 min 20 s for the three tasks in two runs of
       ``make -j2 formal-itp_upd`` (``cover`` 3 min 33 s and 4 min 19 s,
       ``sweeps`` 5 s, ``buffer`` 3 s), 221 s and 268 s of CPU time in
       all, against 9 min 7 s and 810 s while ``buffer`` ran on PDR. Alone, ``sweeps`` took 2.5 to 3.9 s and ``buffer`` 2.3 to
       3.5 s (sections Sweep proof of hc_itp_upd and Buffer proof of
       hc_itp_upd), and ``cover`` 3 min 36 s and 4 min 14 s in two
       earlier runs

Run times are those of each job in an earlier run of ``make -j3 formal``
on an eight-core machine with other builds running. That run took 7 min
35 s in all, and its log is not kept. The indirect-target jobs were timed
later, on their own on a loaded eight-core machine, ``itp_upd`` last on
six of its cores with ``make -j2``. In the CI runs on two
and on eight cores of Hogchoker-BPU sign-off (section Continuous
integration, ``make formal`` inside ``.ci/run``), which predate the
indirect-target jobs, the longest proof, ``ghr``, took
8 min 35 s on two cores and 7 min 25 s on eight. ``make formal-<job>``
runs a single job.

Each job was also run against copies of its unit with one injected
fault, to see that it can fail. None of these copies passed.

========  ===============================================  ======================================
Job       Fault                                            Result
========  ===============================================  ======================================
``arb``   Pool compare accepts 65 reserved entries         Assertion fails at step 2
``arb``   s1 bypass kept for an overridden thread          Assertion fails (next-PC priority)
``arb``   Empty grant request ignored                      Assertion fails (no grant in a stall)
``wbuf``  Bimodal write ignores the s0 row                 Induction fails (no-conflict rule)
``wbuf``  Empty grant never requested                      Induction fails, bounded run breaks
                                                           the six-cycle bound at step 9
``wbuf``  Priority bit never flips                         Induction fails
``wbuf``  Sweep read waits not counted as blocked          Assertion fails at step 1
``wbuf``  Sweep always yields to the buffer                Sweep row waits 13 cycles at step 14
``ghr``   Override restores from the s2 copy               Induction fails
``ghr``   Wrong exit position in the fold step             Induction fails
``ras``   s1 operation not suppressed by an override       Induction fails (top register)
``ftq``   Any live block of a thread may retire            Induction fails, bounded run fails
                                                           at step 9
``ftq``   A flush also discards the flushed block          Induction fails, bounded run fails
                                                           at step 8
========  ===============================================  ======================================

The indirect-target jobs were checked the same way, except that their
faults are injected in a copy of the harness, at the ports of the unit,
because the harnesses are written without reading the unit's RTL. For
the ``itp_upd`` faults every other assertion was switched off, and a
bounded run with btormc (no trainings during the initialization sweep)
looked for the one assertion named.

============  ===============================================  ======================================
Job           Fault                                            Result
============  ===============================================  ======================================
``itp_pred``  Lookup thread given to the unit flipped          No-other-thread assertion fails at
                                                               step 3 (with the others switched off)
``itp_pred``  Write row given to the unit flipped in bit 0     Confidence and useful fields fail at
                                                               step 3
``itp_pred``  Enable input held at 1                           ``itp_hit`` assertion fails at step 3
``itp_rec``   Lookup valid of every allocation held at 1       Train-once assertion fails at step 4
``itp_rec``   Allocation handle flipped in bit 0               Train-once assertion fails at step 4
``itp_rec``   Reference expects the training a cycle early     Latency assertion fails at step 3
``itp_upd``   A table's aging row 3 not seen                   Sweep-yields-only-to-buffer fails at
                                                               step 517
``itp_upd``   Aging row 4 expected after row 2                 Row-order assertion fails at step 518
``itp_upd``   Sweep busy seen low in its last cycle            Exact-length assertion fails at step
                                                               512
``itp_upd``   Buffered writes not seen after a blocked cycle   Lose-once assertion fails at step 517
============  ===============================================  ======================================

Sweep proof of hc_itp_upd
~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep properties were first proved by abc pdr from the ports alone.
Between runs of the same task PDR took from 14 s to more than 25
minutes, and the task was left out of ``make formal`` for that reason.
PDR has to find for itself how each counter of the harness follows a row
pointer of the unit, which we take to be why its time varied so much.
The task is now proved by k-induction with smtbmc and bitwuzla at depth
2, with helper invariants that state the relation directly:

.. list-table::
   :header-rows: 1

   * - Helper invariant
     - Unit state named
   * - While the initialization sweep runs, the harness's cycle count
       equals the sweep row, its flag of the cycle before is set from the
       second sweep cycle on, and the sweep is not yet marked finished.
       After the sweep the count is 512, and the sweep is marked finished
       from the second cycle after it
     - ``init_row``
   * - While the initialization sweep runs, no packet is in t4
     - ``pkt_write_t4``
   * - While an aging sweep runs, the rows that the harness saw written to
       table ``j`` equal the table's done bit above its row pointer (512
       for a finished table)
     - ``u_age.table_done``, ``u_age.row_pointer``
   * - A table whose aging row lost the port in the cycle before has its
       priority bit set
     - ``u_wbuf.sweep_priority``

The helpers are assertions like the others, so the proof rests on no
more than before. If one of them failed, the task would fail. Unlike the
rest of the predictor's harnesses they were written with the unit's RTL
at hand, because they name its registers. The same relations run in
simulation in the ``g_state`` block of ``hc_chk_itp_writes``, at its
binding into hc_itp_upd. Its binding into hc_itp_top has no such state
to connect and turns the block off (``STATE_SEEN``).

Each of these runs was one ``sby -f itp_upd.sby sweeps``, on six cores of
an eight-core machine that was running a layout and other builds. The yices,
boolector and PDR runs used copies of ``itp_upd.sby`` with only the engine
changed. CPU time is user and system time of sby and every process it
started.

================  ====  =============  =============
Engine            Runs  Wall time      CPU time
================  ====  =============  =============
smtbmc bitwuzla   5     2.5 to 3.9 s   3.3 to 5.0 s
smtbmc yices      3     2.8 to 3.1 s   3.4 to 3.7 s
smtbmc boolector  3     4.1 to 4.5 s   4.8 to 5.3 s
abc pdr           3     16 to 20 s     17.0 to 19.8 s
================  ====  =============  =============

With the helpers PDR also finishes, in under 20 s in three runs, but we
keep smtbmc, whose induction at a fixed depth of 2 leaves its run time
little room to vary.

To see that the task can still fail, we ran it on copies of the RTL with
one fault each. None passed. The base case runs only two steps, so a
fault that shows only after the 512 cycles of the initialization sweep
is caught by the induction, which then fails. The task ends UNKNOWN,
and ``make formal`` fails.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - A table's aging sweep done after row 510
     - Induction fails
   * - Priority bits never flip
     - Induction fails
   * - Initialization sweep ends after row 510
     - Induction fails
   * - Aging sweep may start during the initialization sweep
     - Induction fails, and a bounded run with btormc fails at step 2

Buffer proof of hc_itp_upd
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``buffer`` task was first proved by abc pdr from the ports alone. It
was the longest single proof of ``make formal``, 9 min 6 s in
``make -j2 formal-itp_upd``, and 10 min 13 s (441 s of CPU time) in one
run of ``sby -f itp_upd.sby buffer`` on its own, on the machine described
below. From the ports alone k-induction does not close even at depth 8,
because the wait bound spans seven cycles and an arbitrary start state
can hold packets that no enqueue in the window accounts for. The task is now
proved by k-induction with smtbmc and bitwuzla at depth 2, with helper
invariants on the buffer's own state:

.. list-table::
   :header-rows: 1

   * - Helper invariant
     - Unit state named
   * - The buffer holds at most four packets, and the tail pointer is the
       head pointer plus the count
     - ``u_wbuf.count_q``, ``u_wbuf.head_ptr``, ``u_wbuf.tail_ptr``
   * - A slot has pending writes exactly when it holds a packet
     - ``u_wbuf.pending``
   * - While the initialization sweep runs, the buffer is empty and no
       packet is in t4
     - ``u_wbuf.count_q``, ``pkt_write_t4``
   * - The count lies between the harness's lower and upper bounds, and
       the upper bound is at most four
     - ``u_wbuf.count_q``
   * - After a cycle in which the oldest packet was held back, the buffer
       holds a packet and none of the head's pending tables has its
       priority bit set
     - ``u_wbuf.pending``, ``u_wbuf.sweep_priority``
   * - The packet ``p`` places behind the head was enqueued within the
       last ``7 - 2p`` cycles, or ``6 - 2p`` while one of the head's
       pending tables has its priority bit set
     - ``u_wbuf.count_q``, ``u_wbuf.pending``, ``u_wbuf.sweep_priority``

The last one carries the wait bound. If no pending table of the head
has its priority bit set, the head gets every port it asks for and
leaves in that cycle. Otherwise it loses those tables once, their bits flip, and it
leaves in the next cycle. Every packet behind it then needs at most two
cycles as the head. For example, with three packets held and a head
free of the sweep's priority, the head must have been enqueued within
the last seven cycles, the next within five and the youngest within
three.

As with the sweep helpers, these are assertions, so the proof rests on
no more than before, and they were written with the unit's RTL at hand.
The same relations run in simulation in the ``g_buffer_state`` block of
``hc_chk_itp_writes`` at its binding into hc_itp_upd. Its binding into
hc_itp_top turns the block off (``STATE_SEEN``).

Each of these runs was one ``sby -f itp_upd.sby buffer`` on six cores of
an eight-core machine that was running a layout and other builds. The
yices, boolector and PDR runs with the helpers used copies of
``itp_upd.sby`` with only the engine changed, and the PDR run without
them used the harness as it was before. CPU time is user and system
time of sby and every process it started.

=========================  ====  ==============  ==============
Engine                     Runs  Wall time       CPU time
=========================  ====  ==============  ==============
smtbmc bitwuzla            8     2.3 to 3.5 s    2.5 to 3.6 s
smtbmc yices               3     2.5 to 3.3 s    2.5 to 3.0 s
smtbmc boolector           3     3.1 to 3.3 s    3.0 to 3.4 s
abc pdr                    3     12.5 to 19.1 s  11.6 to 18.2 s
abc pdr, without helpers   1     10 min 13 s     441.5 s
=========================  ====  ==============  ==============

To see that the task can still fail, we ran it on copies of the RTL with
one fault each that breaks the wait bound. None passed. Each ended
UNKNOWN because the induction failed, which fails ``make formal``. For
the first fault a bounded run with btormc of the harness as it was
before, with no trainings during the initialization sweep, also found a
counterexample.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - A priority bit is set by a meeting and never cleared, so the sweep
       wins every later meeting of its table
     - Induction fails (place in the enqueue history). The bounded run
       fails the lose-once assertion at step 517
   * - The oldest packet leaves only while no aging row is pending
     - Induction fails (drop only when full, slot pending writes, count
       within the bounds)
   * - The sweep wins every meeting while the buffer is full
     - Induction fails (place in the enqueue history)

We also ran the hc_itp_upd unit testbench with ``hc_chk_itp_writes``
bound into the unit, which its own build does not do. The eight directed
tests and eight random seeds passed on the RTL. On each faulty copy, run
with a raised error limit, the ``arbitration`` or ``full`` test fired the
lose-once and wait-bound assertions and at least one of the
``g_buffer_state`` assertions.

What the harnesses leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``ghr`` harness runs at a small size, assumes that an s1 block
pushes at most two bits and that two checkpointed slots have rising
offsets, and takes overrides only from a tracked live s3 block. Its
lengths must rise and lie between 4 and the buffer size less 4. The
``ras`` harness assumes that at most one s1 slot is taken. Both take the
checkpoint fields as free inputs, so they prove the units for any
checkpoint and not only the one the FTQ stores.
The full-size history is checked only in simulation, where
``hc_chk_folds`` and ``hc_chk_ghr`` hold the same properties in every
cycle of every test.

The ``wbuf`` harness enqueues the way ``hc_upd`` does, only packets with
a write and only when the buffer holds fewer than four. The aging sweep
is a free request and row per table, so the bounds hold for any sweep
order. It assumes that
the arbiter grants nothing in an empty grant cycle (no s0 read in it and
no s1 read in the cycle after), which the ``arb`` job proves.

The ``arb`` harness assumes that the FTQ reports at most 32 entries per
thread, which ``hc_chk_ftq_rings`` checks in every test. The s1 to s3
stages are free inputs, so the credit rule is checked for any mix of
blocks in flight.

The ``itp_pred`` stand-in RAM (``formal/itp_ram_1r1w.sv``) makes every
entry compared in i2 free, so the proof covers the tag, thread and target
compares, the same-row bypass and the provider and alternate choice for
any table contents. It
does not cover which row the RAM reads, nor the index and tag hashes,
which the harness takes from the unit's own outputs. The harness assumes
that a buffered or initialization write is a whole row and that an aging
write has data 0 and a mask on ``u``, which ``hc_chk_itp_writes`` checks
in simulation. The ``itp_rec`` record RAM drops writes and reads zero
(``formal/hc_ram_1r1w.sv``), so the record contents are checked only in
simulation, by ``hc_chk_itp_records`` at ``hc_itp_rec``.

No indirect-target unit has a size parameter, so the three jobs run at
full size. The ``itp_upd`` harness assumes that no training with a valid
record comes during the initialization sweep, which holds because every
record is invalid after reset. The aging sweep's bound of 1,024 cycles
is not asserted there on its own. It follows from the proved rules,
because a pending table writes a row at least every second cycle and the
sweep is busy only while a row is pending, and ``hc_chk_itp_writes``
checks it directly in simulation. The rules of the ``buffer`` task are
stated on bounds taken from the write ports, like the checker's, so they
are exact only while no aging write happens. Its helper invariants name
the buffer's count, pointers and pending writes, but no row or entry of
a packet. The cover task also assumes that
nothing trains during the initialization sweep, since the BPU retires
nothing then and the search is far faster without. It uses btormc. In
one run of ``sby -f itp_upd.sby cover`` it reached the three cover
points at steps 516, 517 and 521 and then stopped, after 4 min 14 s
(252 s of CPU time). The search ends at the last point reached, so a
depth of 522 would reach every point but save nothing in a passing run.
We keep 540, which leaves some margin if a change moves a point later.
On the same task smtbmc with yices was at step 90 after 80 seconds and
slowing down with every step.

The ``ftq`` harness proves the unit at eight entries only and takes the
arbiter's credit rule as given. Its RAMs drop writes and read zero
(``formal/hc_ram_1r1w.sv``), so the payload, checkpoint, snapshot and
record contents are not checked there. The full-size queue is covered in
simulation, where ``hc_chk_ftq_rings`` and ``hc_chk_ftq_order`` check
the ring, bitmap, order and train-once invariants in every cycle of every
test, including ``pool_full``, which fills all 64 entries.

Gate-level tests
----------------

From unknown state
~~~~~~~~~~~~~~~~~~

``make gates`` simulates the netlist of ``make synth`` in Icarus with the
platform's ASAP7 cell models (``*RVT*.v`` and ``empty.v``) and the macro
models of ``rtl/hc_bpu_macros.f``, built with ``SYNTHESIS`` defined. No
flop or RAM word is initialized, so the netlist starts entirely unknown,
and the test shows whether reset and the initialization sweep bring every
control path to a known state before traffic needs it. The model is not
run, because it follows internal RTL signals (``mon_*``) that synthesis
does not keep as they are, so the checks are those that can be made at the
ports. ``HC_NETLIST`` points the script at a netlist that was synthesized
elsewhere and skips the flow.

The testbench (``dv/gates/tb_gates.v``) holds ``rst_n`` low for ten
cycles with every valid and select low, reads ``ID`` and polls ``STATUS``
until the sweep has ended. It then restarts the four threads in
consecutive cycles and runs 1,500 cycles of traffic, after which no new
block is taken and the delivered blocks are executed and retired. No
predictor answers the predictor port group. ``itp_hit`` and
``itp_target`` are held low, and the port's outputs are only checked.

During traffic, the following inputs are unknown in the cycles named
with them, in which the interface lets the block ignore them, and known
values are driven only under a valid or select. They are the other
inputs of resolve, flush and retire while their valid is low, the
handle, offset, type, compressed flag and taken of a restart flush, the
type, compressed flag and taken of a replay or not-a-branch flush,
``rs_type``, ``rs_rvc`` and ``rs_target`` in every cycle, and
``apb_pwrite``, ``apb_paddr``, ``apb_pwdata`` and ``apb_pstrb`` while
``apb_psel`` is low. ``apb_pprot`` is never driven. An APB read drives
``apb_pwdata`` and ``apb_pstrb`` to zero. The resolve, flush and retire
valids are held low, not unknown, until ``bpu_ready`` rises, although
the interface ignores them until then.

All four threads run one code image, so their BTB entries meet in the
same sets and only the thread ID keeps them apart. Thread ``t`` restarts
at 0x400002 + 2t. A conditional branch at offset 6 of window 0x400020
goes back to the restart PC, taken three times in four, and a jump at
offset 8 + 2t of window 0x400040 goes back too. The jump offset differs
per thread, so that a BTB entry that provides for another thread shows up
as a taken prediction where the program has no branch. Every instruction
is four bytes.

The backend executes each thread's blocks in order, four cycles after
delivery, one block per cycle over all threads. It walks the program over
the block's range, resolves the branch it meets, and flushes where the
prediction differs: a mispredict at the branch with its actual next PC,
or a not-a-branch flush where a taken slot has no branch. Every seventh
executed block of a thread is replayed two instructions after its start,
or at its start (an empty block) when a branch is nearer. A flush
discards the thread's younger blocks, and a block transferred in the
flush cycle is dropped. Executed blocks retire in order, one per cycle,
two cycles after execution, so every retired block trains. ``ft_ready``
is low in one cycle of four and a random thread is held now and then.

.. list-table::
   :header-rows: 1

   * - Check
     - When
   * - ``bpu_ready``, ``ft_valid``, ``apb_pready``, ``apb_pslverr``
       and the predictor port valids ``itp_lk_valid``, ``itp_al_valid``,
       ``itp_rt_valid`` and ``itp_oc_valid`` are known
     - every cycle from the first after reset
   * - ``itp_oc_ind``, ``itp_oc_misp`` and ``itp_oc_target`` are known,
       and zero while ``itp_oc_valid`` is low
     - every cycle from the first after reset
   * - ``itp_al_ind`` and ``itp_al_ovr`` are known
     - every cycle with ``itp_al_valid`` high
   * - Every payload field of a transferred block is known (thread,
       handle, start PC, end offset, taken, next PC and the four slot
       fields)
     - every transfer
   * - The start PC is the restart or redirect PC for the first block
       after a flush and the previous block's next PC otherwise
     - every transfer not dropped
   * - A block that is not taken ends at offset 15 with the next window
       as next PC, a taken block has a slot predicted taken at its end
       offset, two slots come in offset order, and no block ends before
       its start
     - every transfer not dropped
   * - The handle is not held by another live block, and every block
       comes from a restarted thread
     - every transfer not dropped
   * - A taken prediction lands on a branch of the program
     - every executed block
   * - APB reads complete without error and with known data, ``ID``
       reads 0x48434250, ``STATUS`` reads zero during and after
       traffic, ``PROTO_ERR`` is zero
     - after reset, every 64 cycles of traffic, at the end
   * - ``RETIRED_T{t}`` equals the instructions retired and
       ``MISP_T{t}`` the conditional mispredicts retired
     - at the end
   * - Every thread retired at least 20 blocks and saw a mispredict, a
       replay and a taken prediction that the program confirms, which
       needs a BTB entry written by training
     - at the end
   * - Each of the resolve, flush, retire and APB inputs above was
       unknown at a clock edge during traffic, and all four restarts
       carried unknown fields
     - at the end
   * - None of those inputs had a known bit at a clock edge during
       traffic in a cycle in which it is listed as unknown
     - every edge of traffic, reported at the end
   * - A lookup, an allocation, a retire and an outcome each appeared on
       the predictor port during traffic
     - at the end
   * - No fetch-target transfer for 300 cycles during traffic, or the
       run past cycle 6,000 (watchdog)
     - fails the run

The run fails with a line starting with ``FAIL`` and passes with a
final ``PASS`` line only when every check has run. ``make gates-rtl``
runs the same testbench on the RTL in Icarus (``iverilog -g2005
-DSYNTHESIS -DHC_ASAP7`` with ``rtl/hc_bpu.f`` and the macro models), and
``make ci`` runs it beside ``make lint``. Verilator simulates two states,
so this is the check in CI that sees unknown values on the ports. Three
changed copies of the RTL were run this way and fail it: without BTB
training writes no taken prediction is confirmed, a replay redirect one
halfword off fails the start PC check, and a retire one-hot of hc_ftq
made by shifting the retire bit by the handle, without the mask by the
retire, fails the start PC check from cycle 1,047 and leaves
``ft_valid`` unknown from cycle 1,060. The testbench with idle inputs
held at their last values passes on that last copy. No make target
repeats these three runs.

Results
~~~~~~~

On the RTL in Icarus (``make gates-rtl``) the test passes in 2,597 cycles
and the target takes 25 s. ``bpu_ready`` rises 3 cycles after ``rst_n``
and the sweep has ended by cycle 1,037. During traffic the idle inputs
were unknown at 1,094 clock edges of resolve, 1,355 of flush, 612 of
retire and 1,468 of APB, and in all four restarts, and the fields that
are ignored with the valid high at 418 resolves and 130 replay or
not-a-branch flushes. The behavioral build and the build
with the RAMs' power-up fill (without ``SYNTHESIS``) give the same
figures as the ``HC_ASAP7`` build.

.. list-table::
   :header-rows: 1

   * - Thread
     - Blocks delivered
     - Dropped
     - Retired
     - Mispredicts
     - Replays
     - Taken hits
   * - 0
     - 250
     - 5
     - 219
     - 6
     - 31
     - 80
   * - 1
     - 249
     - 7
     - 227
     - 6
     - 33
     - 82
   * - 2
     - 250
     - 7
     - 227
     - 5
     - 33
     - 83
   * - 3
     - 254
     - 15
     - 227
     - 6
     - 33
     - 82

No packet was dropped and 126 blocks were overridden by the tagged
tables, which learn the conditional's period of four.

The netlist of ``make synth`` (276,584 cells, each module mapped on its
own) passes in 2,597 cycles with every figure above, every control output
known in every cycle. The simulation took 759 s and the whole of
``make gates`` 13 minutes 29 seconds on one core of its own.

The netlist before the top level passed zeros for the ignored fields of
a restart failed. The restart of thread 0, presented in cycle 1,038 with
unknown handle, offset, type, compressed flag and taken, left 29 bits of
its history buffer unknown from cycle 1,040, and the restart of thread 1
left 16 unknown from cycle 1,041. The folds of the history were unknown
from cycle 1,060, and the fetch-target payload in cycle 1,070 and
``ft_valid`` from cycle 1,077. The run ended in cycle 1,140 with 85
errors.

Those unknown bits came from X-pessimism of the cell simulation. A flop
that went unknown was followed back from its D input through 355 cells
to flops and ports of hc_ghr. With the inputs that were known in that
cycle fixed at their simulated values, Yosys ``sat`` proved the D input
0 (the cleared bit) for every value of the 44 unknown inputs, which are
the restart offset, type and taken, the checkpoint head and block slots
that hc_ftq passes with the repair, and the push fields of s1 and s3,
which are idle in that cycle. The X arises where nets computed from the
same unknown inputs meet again, first at a NOR2 whose two inputs both
depend on the restart offset and the block slots and are never 0
together. It needs the offset, the checkpoint head and the slot valids
all unknown, and setting any one of them to zero gives a known D input.
The proof was repeated for one bit of thread 1. The flop monitor, cone
extraction and ``sat`` run are not part of the repository, and no make
target repeats them. hc_bpu_top now hands hc_ftq zeros for the handle,
offset and branch fields of a restart, which the block ignores, so no
unknown value reaches that logic.

With idle inputs held at known values, an earlier netlist failed after
the sweep with ``ft_valid`` unknown from cycle 1,049,
because its synthesized tagged write valid did not let a 0 on
``train_valid_u2`` mask the unknown read data of the never-written
snapshot RAM, so the write buffer's count and pointers went unknown. The
registered training valid of u3 (``train_valid_u3``, specification,
section Unknown values after reset) closed that path.

Predictor from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gates`` also simulates the netlist of hc_itp_top that ``make synth``
writes under ``build/syn_itp``, in Icarus with the same cell and macro
models and with nothing initialized. The predictor has a testbench of its
own (``dv/gates/tb_gates_itp.v``), because the BPU's testbench ties the
predictor's ports off. It drives hc_itp_top alone at its ports, so it
checks what the predictor interface and the predictor specification
define there, with expected values worked out from those two documents.
``HC_ITP_NETLIST`` points the script at another netlist of the predictor.

``rst_n`` starts unknown, falls after 1 ns and is held low for ten cycles
with every valid and select low. After the reset the testbench reads the
reset values of the registers, sends one block through lookup,
allocation and training while the initialization sweep runs, polls
``STATUS`` until the sweep has ended, and idles for 64 cycles. It then
makes the directed requests below, one at a time, followed by a burst of
32 blocks. The burst blocks have random start PCs, folds and path
histories and run on all four threads. They are looked up in 32
consecutive cycles, each is allocated in its i3, and they are retired one
per cycle with mispredicted outcomes and then looked up again.

The lookup, allocation, retire, outcome and APB payloads are unknown (every
bit X) in every cycle in which their valid or select is low, and
``apb_pprot`` is unknown always. So is ``itp_oc_target`` when
``itp_oc_misp`` is clear, because the interface defines it only for a
mispredict.

.. list-table::
   :header-rows: 1

   * - Check
     - When
   * - ``itp_ready``, ``itp_hit``, ``apb_pready``, ``apb_pslverr`` and
       ``itp_target`` are known, ``itp_target`` is zero while ``itp_hit``
       is low, ``itp_hit`` and ``apb_pready`` are low until ``itp_ready``
       rises, and ``itp_ready`` is low in reset
     - every cycle from the first clock edge in reset
   * - ``itp_ready`` rises within 16 cycles of ``rst_n``
     - after reset
   * - ``ID`` reads 0x48434954, ``STATUS`` 1, ``CTRL`` 3 and
       ``AGE_PERIOD`` 10, and every read completes without wait state or
       error and with known data
     - after reset, before the sweep ends
   * - A lookup in the sweep does not hit, and the training of its
       allocated handle counts ``NO_RECORD``
     - in the sweep
   * - The sweep ends within 600 reads of ``STATUS`` (1,200 cycles), and
       ``STATUS`` reads zero afterwards
     - after the sweep, at the end
   * - A retire of a handle never allocated since reset counts
       ``NO_RECORD`` and trains nothing (its record RAM word is still
       unknown)
     - after the sweep
   * - A block misses in the empty tables. After a mispredicted outcome
       of its allocated handle, the same lookup hits with the outcome's
       target, and the same lookup on another thread misses
     - directed requests
   * - With ``CTRL.EN`` clear the block does not hit, and a mispredicted
       training of its record changes nothing. With ``EN`` set again it
       hits with the same target
     - directed requests
   * - A read of an undefined address and writes to ``ID`` and ``STATUS``
       complete with ``apb_pslverr`` high, and the read returns zero
     - directed requests
   * - ``IND``, ``MISP`` and ``USED`` of every thread, ``OVERRIDES``,
       ``NO_RECORD`` and ``DROPPED`` (zero) equal the counts of the
       stimulus, ``ALLOCS`` is 1 and ``ALLOC_FAIL`` 0
     - after the directed requests
   * - No burst block hits before its training. After it, every hit gives
       the block's own target, at least half of the blocks hit, and
       ``ALLOCS`` plus ``ALLOC_FAIL`` grew by 32
     - burst
   * - Every payload group above was unknown at a clock edge after reset,
       and none had a known bit at an edge while its valid or select was
       low
     - at the end
   * - The run past cycle 4,000 (watchdog)
     - fails the run

A burst block may miss on its second lookup when a later block of the
burst was allocated in its row, so the test asks for half of them.
``make gates-rtl`` runs this testbench on the RTL as well, with the same
defines as the BPU's. On a copy of the RTL whose lookup valid did not
exclude the initialization sweep, the RTL run failed in cycle 24 with
``itp_hit`` unknown, and later on the hit checks and the counters. No
make target repeats that run.

The test passes on the RTL (``make gates-rtl``) and on the netlist of
``make synth`` of this tree (``make gates``) with the same figures, which
are in the sign-off document, section From unknown state on this tree.
The behavioral build and the build with the RAMs' power-up fill give the
same figures on the RTL.

Netlist beside the RTL
~~~~~~~~~~~~~~~~~~~~~~

The flow's synthesis removes the ``mon_*`` observation points, so the
netlist cannot take the RTL's place in the top-level testbench.
``make gates-top`` instead builds the testbench with the netlist as a
second instance (``u_gates``) next to the RTL (``u_bpu``). Both instances
are connected to the same input wires, so they see exactly the same
stimulus in every cycle. The predictor's netlist is added the same way
(section Predictor netlist beside the RTL). The RTL is checked against the model as in any
other test, and at the sample point of every cycle the netlist's outputs
are compared with the RTL's:

================================================  =================================
Outputs                                           Compared
================================================  =================================
``bpu_ready``, ``ft_valid``, ``apb_pready``,      every cycle
``apb_pslverr``
``ft_tid``, ``ft_handle`` and the rest of the     when ``ft_valid`` is high
fetch-target payload
``apb_prdata``                                    when a read completes
================================================  =================================

The comparison starts in the first cycle with ``rst_n`` low, because
before that the flops of both instances hold their power-up values. The
first difference stops the test with a ``FAIL`` line that names the
cycle, the port and both values.

The script ``syn/gates_top.sh`` takes the netlist that ``make synth``
writes under ``build/syn``, or the file named by ``HC_NETLIST``. Verilator
does not get through the platform's cell models at the size of the top
level, so the netlist is simulated as a cell-function copy. Yosys reads
the flow's WC Liberty files with ``read_liberty -ignore_miss_func``, so
that every cell becomes its logic function, reads the macro models of
``rtl/hc_bpu_macros.f`` as black boxes, flattens the netlist into plain
gates and flops around the macro instances, and writes it out as Verilog
(``build/gates_top/hc_bpu_top.cell_functions.v``). The script then appends
``_netlist`` to the module name, so the copy becomes
``hc_bpu_top_netlist``, and the macro instances run on their models. The
RTL instance is the default behavioral build, without ``HC_ASAP7``. The
testbench code for the second instance sits under the define
``HC_GATES_BPU``, and the comparison under ``HC_GATES_TOP``, which only
this build sets. The bound checkers bind to
the RTL's module names, so they stay on the RTL instance and every one of
them runs. None binds to the netlist.

Before writing the copy, ``opt_expr``, ``opt_merge`` and ``opt_dff`` fold
the set pin of every flop, which the netlist ties high, so that all flops
share one reset net and Verilator gets one asynchronous trigger. These
passes keep the logic function. The clock-gate cells (``ICGx*``) have no
function in the Liberty files and are not read, so a netlist that uses
them fails the conversion. Two one-off checks in Icarus, which no script
or make target repeats, support the conversion. Each of the 192 cells that
Yosys reads agreed with its platform model, with one input toggled per
step, and the copy of the ``hc_ras`` netlist that ``make pnr`` then laid
out at eight entries per thread (23,826 cells) agreed with the same netlist on the platform models over
2,000 cycles of random inputs with reset pulses.

Verilator simulates two states, so every flop and every RAM word of the
netlist starts from a random value, as in the RTL tests. The start from
unknown values is the job of ``make gates`` in Icarus. The build compiles
the generated code at ``-O0`` with two jobs. ``HC_NETLIST=rtl`` puts a
renamed copy of the RTL, built with ``HC_ASAP7``, in the netlist's place.
It must agree with the RTL in every cycle and checks the harness itself
in minutes.

With the BPU's netlist, ``make gates-top`` runs two tests of the
top-level list on the pair.
``four_thread_c`` runs four programs with random mispredicts, replays,
holds and overrides until each thread has retired 2,000 trace lines, so
every thread trains its tables long after the initialization sweep.
``reset_traffic`` asserts ``rst_n`` in the middle of four-thread traffic
and reads ``ID`` in the first cycle after the reset ends.

On the netlist of ``make synth`` (276,584 cells and 137 macros in 46
modules) both tests pass, with every output of the netlist equal to the
RTL's in every cycle. Yosys wrote the flattened cell-function copy, 603,692
gates and flops (307,220 AND, 211,744 OR, 60,395 NOT, 3 AND-NOT and 24,330
flops) around the 137 macro instances. The run had two cores of a machine
that ran the gate-level test and a CI run beside it:

=================  ========  =======  ======  ===========  ===========
Step or test       Seed      Cycles   Result  Run time     Peak memory
=================  ========  =======  ======  ===========  ===========
Yosys copy                                    4 min 28 s   6.0 GB
Build                                         10 min 15 s  3.4 GB
``four_thread_c``  4         24,531   pass    1 min 30 s
``reset_traffic``  11        16,740   pass    1 min 3 s
=================  ========  =======  ======  ===========  ===========

The whole of ``make gates-top`` took 16 minutes 24 seconds. With the
platform's cell models instead, Verilator's front end was still running
after more than an hour, and gcc at ``-O2`` spent over a quarter of an
hour on single files of the copy, which is why the build compiles at
``-O0``.

With the renamed RTL copy in its place (``HC_NETLIST=rtl make gates-top``) both tests passed, with two
build jobs on a loaded machine:

=================  ========  =======  ======  =========  ===========
Test               Seed      Cycles   Result  Run time   Peak memory
=================  ========  =======  ======  =========  ===========
``four_thread_c``  4         24,531   pass    14 s       9 MB
``reset_traffic``  11        16,740   pass    10 s       9 MB
=================  ========  =======  ======  =========  ===========

The build, then compiled at ``-O2``, took 19 minutes 30 seconds and at
most 0.85 GB. To see the
comparison fail, we put in a copy of the RTL that inverts bit 1 of
``ft_next_pc`` on every block whose next PC has bits 6:1 equal to
``0x2a``. ``four_thread_c`` stopped at cycle 1,181 with ``netlist
differs from the RTL on ft_next_pc: RTL 10054, netlist 10056``.
``reset_traffic`` passed on that copy. The same edit, made by hand to the
cell-function copy of the netlist that ``make synth`` gave on the
previous tree, at the output of the
payload RAM macro, stopped ``four_thread_c`` at the same cycle with the
same values. No script repeats either check.

Predictor netlist beside the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/gates_top.sh`` puts the predictor's netlist beside its RTL in the
same way. It takes the netlist that ``make synth`` writes under
``build/syn_itp``, or the file that ``HC_ITP_NETLIST`` names (``rtl`` for
a renamed copy of the predictor's RTL), and makes a cell-function copy of
it as for the BPU. The copy's top becomes ``hc_itp_top_netlist``, and any
other module gets ``_itp_netlist``, so that the two copies never share a
module name. ``HC_GATES`` picks the netlists: ``bpu``, ``itp``, or both,
the default. The testbench code for the predictor's copy sits under
``HC_GATES_ITP``.

The copy (``u_gates_itp``) is connected to the input wires of the RTL
predictor (``u_itp``): the lookups of the RTL BPU with the testbench's
own in the initialization sweep, the allocation, retire and outcome
exports of the RTL BPU, and the predictor's APB. Its outputs drive
nothing. With both netlists built, each copy still gets exactly the
inputs of its own RTL instance, so a difference points at one netlist.
Every output of the copy is compared with the RTL's at the sample point
of every cycle, from the first cycle with ``rst_n`` low: ``itp_ready``,
``itp_hit``, ``itp_target``, ``apb_prdata``, ``apb_pready`` and
``apb_pslverr``. The interface defines ``itp_target`` as zero without a
hit, and the register block drives ``apb_prdata`` to zero outside a
read, so no output is left out in any cycle.

With the predictor's netlist the script runs ``itp_four_a`` (vdispatch,
threaded, callbacks and farcall on four threads, with holds, until each
thread has retired 2,000 trace lines) and ``itp_reset_traffic`` (a reset
in mid-traffic, after which the testbench looks up rows that the
initialization sweep has not cleared yet). With both netlists it runs
these and the BPU's two tests.

Both runs, the predictor's netlist with the BPU's RTL and both netlists
together, passed every test on this tree. Their figures are in the
sign-off document, section Netlists beside the RTL on this tree, with the
runs on renamed RTL copies and on an edited netlist that made the
comparison fail.
