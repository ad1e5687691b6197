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
grant, each FTQ allocation, each table write and each write-buffer
decision. The top level has these wires for the testbench (hierarchical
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
``rst_sync_n``              1      Internal reset after the synchronizer
==========================  =====  ============================================

Event order
-----------

In each cycle the testbench samples the ports and the observation points
and calls the model in this order: control-register write (an APB write
to ``CTRL`` whose access phase is this cycle), grant, FTQ allocation,
fetch-target transfer, write-buffer decision, BTB and bimodal writes,
resolve, flush, retire, end of cycle. This is the order in which the
specification defines their effects.

Tests
-----

``dv/run_tests.sh`` builds the testbench once with Verilator (the design,
the bound checkers and the model) and runs every test below on a fixed
seed, from random initial state and with assertions on. It prints one line
per test and a final count, and it exits non-zero if any test failed. Logs
are written to ``build/tb/logs``, or under ``$BUILD_DIR`` when that is set.
A single test can be selected with a name pattern, for example
``dv/run_tests.sh four_thread``.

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
       is printed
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
