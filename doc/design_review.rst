Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete
case, and the plan was changed before the RTL was written. A second
reading of the plan against the requirements added the findings marked
S1 and S2. The last column names the test or run that covers the case.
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
     - TBD
   * - R2
     - A block reads a table, a training write to that row lands, and the
       block reaches the fetch port five cycles later. A model fed only
       port events applies the write first and predicts differently.
     - High
     - The model gets every grant, allocation and table write in cycle
       order and runs every granted block.
     - TBD
   * - R3
     - Twenty in-flight instances of a loop branch all train from the
       same stale snapshot. Two instances of a missed branch allocate two
       BTB ways, and a two-way hit could OR the targets.
     - High
     - Masked writes of changed fields only, training from the newest
       value of the last eight rows written per table, window way reuse,
       lowest way alone on a multi-hit.
     - TBD
   * - R4
     - A flush at the second conditional slot of a block pushes one
       history bit instead of two, because the checkpoint holds no slot
       data.
     - High
     - The checkpoint holds the start PC and both slots' valid, offset,
       type, compressed flag and direction.
     - TBD
   * - R5
     - A compressed indirect call misses in the BTB, and repair and
       training assume a 4-byte call.
     - High
     - Resolve and flush carry a compressed flag, stored in the flush
       record and the BTB slot.
     - TBD
   * - R6
     - A freed entry keeps a resolved outcome that its next block
       trains on. A branch resolved before a replay in front of it trains
       twice.
     - High
     - Resolved bits and a cut per entry, cleared at allocation and cut
       at flush. Only resolved slots inside the cut train.
     - TBD
   * - R7
     - A restart flush sent in the first cycle after ``rst_n`` rises is
       lost in the synchronized reset, so the thread never starts.
     - High
     - ``bpu_ready`` rises in the first cycle in which the ports accept.
     - TBD
   * - R8
     - With single-port banks, writes to rows that four threads read
       every cycle get almost no cycles, and most packets drop.
     - High
     - Every table is on one-read, one-write macros with bit masks.
     - TBD
   * - R9
     - The aging sweep has no completion bound on single-port banks.
     - Medium
     - Masked writes of one useful column on the write port.
     - Not built yet (tagged tables).
   * - R10
     - The s2 override path is over 3.0 ns at the slow corner.
     - High
     - The override is registered at the end of s2 and acts in s3.
     - Not built yet (tagged tables).
   * - S1
     - Three threads wait for an interrupt that the fourth will send.
       They keep predicting, fill the FTQ to their limits and take every
       entry the fourth frees, so the fourth can never fetch.
     - High
     - Eight entries are reserved for every thread. A thread is granted
       beyond eight only while the free entries still cover the other
       threads' unused reservations.
     - TBD
   * - S2
     - A BTB slot predicts a branch where none exists (program change or
       tag alias). No port can report it, so a replay there loops and
       a redirect past it never trains, and it flushes every time.
     - High
     - A not-a-branch flush kind redirects to the next instruction,
       pushes no history bit and clears the slot when the block retires.
     - TBD
