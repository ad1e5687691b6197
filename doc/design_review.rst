Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete
case, and the plan was changed before the RTL was written. A second
reading of the plan against the requirements added S1 and S2, and a
review of the first specification by a reviewer who had not written it
added S3 to S10. A code review of the design before the tagged tables
added S11 to S13, and a review of the tagged-table specification by a
reviewer who had not written it added S14 to S16. Measurements of
target 2 with the tagged tables added S17 and S18. The plan for the
indirect-target predictor, the BPU's first companion block, was reviewed
the same way by a reviewer who had the requirements, that plan and the
BPU's specification and interface, and I1 to I5 are its findings. The
last column names the test or run that covers the case.
Test names are those of ``dv/run_tests.sh``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Threads hold 63 of the 64 FTQ entries. Three threads are granted
       in consecutive cycles because the pool check ignores blocks in
       flight, so a block reaches s3 with no free entry.
     - High
     - Credit is reserved at grant and counts every thread's blocks in
       s1 to s3. Killed blocks return it.
     - ``pool_full`` (FTQ at 64 entries with holds and slow retire), the ``alloc_takes_free_entry`` and credit checkers
   * - R2
     - A block reads a table, a training write to that row lands, and the
       block reaches the fetch port five cycles later. A model fed only
       port events applies the write first and predicts differently.
     - High
     - The model gets every grant, allocation and table write in cycle
       order and runs every granted block.
     - Every top-level test, bit-exact against the model with the event order; ``four_thread_a`` to ``_c`` with random holds
   * - R3
     - Twenty in-flight instances of a loop branch all train from the
       same stale snapshot. Two instances of a missed branch allocate two
       BTB ways, and a two-way hit could OR the targets.
     - High
     - Masked writes of changed fields only, training from the newest
       value of the last eight rows written per table, window way reuse,
       lowest way alone on a multi-hit.
     - ``btb_miss_loop``, the hc_upd unit tests ``loop`` and ``reuse``, and the model's comparison of every table write
   * - R4
     - A flush at the second conditional slot of a block pushes one
       history bit instead of two, because the checkpoint holds no slot
       data.
     - High
     - The checkpoint holds the start PC and both slots' valid, offset,
       type, compressed flag and direction.
     - ``slot1_flush`` and the hc_ghr unit test (three-bit repairs)
   * - R5
     - A compressed indirect call misses in the BTB, and repair and
       training assume a 4-byte call.
     - High
     - Resolve and flush carry a compressed flag, stored in the flush
       record and the BTB slot.
     - ``rvc_calls`` (``c.jalr`` and ``c.jr`` in ``fnptr`` and ``rvcall``)
   * - R6
     - A freed entry keeps a resolved outcome that its next block
       trains on. A branch resolved before a replay in front of it trains
       twice.
     - High
     - Resolved bits and a cut per entry, cleared at allocation and cut
       at flush. Only resolved slots inside the cut train.
     - ``replay_reuse``
   * - R7
     - A restart flush sent in the first cycle after ``rst_n`` rises is
       lost in the synchronized reset, so the thread never starts.
     - High
     - ``bpu_ready`` rises in the first cycle in which the ports accept.
     - ``reset_traffic``
   * - R8
     - With single-port banks, writes to rows that four threads read
       every cycle get almost no cycles, and most packets drop.
     - High
     - Every table is on one-read, one-write macros with bit masks.
     - ``throughput`` (four threads at 1.00 blocks per cycle, ``DROPPED`` read as 0)
   * - R9
     - The aging sweep has no completion bound on single-port banks.
     - Medium
     - Masked writes of one useful column on the write port, and the
       bounded wait of S9 for a row that s1 keeps reading.
     - ``write_wait_aging`` and ``age_meet`` (sweeps under traffic, a sweep
       meeting an allocation on one row), the sweep-bound assertion of
       ``hc_chk_wait`` in every test
   * - R10
     - The s2 override path is over 3.0 ns at the slow corner.
     - High
     - The override is registered at the end of s2 and acts in s3.
     - ``override_cost`` (two blocks killed per override, the thread
       granted again in the override cycle), and the s2 and s3 path
       groups of ``make synth``
   * - S1
     - Three threads wait for an interrupt that the fourth will send.
       They keep predicting, fill the FTQ to their limits and take every
       entry the fourth frees, so the fourth can never fetch.
     - High
     - Eight entries are reserved for every thread. A thread is granted
       beyond eight only while the free entries still cover the other
       threads' unused reservations.
     - ``pool_full`` (thread 3 never retires while the other three finish)
   * - S2
     - A BTB slot predicts a branch where none exists (program change or
       tag alias). No port can report it, so a replay there loops and
       a redirect past it never trains, and it flushes every time.
     - High
     - A not-a-branch flush kind redirects to the next instruction,
       pushes no history bit and clears the slot when the block retires.
     - ``program_switch`` (two threads switch programs, not-a-branch flushes remove the stale slots)
   * - S3
     - A retire and a restart flush of one thread in one cycle (a trap at
       commit) could train the block or report a stale handle, depending
       on the reading.
     - High
     - The order is resolve, flush, retire, so the retire is a protocol
       error. The backend retires before it restarts.
     - ``restart_retire`` (retires presented with a restart of their
       thread, against the model)
   * - S4
     - A flush at an offset outside the block's kept range moves the cut
       back out and drops the earlier mispredict record.
     - Medium
     - The backend names only offsets inside the kept range. The design
       applies such a flush as written and does not check it.
     - ``outside_cut`` (flushes outside the kept range, against the
       model). The design does not check the range.
   * - S5
     - "Last eight packets" and "the entry after the write" each had two
       readings, so the model and the design could pick different ways.
     - High
     - Eight writes per table, holding the packet's base with the written
       fields replaced.
     - hc_upd unit tests ``loop``, ``reuse`` and ``alloc``, and the model's
       comparison of every table write
   * - S6
     - Whether a dropped allocation advances the LFSR was open.
     - High
     - It advances in u2, dropped or not.
     - hc_upd unit test ``full``
   * - S7
     - Whether a flush with a protocol error kills blocks and blocks the
       thread's next grant was open.
     - Medium
     - It kills nothing and does not block the grant.
     - ``protocol_errors`` with the ``grant_not_in_flush`` checker
   * - S8
     - With ``PRED_EN`` clear, a snapshot without the hit lets training
       allocate a second way for a window the BTB already holds.
     - High
     - The snapshot always records the true lookup.
     - ``pred_en``
   * - S9
     - One thread alone in a loop inside one window reads the same rows
       every cycle, so a buffered write to those rows waits for as long as
       the loop runs and later packets are dropped.
     - Medium
     - After four blocked cycles the arbiter grants nothing in the next
       cycle, so a write waits at most six cycles for reads. This also
       covers the tagged tables and the aging sweep.
     - ``write_wait`` (one thread in a loop inside one window with an
       alternating branch), the wait-bound assertions of ``hc_chk_wait``
       in every test and the ``wbuf`` proof
   * - S10
     - Without a return stack, a return slot never learned a new target.
     - Medium
     - Returns are retargeted like every other type.
     - ``single_calls`` and ``rvc_calls``, bit-exact against the model
   * - S11
     - Five mutants (M002, M005, M006, M008, M027) survived without a
       decision, so ``make mutants`` could not show that their lines are
       tested.
     - Medium
     - Each is proved equivalent by a SymbiYosys harness that states its
       invariant and rejects a refuting change, and an undecided row
       fails the run.
     - ``make mutants``
   * - S12
     - The FTQ proof was a 12-cycle bound at full size, so it never
       filled the queue or wrapped a ring.
     - Medium
     - hc_ftq takes its sizes as parameters, and the proof runs at eight
       entries with two and with four threads by k-induction.
     - ``make formal`` (``ftq``)
   * - S13
     - The hc_ftq and hc_upd unit testbenches took their expected values
       from models written by the designers of those units.
     - Medium
     - The two testbenches were rewritten by a verifier who had not read
       those RTL bodies. hc_upd takes its expected values from the
       reference model's training rules through DPI-C and a cycle model
       written from the specification, hc_ftq from a queue model written
       from the specification.
     - ``dv/unit/upd/run.sh`` and ``dv/unit/ftq/run.sh``. The rewritten
       hc_upd testbench found two differences (an aging compare on a
       retire without conditional branches, and a blocked-cycle rule the
       specification left open), both fixed.
   * - S14
     - The aging sweep clears a useful bit in a row while a packet for
       that row waits in the buffer, or a block that read the row before
       the sweep retires later. The packet's useful write, or the block's
       training from its snapshot, sets the bit again, and the recent-row
       record can differ from the RAM.
     - Medium
     - None. The specification states the outcome and
       the model follows it, so the design and the model agree. Useful
       bits only steer replacement, and the next sweep clears the bit.
     - Every test with aging runs bit-exact against the model.
       ``age_meet`` makes the sweep meet allocations on one row.
   * - S15
     - One thread reads the sweep's row of a table in every s1, and every
       oldest packet writes the same table. After each empty grant cycle
       the buffer wins the read-free cycle, so the sweep row waits for as
       long as such packets keep coming.
     - Medium
     - Each tagged table has a priority bit between the buffer and the
       sweep, which flips whenever both can write, so neither side loses
       two meetings in a row. A tagged write of the oldest packet and a
       sweep row each wait at most twelve cycles, and a sweep ends within
       12,288 cycles.
     - ``sweep_wait`` (one thread in a one-window loop with back-to-back
       sweeps), the bounds of ``hc_chk_wait`` in every test, and the model
       and the hc_upd unit model, which check the winner of every meeting,
       and the ``wbuf`` proof of both bounds for any sweep requests.
   * - S16
     - An empty grant cycle breaks the four-cycle starvation bound and
       delays the regrant of an override that acts in it.
     - Low
     - The specification gives the bound as four cycles in which a grant
       is possible, five in all, and says that such an override costs
       more than two cycles.
     - The ``arb`` proof (bound over grant opportunities) and
       ``override_cost``, which counts regrants delayed by an empty cycle
       apart
   * - S17
     - The loop window at 0x10160 of ``ackermann`` holds four
       conditionals in two slots. Replacing the slot with the larger
       offset evicts the loop's own back edge (0x10172), and its next
       iteration is predicted two cycles after the flush, before the
       retired re-insertion reaches the BTB, so it misses again (490
       repeated misses in 20,000 records, target 2 missed at 1.145).
     - Medium
     - A slot insertion keeps a window loop, a conditional that branches
       back into its own window with no always-taken branch in the loop
       body, and replaces the other slot (specification, BTB update).
     - ``mpki_ackermann`` (ratio 1.063), ``mpki_strsearch`` (the loop-body
       exclusion), the model self-test
   * - S18
     - A new provider that was right is overruled by the use-alternate
       counter, and the slot allocates above it. On ``period10`` the
       allocations climb past T2 to T3, which then holds the loop exit,
       and T2 provides 4 slots.
     - Low
     - No allocation is attempted when the snapshot marks the provider as
       new and its direction equals the outcome, the usual TAGE rule
       (specification, Training of the tagged tables).
     - ``provider_t2`` (T2 provides 789 slots), the hc_upd_tage unit test
       ``exception``, the model self-test ``tage_new_provider``
   * - I1
     - Reset of one block alone. The predictor's reset is asserted 0.2 ns
       before a clock edge while the BPU's s3 block takes an indirect
       override. Its hit flop clears within the cycle, so some BPU flops
       take the override and others do not (the s1 and s2 blocks survive
       and the payload names the BTB target). A reset of the BPU alone
       likewise drops the allocation and outcome valids into the
       predictor's buffer within the cycle.
     - High (corrupt FTQ chain, folds and buffer)
     - The two blocks form one clock and reset domain and share ``rst_n``.
       A reset of one of them alone is outside the interface, and the
       specification says so with the reason.
     - ``itp_reset_traffic`` (``rst_n`` asserted 0.15 ns before the edge of
       a cycle with an indirect override, with blocks of the overridden
       thread in flight, then a lookup in the first grantable cycle),
       bit-exact with the model
   * - I2
     - Training starves on a hot row. One thread loops in one window that
       ends in ``jalr x0``, so every s1 reads the same predictor rows, and
       a buffer that never writes a row read in the same cycle waits for
       ever. The BPU's empty grant cycle does not count the predictor.
     - High (liveness, dropped training)
     - A write to the row read in the same cycle goes ahead and i2 takes
       the written entry in place of the RAM data. Writes never wait for
       reads. The aging sweep shares each write port through a priority
       bit, so a buffered write waits one cycle at most.
     - ``itp_hot_loop`` (305 buffered writes to the row read in the same
       cycle, ``DROPPED`` 0), the testbench's output check with the
       written entry, and the buffer bound of ``hc_chk_itp_writes``
   * - I3
     - Entries from before reset pass the end of the sweep. A block read in
       the last two sweep cycles reaches s3 once hits are enabled and
       provides a stale target, and one reads a row in the cycle it is
       swept.
     - High (wrong prediction, model mismatch)
     - Each lookup carries a valid bit from i1. A lookup read before the
       sweep's last write gives no hit and an invalid record.
     - ``itp_reset_traffic``: during the initialization sweep after a reset
       in mid-traffic, the testbench drives a lookup into the predictor in
       every cycle whose row still holds an entry that hits (512 of them,
       one in the last two sweep cycles), and none may hit. Then the first
       grant comes in the first cycle after the BPU's sweep, with a valid
       lookup in the next cycle. The ``mon_lookup_valid`` check of every
       test
   * - I4
     - Far indirect targets never reach the predictor. An indirect call
       whose target is 8 MB away cannot be stored in the BTB, so no slot is
       written, the block never ends at an indirect slot and the
       predictor's target is never used.
     - High (the predictor is useless for far calls)
     - Region-delta code 10 marks an indirect slot whose target is out of
       reach. The BTB keeps it, s1 ends the block with the next window as
       its next PC, and s3 takes the predictor's target on a hit.
     - ``itp_far`` (907 far slot blocks with a hit, 50 without) and
       ``itp_far_off`` (1,928 without, every far jump mispredicted),
       ``single_farcall``, ``itp_mpki_farcall`` and ``high_address_far``
   * - I5
     - Swept entries hit for thread 0. After the sweep an entry holds tag 0,
       thread 0 and target 0, so a thread-0 lookup whose tag hashes to 0
       provides address 0.
     - Low (certain mispredict, bias against thread 0)
     - An entry whose target is zero never hits.
     - ``itp_zero_tag`` (1,555 thread-0 lookups whose zero tag meets a
       swept entry, no hit), bit-exact with the model and the testbench's
       own output check
