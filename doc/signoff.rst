Hogchoker-BPU sign-off
======================

Hogchoker-BPU is signed off on ASAP7 at one 333 MHz clock (3,000 ps) with
the OpenROAD flow scripts. We synthesize and time the full-size design,
simulate its netlist from unknown state and beside the RTL, and place and
route every unit on its own, because the top level is too large to lay out
on our machine. Sign-off runs outside CI and takes hours. The figures on
this page were measured on the RTL of release 1.0 unless a paragraph names
an earlier tree.

One RTL edit came after these runs. The width of the ``thread_entries``
port of hc_arb is now written from the thread count and the FTQ count
width (``HC_THREAD_ENTRIES_W``) instead of as a literal. Yosys elaborates
the top level, in the default and in the ``HC_ASAP7`` build, to the same
netlist text before and after that edit, which we compared once by hand.
No make target repeats that comparison, and the sign-off runs were not
repeated.

Make targets
------------

Every sign-off target finds the flow scripts through ``$FLOW_HOME``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it does
   * - ``make synth``
     - Synthesis of the full-size design, and slow-corner timing before
       placement. It fails on negative setup slack.
   * - ``make gates``
     - The netlists of ``make synth`` from unknown state in Icarus, the
       BPU with traffic on all four threads and the predictor with a few
       requests on each port, both with unknown values on idle inputs
       (``GATES_TOPS`` picks the tops, ``HC_NETLIST`` and
       ``HC_ITP_NETLIST`` name other netlists)
   * - ``make gates-top``
     - Top-level tests with the netlists of ``make synth`` beside their
       RTL in Verilator, every output compared in every cycle
       (``HC_GATES`` picks the BPU's netlist, the predictor's or both,
       ``HC_NETLIST`` and ``HC_ITP_NETLIST`` name other netlists)
   * - ``make pnr``
     - ``make gates``, then place and route of every unit (``HC_UNITS``
       picks a subset, ``NUM_CORES`` sets the threads of each step)

The flow's own make rules follow only the RTL files and the clock period.
Each sign-off script therefore keeps a stamp in its work folder
(``syn/work_folder.sh``) of the configuration, the SDC, the file list, the
include files, the flow scripts, the platform files and the tool versions,
and clears the folder when the stamp differs. A changed setting never
reuses an old netlist or layout.

Synthesis
---------

``make synth`` synthesizes the full-size design and times it at the slow
corner with an ideal clock and ideal wires. On the RTL of release 1.0 it
gave the figures below, and section This tree gives the figures after the
indirect-target predictor was added.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Standard cells
     - 276,584, and 47,942 buffers added by the flow's gain buffering
       before timing
   * - Macros
     - 137 (124 fakeregfile_128x64, 13 fakeregfile_64x64)
   * - Area
     - 71,479 um² (33,605 standard cells, 37,874 macros)
   * - Worst setup slack at 3.0 ns
     - +964.3 ps (u2 training, from the write-buffer count to the u3
       tagged valid), total negative slack 0
   * - s1 to s0 loop, and the s1 BTB write enable
     - +1,572.1 and +1,223.0 ps
   * - s1 TAGE hash to tagged RAM address
     - +1,815.6 ps
   * - s2 TAGE compare and final block
     - +1,807.9 ps
   * - s3 override kill
     - +2,644.9 ps
   * - s3 override restore of history, folds and return stack
     - +1,794.8 ps
   * - s3 override into the arbiter PC
     - +1,357.6 ps
   * - Flush refold
     - +2,387.4 ps
   * - s1 fold update and outgoing bits
     - +1,534.8 and +1,814.4 ps
   * - u2 tagged training and other training
     - +964.3 and +964.3 ps
   * - Write-buffer row compares, FTQ flush and free, registers
     - +1,014.7, +1,553.9 and +1,186.4 ps
   * - Run time
     - 34 min 10 s (27 min 5 s of it in Yosys, at 1.2 GB)

No path has negative slack, so no RTL change or timing exception was
needed. These figures have no wire delay and an ideal clock, so they are
not sign-off figures in themselves. The routed figures of section Place
and route are. The run had three cores of a machine that ran a unit layout
and test builds beside it.

This tree
~~~~~~~~~

On this tree ``make synth`` synthesizes two tops at full size, one after
the other. The BPU (hc_bpu_top) is built from ``syn/config.mk`` and
``syn/constraints.sdc`` in ``build/syn``. The indirect-target predictor
(hc_itp_top) is built from ``syn/itp.mk``, which includes
``syn/config.mk`` with its own top and file list, and from
``syn/itp.sdc``, in ``build/syn_itp``. ``SYNTH_TOPS`` picks one of them,
for example ``make synth SYNTH_TOPS=hc_itp_top``. Each design has its own
list of path groups in ``syn/check_report.py``, and a report that lacks
one of them fails like negative slack.

BPU with the predictor port group:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Standard cells
     - 274,597, and 47,438 buffers added by the flow's gain buffering before timing
   * - Macros
     - 137 (124 fakeregfile_128x64, 13 fakeregfile_64x64)
   * - Area
     - 71,253 um² (33,379 standard cells, 37,874 macros)
   * - Worst setup slack at 3.0 ns
     - +510.9 ps (the u3 outcome flop to ``itp_oc_ind``, against the predictor's 2,400 ps), total negative slack 0
   * - s1 to s0 loop, and the s1 BTB write enable
     - +1,625.8 and +1,331.0 ps
   * - s1 TAGE hash to tagged RAM address
     - +1,851.3 ps
   * - s2 TAGE compare and final block
     - +1,779.6 ps
   * - s3 override kill
     - +2,625.9 ps
   * - s3 override restore of history, folds and return stack
     - +1,737.9 ps
   * - s3 override into the arbiter PC
     - +1,270.0 ps
   * - Flush refold
     - +2,418.9 ps
   * - s1 fold update and outgoing bits
     - +1,584.7 and +1,875.1 ps
   * - u2 tagged training and other training
     - +988.5 and +877.3 ps
   * - Write-buffer row compares, FTQ flush and free, registers
     - +977.5, +1,512.3 and +1,186.4 ps
   * - s1 lookup export to ``itp_lk_*``
     - +647.1 ps
   * - ``itp_target`` to the s3 override kill, restore and next PC
     - +2,131.4, +1,243.4 and +1,499.1 ps
   * - ``itp_hit`` to the FTQ payload write
     - +2,146.3 ps
   * - Allocation, retire and outcome exports
     - +972.6 ps (``itp_target`` through the s3 compare to ``itp_al_ovr``), +849.9 and +510.9 ps
   * - Run time
     - 37 min 44 s (30 min 47 s of it in Yosys, at 1.2 GB, and 2.2 GB at the most in timing)

Indirect-target predictor:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Standard cells
     - 41,371, and 6,330 buffers added by the gain buffering
   * - Macros
     - 25 (20 fakeregfile_128x64 for the five tables, 5 fakeregfile_64x64 for the records)
   * - Area
     - 12,252 um² (5,464 standard cells, 6,788 macros)
   * - Worst setup slack at 3.0 ns
     - +506.6 ps (the i3 flop to ``itp_hit``, against the BPU's 2,400 ps), total negative slack 0
   * - i1 lookup hash to the table RAM read address
     - +1,179.2 ps
   * - i1 same-row bypass compare
     - +975.5 ps
   * - i2 RAM data, tag compare, provider and alternate to the i3 flops
     - +1,902.0 ps
   * - i3 flops to ``itp_hit`` and ``itp_target``
     - +506.6 ps
   * - Allocation and retire inputs
     - +552.3 and +783.4 ps
   * - Record RAM to the t3 record
     - +2,723.1 ps
   * - t3 training to the packet, recent-write records and LFSR
     - +1,384.5 ps
   * - Write buffer, sweeps and port sharing to the table write pins
     - +2,286.2 ps
   * - Registers
     - +552.3 ps
   * - Run time
     - 4 min 13 s (2 min 45 s of it in Yosys), 0.5 GB at the most

No path has negative slack in either design, so no RTL change or timing
exception was needed. Both runs had four threads (``NUM_CORES=4``) on a
machine that ran test builds beside them, one run at a time. The three
BPU export groups come from a second timing run, 8 min 43 s long, on the
same netlist.

The predictor's closest path inside its own logic is the allocation
input ``itp_al_ind`` into a 64-bit ``USED`` counter, whose increment
enters the counter's adder as its carry-in. It leaves 552 ps of the
predictor's 1,200 ps.

Predictor port budgets
~~~~~~~~~~~~~~~~~~~~~~

Every path between the BPU and the predictor starts at a flop of one
block and ends at a flop or RAM pin of the other within one 3,000 ps
cycle. Each SDC gives the other block's share as the delay on its own
ports, so the two shares of every path add up to the cycle. For example,
the BPU has 1,500 ps for the lookup, which is the input delay of
``itp_lk_*`` in ``syn/itp.sdc``, and the predictor has the other
1,500 ps, which is the output delay of the same ports in
``syn/constraints.sdc``. The minimum delays stay at 50 ps on both sides.

.. list-table::
   :header-rows: 1
   :widths: 15 55 15 15

   * - Ports
     - Path
     - BPU
     - Predictor
   * - ``itp_lk_*``
     - s1 flops and thread multiplexer, then the i1 hashes, RAM read addresses and bypass compares
     - 1,500 ps
     - 1,500 ps
   * - ``itp_hit``, ``itp_target``
     - i3 flops, then the s3 target compare, override kill, restore and next PC
     - 2,400 ps
     - 600 ps
   * - ``itp_al_*``
     - s3 and the FTQ's first-free search, then the record RAM write, valid bits and counters
     - 1,800 ps
     - 1,200 ps
   * - ``itp_rt_*``
     - the FTQ's u1 retire check, then the record RAM read and valid bits
     - 1,800 ps
     - 1,200 ps
   * - ``itp_oc_*``
     - u3 flops, then the t3 training
     - 600 ps
     - 2,400 ps

``itp_al_target`` and ``itp_al_ovr`` also depend on ``itp_hit`` and
``itp_target`` of the same cycle, through the s3 target mux and compare.
That path crosses the port twice and has three shares: 600 ps in the
predictor up to its output, 1,200 ps in the BPU and 1,200 ps in the
predictor after its allocation input.

Hierarchical mapping
~~~~~~~~~~~~~~~~~~~~

The flow maps each large module on its own (``SYNTH_HIERARCHICAL = 1`` in
``syn/config.mk``). Over the flattened design, ABC took nearly all of a
three-hour run. Both settings were synthesized by the flow of
``make synth`` on the RTL of the previous tree, which lacks the registered
training valid of this one. The flattened run used that tree's
``syn/config.mk``, which did not set ``SYNTH_HIERARCHICAL`` yet. It now
needs ``SYNTH_HIERARCHICAL = 0`` edited into ``syn/config.mk`` by hand, so
no make target repeats it. The logs of both runs are not kept.

=======================  ==============  =============  ==========  ===================  ===========
Setting                  Standard cells  Buffers added  Area (um²)  Worst setup slack    Run time
=======================  ==============  =============  ==========  ===================  ===========
Flattened                248,858         41,128         68,101      +966 ps              about 3 h
Each module on its own   275,783         48,016         71,456      +923.4 ps            1 h 36 min
=======================  ==============  =============  ==========  ===================  ===========

Both runs shared the machine with other jobs. Mapping each module on its
own gives 11% more cells and 5% more area, which we did not trace to its
causes, and keeps the worst slack positive, so we kept it. The cell counts
are taken before the gain buffering, which the flow adds to the nets that
Yosys leaves unbuffered (resets and the shared RAM address, data and mask
nets).

Gate-level tests
----------------

Both gate-level targets take the netlists that ``make synth`` writes, the
BPU's in ``build/syn`` and the predictor's in ``build/syn_itp``. The
testbenches and every check they make are described in the verification
plan, section Gate-level tests. Until this tree both targets covered the
BPU only, and the subsections below name the runs of the predictor.

From unknown state
~~~~~~~~~~~~~~~~~~

``make gates`` simulates the netlist in Icarus with the platform's ASAP7
cell models (``*RVT*.v`` and ``empty.v`` from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and the macro models of
``rtl/hc_bpu_macros.f``. Nothing is initialized, so every flop and every
RAM word starts unknown. The testbench (``dv/gates/tb_gates.v``) holds
``rst_n`` low with every valid and select low, reads ``ID``, polls
``STATUS`` until the initialization sweep has ended, then restarts all
four threads and runs 1,500 cycles of traffic on a small looping program,
with fetch backpressure and holds, mispredicts, replays, and resolves and
retires in order, so the tables are trained. It checks in every cycle that
the control outputs ``bpu_ready``, ``ft_valid``, ``apb_pready`` and
``apb_pslverr`` are known, and on every transferred block that the payload
is known and the start PC is the expected one. At the end it reads the
retired and mispredict counters, ``PROTO_ERR`` and ``STATUS``. On this
tree it also checks the predictor port group, whose ``itp_hit`` and
``itp_target`` it holds low (section From unknown state on this tree).

During traffic, every input in the table below is unknown (every bit X) in
each cycle that its row names, in which the interface specification lets
the block ignore it. Known values are driven only while the valid or
select is high. The resolve, flush and retire valids are held low, not
unknown, until ``bpu_ready`` rises, although the interface ignores them
until then.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Inputs
     - Unknown while
   * - ``rs_tid``, ``rs_handle``, ``rs_offset``, ``rs_type``, ``rs_rvc``,
       ``rs_taken``, ``rs_target``
     - ``rs_valid`` is low
   * - ``fl_tid``, ``fl_kind``, ``fl_pc``
     - ``fl_valid`` is low
   * - ``rs_type``, ``rs_rvc``, ``rs_target``
     - always, because the block ignores them
   * - ``fl_handle``, ``fl_offset``, ``fl_type``, ``fl_rvc``, ``fl_taken``
     - ``fl_valid`` is low, or the flush is a restart
   * - ``fl_type``, ``fl_rvc``, ``fl_taken``
     - the flush is a replay or not a branch
   * - ``rt_tid``, ``rt_handle``, ``rt_count``
     - ``rt_valid`` is low
   * - ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata``, ``apb_pstrb``
     - ``apb_psel`` is low
   * - ``apb_pprot``
     - always, because the interface ignores it

The test counts the clock edges during traffic at which each group of the
table was unknown, and fails if one group never was or if any of the four
restarts carried known fields. It also fails if a group had a known bit at
any clock edge during traffic that its row names.

``make gates-rtl`` runs the same testbench on the RTL in Icarus,
four-state, with the macro models and with ``HC_ASAP7`` and ``SYNTHESIS``
defined. It is part of ``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Phase
     - RTL, ``make gates-rtl``
     - Netlist of ``make synth``, ``make gates``
   * - Reset
     - ``bpu_ready`` high 3 cycles after ``rst_n``, every control output
       known
     - the same
   * - ``ID`` read, sweep polled through ``STATUS``
     - ``ID`` correct, sweep ended by cycle 1,037
     - the same
   * - 1,500 cycles of traffic after the four restarts
     - every check passed, every control output known in every cycle
     - the same
   * - Blocks delivered, dropped and retired per thread
     - 250, 249, 250 and 254 delivered, 5 to 15 dropped by flushes, 219
       to 227 retired
     - the same
   * - Counters at the end
     - retired instructions and conditional mispredicts as executed,
       ``PROTO_ERR`` and ``STATUS`` zero, no training packet dropped, 126
       overrides
     - the same
   * - Unknown inputs during traffic, clock edges
     - 1,094 idle resolve, 1,355 idle flush, 4 restart, 612 idle retire,
       1,468 idle APB, 418 resolve and 130 replay or not-a-branch flush
       fields
     - the same
   * - Result
     - pass in 2,597 cycles
     - pass in 2,597 cycles
   * - Run time
     - 25 s for the whole target
     - 759 s of simulation, 13 min 29 s for the whole target

The netlist run had one core of its own.

On a copy of the RTL whose hc_ftq retire one-hot is the retire bit shifted
by the retire handle, without the mask by the retire (the shift that the
specification, section Unknown values after reset, rules out),
``make gates-rtl`` fails from cycle 1,047 on the start PC check and with
``ft_valid`` unknown from cycle 1,060, while the testbench that held idle
inputs at their last values passes on the same copy. No make target
repeats this run.

The netlist that ``make synth`` gave before the top level passed zeros
for the ignored fields of a restart failed this test. The restart of
thread 0, with its handle, offset, type, compressed flag and taken
unknown, left 29 bits of the thread's history buffer unknown two cycles
later, and the unknown bits reached ``ft_valid`` about 40 cycles after
that. This was X-pessimism of the cell simulation, not a path from an
ignored input into the state. A one-off Yosys ``sat`` run on the 355
cells in front of one of those flops, with the known inputs of that cycle
fixed, proved its D input 0 (the cleared value) for every value of the 44
unknown inputs. hc_bpu_top now hands hc_ftq zeros for the handle, offset
and branch fields of a restart. No make target repeats the ``sat`` run.

An earlier netlist failed this test after the sweep, even with the idle
inputs held known, because unknown read data of the
never-written snapshot RAM reached the write buffer's control state
through gates that did not mask it. The training valid of u3 now has a
reset flop of its own (``train_valid_u3``), which gates the u3 packet and
every push, and the use-alternate counters and the allocation LFSR take
their change at the end of u3 under the same flop (specification, section
Unknown values after reset).

Only ``make gates`` and ``make gates-rtl`` drive unknown values on the
inputs that the block ignores, and they do it on one small program and
1,500 cycles of traffic. The top-level tests run in Verilator, which
simulates two states. The netlist passes because hc_bpu_top hands hc_ftq
zeros for the ignored fields of a restart. Without them, the cell
simulation made history bits unknown through gates whose other inputs
drop the unknown value, as above, and other such places may exist that
this traffic does not reach.

From unknown state on this tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On this tree ``make gates`` tests two netlists, the predictor's first and
then the BPU's, and fails if either test fails or either netlist is
missing. ``GATES_TOPS`` picks one of them, for example
``make gates GATES_TOPS=hc_itp_top``. For the predictor,
``syn/gates.sh`` runs the flow's synthesis of hc_itp_top from
``syn/itp.mk`` in ``build/syn_itp``, as ``make synth`` does, and simulates
the netlist in Icarus with the same cell models and the macro models of
``rtl/hc_bpu_macros.f``, so its 20 table macros and 5 record macros start
unknown like every flop. The predictor has a testbench of its own
(``dv/gates/tb_gates_itp.v``). It holds ``rst_n`` low for ten cycles,
reads the registers and looks up, allocates and trains one block during
the initialization sweep, then makes a few directed requests on every
port and a burst of 32 blocks on four threads, with every payload
unknown while its valid or select is low. It checks in every cycle from
the first clock edge in reset that ``itp_ready``, ``itp_hit``,
``apb_pready``, ``apb_pslverr`` and ``itp_target`` are known, and it
checks the predictions, register reads and counters against values
worked out from the predictor's interface and specification.
``make gates-rtl`` runs the same testbench on the RTL, after the BPU's.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Phase
     - RTL, ``make gates-rtl``
     - Netlist of ``make synth``, ``make gates``
   * - Reset
     - ``itp_ready`` high 3 cycles after ``rst_n``, every control output
       and ``itp_target`` known from the first edge in reset
     - the same
   * - Initialization sweep
     - register reset values correct, no hit and ``NO_RECORD`` for the
       block looked up in the sweep, sweep ended by cycle 525
     - the same
   * - Directed requests
     - miss, allocation and hit with the trained target, no hit for
       another thread or with ``CTRL.EN`` clear, three error responses,
       every counter as counted
     - the same
   * - Burst of 32 blocks
     - all 32 hit with their own targets after training, ``ALLOCS`` 33
       and ``ALLOC_FAIL`` 0 at the end, nothing dropped
     - the same
   * - Unknown inputs, clock edges
     - 894 idle lookup, 928 idle allocation, 927 idle retire, 927 idle
       outcome and 376 idle APB
     - the same
   * - Result
     - pass in 974 cycles, every control output known in every cycle
     - pass in 974 cycles, every control output known in every cycle
   * - Run time
     - 2 s of simulation, 53 s for the whole target with the BPU's test
     - 46 s of simulation, 56 s for the predictor's part of the target

On this tree the BPU's testbench also checks the predictor port group.
The valids ``itp_lk_valid``, ``itp_al_valid``, ``itp_rt_valid`` and
``itp_oc_valid`` are known in every cycle after reset, ``itp_oc_ind``,
``itp_oc_misp`` and ``itp_oc_target`` are known in every cycle and zero
while ``itp_oc_valid`` is low, and ``itp_al_ind`` and ``itp_al_ovr`` are
known whenever ``itp_al_valid`` is high. The test fails if no lookup,
allocation, retire or outcome appeared on the port during traffic. An
unknown value forced on ``itp_rt_valid``, ``itp_oc_target`` or
``itp_al_ovr`` for 100 cycles of a ``make gates-rtl`` build fails the
matching check. No make target repeats those forced runs.

The BPU's netlist of this tree (274,597 cells and 137 macros, section
Synthesis) passes these checks in ``make gates`` with every figure of the
table in section From unknown state, in 2,597 cycles, and so does the RTL
in ``make gates-rtl``. Both saw 1,479 lookups, 1,360 allocations and 900
retires and outcomes on the predictor port during traffic, with every
port group output known where the checks above require it. The netlist
was synthesized by ``make synth`` just before, so ``make gates
GATES_TOPS=hc_bpu_top`` found it up to date and took 348 s, 324 s of it
in simulation, on an otherwise quiet machine.

Both netlists were synthesized by the flow's synth step with the commands
of ``syn/gates.sh`` just before, so the run of ``make gates`` found them
up to date and took 20 min 3 s in all. The synthesis took 4 min 16 s at
0.44 GB for the predictor, with the same cell count as in section
Synthesis, and 40 min 11 s at 1.2 GB for the BPU. Every run shared the
machine with one or two layouts, and the run of ``make gates`` also with
the ``make gates-top`` run with both netlists below.

Netlist beside the RTL
~~~~~~~~~~~~~~~~~~~~~~

``make gates-top`` builds the top-level testbench in Verilator with the
netlist as a second instance beside the RTL. Both get the same inputs in
every cycle, the RTL is checked against the model as in every test, and
every output of the netlist is compared with the RTL's in every cycle
(control outputs always, the fetch-target payload while ``ft_valid`` is
high, ``apb_prdata`` when a read completes). It runs ``four_thread_c``
(four programs with mispredicts, replays, holds and overrides, 2,000
retired trace lines per thread) and ``reset_traffic`` (a reset in
mid-traffic). Every bound checker stays on the RTL instance, and none
binds to the netlist. Verilator simulates two states, so the netlist's
flops and RAM words start from random values, as in the RTL tests.

The simulated netlist is a cell-function copy. Verilator's front end did
not get through the platform's cell models at 276,000 instances, so
``syn/gates_top.sh`` has Yosys read the flow's WC Liberty files with
``read_liberty -ignore_miss_func``, which turns every cell into its logic
function, read the netlist with the RAM macros as black boxes, flatten it
and write it out as plain gates and flops (603,692 of them). The macros
run on the models of ``rtl/hc_bpu_macros.f``, as in every other build.

On the netlist of ``make synth`` both tests pass with every netlist output
equal to the RTL's in every cycle:

==========================  =======  ======  ===========  ===========
Step or test                Cycles   Result  Run time     Peak memory
==========================  =======  ======  ===========  ===========
Yosys cell-function copy                     4 min 28 s   6.0 GB
Verilator build at -O0                       10 min 15 s  3.4 GB
``four_thread_c``, seed 4   24,531   pass    1 min 30 s
``reset_traffic``, seed 11  16,740   pass    1 min 3 s
==========================  =======  ======  ===========  ===========

The whole target took 16 min 24 s on two cores of its own.

With a renamed copy of the RTL in the netlist's place
(``HC_NETLIST=rtl make gates-top``), which checks the harness itself, both
tests pass. To see the comparison fail on a real netlist, we edited a copy
of the cell-function netlist of the previous tree by hand so that bit 1 of
``ft_next_pc`` is inverted on every block whose next PC has bits 6:1 equal
to 0x2a, and ran ``four_thread_c`` on it with the same build settings. It
stopped at the first such block, in cycle 1,181 (RTL 0x10054, netlist
0x10056). No make target repeats that check.

Netlists beside the RTL on this tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On this tree ``make gates-top`` can put the predictor's netlist beside its
RTL too. ``HC_GATES`` picks the netlists: ``bpu``, ``itp``, or both, the
default. The runs above had the BPU's netlist alone, which is now
``HC_GATES=bpu``. The predictor's netlist becomes a cell-function copy in
the same way (``hc_itp_top_netlist``, the 25 macros on their models) and
is fed the inputs of the RTL predictor in every cycle. Each netlist gets
the inputs of its own RTL instance, also when both are built, so a
difference points at one of them. Every output of the predictor's copy
(``itp_ready``, ``itp_hit``, ``itp_target``, ``apb_prdata``,
``apb_pready`` and ``apb_pslverr``) is compared with the RTL's in every
cycle from the first cycle with ``rst_n`` low. With the predictor's
netlist the script runs ``itp_four_a`` (four indirect-branch programs on
four threads with holds) and ``itp_reset_traffic`` (a reset in
mid-traffic), and with the BPU's the two tests above.

We ran the predictor's netlist with the BPU's RTL first
(``HC_GATES=itp make gates-top``), which needs less than 1 GB beside a
running layout. The BPU's copy and build take about 6 GB and 4 GB, so we run
both netlists together only when more than 10 GB is available. When the
BPU's netlist was ready, ``free -g`` showed 20 GB available, and we ran
them (``make gates-top``). The least memory available on the machine,
sampled every 10 s during that run, was 12.4 GB. Every test passed, with
every output of each netlist equal to its RTL's in every cycle:

.. list-table::
   :header-rows: 1
   :widths: 32 12 10 10 18 18

   * - Step or test
     - Seed
     - Cycles
     - Result
     - Predictor's netlist
     - Both netlists
   * - Yosys copy of the BPU
     -
     -
     -
     -
     - 5 min 47 s, 5.9 GB
   * - Yosys copy of the predictor
     -
     -
     -
     - 40 s, 0.93 GB
     - 37 s, 0.93 GB
   * - Verilator build at -O0
     -
     -
     -
     - 4 min 46 s, 0.59 GB
     - 15 min 38 s, 3.7 GB
   * - ``four_thread_c``
     - 4
     - 24,636
     - pass
     -
     - 2 min 54 s
   * - ``reset_traffic``
     - 11
     - 16,762
     - pass
     -
     - 1 min 59 s
   * - ``itp_four_a``
     - 90
     - 26,109
     - pass
     - 1 min 40 s
     - 3 min 9 s
   * - ``itp_reset_traffic``
     - 95
     - 14,249
     - pass
     - 56 s
     - 1 min 43 s
   * - Whole target
     -
     -
     -
     - 7 min 40 s
     - 27 min 38 s

Both runs found the netlists up to date and had two build jobs on a
machine that ran one or two layouts beside them, and the run with both
netlists also ``make gates``. The predictor's copy has 78,250 cells (36,999 AND,
24,745 OR, 10,821 NOT, 3 AND-NOT, 5,657 flops and the 25 macros), and the
BPU's 585,583 (24,380 of them flops, and the 137 macros).

With renamed copies of the RTL in the netlists' places
(``HC_NETLIST=rtl HC_ITP_NETLIST=rtl``) all four tests pass, and so do
the predictor's two with ``HC_GATES=itp``. To see the predictor's
comparison fail, we edited a copy of its flow netlist so that bit 1 of
``itp_target`` is inverted whenever bits 3:2 of the target are both set,
and ran ``HC_GATES=itp`` with ``HC_ITP_NETLIST`` naming it.
``itp_four_a`` stopped in cycle 2,064 (``itp_target`` 0x805e in the RTL,
0x805f in the netlist). ``itp_reset_traffic`` passed, so none of its
predicted targets has both bits set. An earlier edit that inverted the
bit only for targets with bits 7:2 equal to 0x2a passed both tests. No
make target repeats these checks.

Place and route
---------------

The top level synthesizes to about 276,000 cells and 137 macros, far more
than a layout on our machine can hold in 24 GB, so ``make pnr`` lays out
the units one at a time. Every unit is built from one configuration,
``syn/pnr.mk`` with the unit named by ``HC_UNIT``, and one SDC,
``syn/pnr.sdc``. The SDC has the 3,000 ps clock and on every other port a
maximum delay of 600 ps and a minimum of 50 ps, in and out, counted from
the clock at one of the unit's own flops. A unit's ``rst_n`` is the
synchronized reset, so it gets recovery and removal checks like any other
input. The flow repairs hold to a margin of 20 ps (``HOLD_SLACK_MARGIN``)
rather than zero, because it repairs on estimated parasitics and the
routed ones move fast-corner hold and removal slack by some tens of ps.
This is what keeps the removal checks of ``rst_n``, a port with thousands
of flops on it, positive at the fast corner.

Reduced sizes
~~~~~~~~~~~~~

A unit larger than about 25,000 standard cells or 16 macros is laid out at
a reduced size, set through its own parameters, so that its detailed
routing fits in memory and ends in a few hours. The limit does not apply to
a unit that already passes at a larger size, so hc_upd is laid out at its
full size. Each reduction is stated in ``syn/pnr.mk`` with its reason.

.. list-table::
   :header-rows: 1
   :widths: 16 30 22 32

   * - Unit
     - Full size
     - At full size
     - Laid out at
   * - hc_btb
     - 1,024 sets of 4 ways
     - 7,877 cells, 64 macros
     - 256 sets (``SETS`` 256, ``SET_W`` 8), 16 macros
   * - hc_tage
     - 512 bimodal rows, 1,024 rows per tagged table
     - 8,493 cells, 60 macros
     - 128 bimodal and 256 tagged rows, 15 macros
   * - hc_ghr
     - 1,024-bit history per thread, lengths up to 640
     - 103,231 cells
     - 128-bit history, lengths 5, 11, 25, 57, 84, 104 and 124
   * - hc_ras
     - 16 entries per thread
     - 46,572 cells
     - 4 entries per thread (``PTR_W`` 2)
   * - hc_ftq
     - 64 entries, 32 per thread
     - 41,570 cells
     - 40 entries, 16 per thread, 13 macros
   * - hc_upd, hc_arb, hc_regs
     -
     - 31,925, 2,243 and 10,341 cells after routing (table below)
     - full size

The full-size counts of the reduced units were taken with ``syn/pnr.mk``
on an earlier tree, before their reductions were set, so no make target
repeats them now, and their logs are not kept. They are synthesis counts
for hc_ghr, hc_ras and hc_ftq. For hc_btb and hc_tage they come from a
full-size layout that reached global routing before its detailed router
ran out of memory.

The core of a macro unit is sized from its macros packed in rows with
their 4 um halos, plus its standard cells at 50% (40% in hc_ftq), and not
from a utilization.

Checks
~~~~~~

``syn/check_pnr.py`` reads the routed report of a unit and the router's
DRC report, and fails the unit on any unrouted net, any violation left by
the detailed router, negative setup or hold slack at the slow (WC) or fast
(BC) corner, or a report that is missing or cannot be parsed. Timing is
taken from the routed design with extracted parasitics and a propagated
clock. A unit also fails when any step of the flow fails, including the
power grid check of its final report. ``build/pnr/summary.txt`` collects
the verdicts.

Results
~~~~~~~

Every figure below was measured by ``syn/pnr.sh`` (the unit half of
``make pnr``) with ``HC_UNITS`` naming the unit. Cells are the logic cells
of the routed design as its final report counts them, without fillers,
tap cells and decaps. Areas are in um² (standard cells, macros and the
core), and slack is in ps. Run times are wall time with ``NUM_CORES``
threads on a machine that ran other layouts beside each one.

.. list-table::
   :header-rows: 1
   :widths: 9 10 7 6 13 7 6 7 6 4 14 11

   * - Unit
     - Size
     - Cells
     - Macros
     - Area: cells, macros, core
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Run time
     - Result
   * - hc_arb
     - full
     - 2,243
     - 0
     - 275, 0, 648
     - +458.2
     - +43.5
     - +1,177.0
     - +35.8
     - 0
     - 10 min, 4 threads
     - pass
   * - hc_regs
     - full
     - 10,341
     - 0
     - 1,318, 0, 4,347
     - +843.5
     - +50.9
     - +1,358.2
     - +39.3
     - 0
     - 45 min, 4 threads
     - pass
   * - hc_btb
     - 256 sets
     - 6,595
     - 16
     - 702, 4,494, 14,117
     - +866.5
     - +40.2
     - +1,341.6
     - +23.2
     - 0
     - 79 min, 2 threads
     - pass, first attempt
   * - hc_tage
     - quarter rows
     - 8,234
     - 15
     - 1,039, 4,213, 12,502
     - +1,366.8
     - +32.7
     - +1,603.0
     - +18.3
     - 0
     - 93 min, 2 threads (17 min of it paused)
     - pass, second attempt
   * - hc_ghr
     - 128-bit history
     - 22,662
     - 0
     - 2,868, 0, 9,632
     - +846.6
     - +42.7
     - +1,310.8
     - +24.3
     - 0
     - 108 min, 4 threads (17 min of it paused)
     - pass, first attempt
   * - hc_ras
     - 4 entries per thread
     - 12,734
     - 0
     - 1,582, 0, 5,279
     - +1,120.2
     - +53.6
     - +1,486.0
     - +38.8
     - 0
     - 140 min, 2 threads (17 min of it paused)
     - pass, first attempt
   * - hc_upd
     - full
     - 31,925
     - 0
     - 4,610, 0, 14,775
     - +249.2
     - +58.1
     - +1,387.4
     - +36.7
     - 0
     - 75 min, 6 threads
     - pass, first attempt
   * - hc_ftq
     - 40 entries
     - 29,554
     - 13
     - 3,908, 3,043, 16,337
     - +1,107.9
     - +32.7
     - +1,648.1
     - +36.9
     - 0
     - 64 min, 7 threads
     - pass, first attempt

hc_arb and hc_regs were laid out again on release 1.0, one after the other
in one run, and gave the same cells, area and slacks as on the previous
tree. With the predictor port group, hc_arb differs from release 1.0 only
in how the width of ``thread_entries`` is written. It was laid out once
more on that tree, in 22 minutes with 2 threads beside the predictor's
layout, and passed with the same figures (2,243 cells, WC setup +458.2
and hold +43.5, BC setup +1,177.0 and hold +35.8, no DRC). hc_ghr was laid out before its buffer write indexes were sized to
the buffer. A one-off Yosys equivalence check (``equiv_make``,
``equiv_simple``, ``equiv_induct``) proved the old and new hc_ghr equal at
the layout size, and no make target repeats it.

The first attempt at hc_tage routed with no violation and positive slack
at both corners (7,818 cells, WC setup +1,282.3 and hold +25.6, BC setup
+1,560.2 and hold +17.7), but its final report failed the power grid
check, because a 2 um piece of row between the last macro of a row and
the core edge had no ground strap. The second attempt ends the rows at the
placement halo. The detailed router peaked at 9.4 GB on hc_ghr, 7.0 GB on
hc_tage, 5.9 GB on hc_btb, 5.8 GB on hc_ras, 13.5 GB on hc_upd and 11.8 GB
on hc_ftq. hc_ftq ran alone beside single-core test builds.

What the layouts leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~

The layouts do not cover the full-size units. hc_btb, hc_tage, hc_ghr,
hc_ras and hc_ftq are laid out at the reduced sizes above, because at full
size they exceed what a detailed router can hold in 24 GB or finish in a
few hours. Their full-size timing is only the ``make synth`` figure,
which has no wires.

Every unit passed in its own run of ``syn/pnr.sh`` (hc_arb and hc_regs in
one run), and ``make pnr`` has not been run over all eight units in one
go. The runs in the table took about ten hours of wall time between them.

No timing with wires covers the paths between units. ``make synth`` times
the full-size design at the slow corner for setup only, with ideal wires
and an ideal clock, and the unit layouts check a path that crosses units
only as two halves against the port budgets of ``syn/pnr.sdc``. The top
level is too large to lay out on our machine, so there is no routed
top-level timing and no top-level hold check.

hc_tage has changed since release 1.0 (the s3 indirect target and
override, and the ends-at-indirect flag), so its layout stands on
release 1.0. One attempt on this tree, with 2 threads beside the
predictor's layout, reached detailed routing 13 minutes after it started
and was in the second pass of the detailed router (2,009 violations left
at 40% of the pass) when the machine's available memory fell below
1.5 GB, 48 minutes in. A guard script that we ran beside it stopped it
there, because the predictor's detailed router held 16.4 GB and hc_tage's
4.5 GB. It has to run again with the machine to itself.

Indirect-target predictor
~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/pnr.sh`` with ``HC_UNITS=hc_itp_top`` lays out the predictor whole,
with its 20 table macros and 5 record macros in three rows of nine on a
152 by 202 um die (``syn/pnr.mk``). The second attempt on this tree ran
with 5 threads on six cores that it shared with test builds and, for
48 minutes, with the hc_tage attempt above, and passed in 3 h 19 min:

.. list-table::
   :header-rows: 1
   :widths: 9 10 7 6 13 7 6 7 6 4 14 11

   * - Unit
     - Size
     - Cells
     - Macros
     - Area: cells, macros, core
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Run time
     - Result
   * - hc_itp_top
     - full
     - 41,642
     - 25
     - 5,676, 6,788, 29,962
     - +118.2
     - +34.1
     - +515.7
     - +26.9
     - 0
     - 3 h 19 min, 5 threads
     - pass, second attempt

Every one of its 46,019 signal nets is routed. Detailed routing took
2 h 17 min of that time and peaked at 17.7 GB, with 10,785 violations
left after its first pass, 275 in its fourth, and none at the end. The
worst setup path at the slow corner runs from the input ``itp_al_valid``,
after its port budget, into bit 46 of the ``USED`` counter, the path that
was also the tightest in synthesis. The first attempt had
given +104.7 ps of setup slack at global routing and was stopped in the
first pass of the detailed router, at 15.9 GB, to free the machine for a
CI run.

Continuous integration
----------------------

``make ci`` runs ``make lint`` (Verilator -Wall and slang on the default
and the macro build), ``make elab`` (Yosys elaboration with checks for
latches, loops and undriven or multiply driven nets) and
``make gates-rtl`` first. Lint and elaboration also check every unit that
``make pnr`` lays out at a reduced size, on its own and with the
parameters and defines of its layout, which ``syn/pnr_params.sh`` reads
from ``syn/pnr.mk``. Next come ``make test`` (the reference model
self-test, a replay check of the committed traces, the unit testbenches
of hc_ghr, hc_ftq, hc_upd and hc_upd_tage, and the top-level tests) side
by side with ``make formal``, then ``make coverage`` and ``make mutants``.
Every step uses one job per core (``JOBS``, ``MUTANT_JOBS``). CI calls it
through ``.ci/run``, which installs ccache from Debian.

The top-level tests run once per CI run. ``make test`` builds their
testbench with coverage on and runs the whole list, and ``make coverage``
takes its data from that run, as long as the sources and the test list
still match the digest the run recorded (otherwise it runs them again).
Every Verilator build of ``make ci`` compiles through ccache with its
cache in ``build/ccache``. A mutant copy is built with its Verilated code
split into small files (``--output-split``, ``--output-split-cfuncs``),
without module inlining (``-fno-inline``) and without the DFG optimizer
(``-fno-dfg``), so ccache recompiles only the files of the module that
its fault changed, and the copy's testbench is built once for all the
tests of its row. With inlining, every module lands in one class, and
the DFG pass numbers its temporaries across the whole design, so a fault
renamed code in most files. A top-level copy then hit ccache for 3 to
12% of its objects and took about 500 s of CPU to build, and without both
it hits for over 99% and builds in about 25 s (measured on a copy with
the fault of M031, built after an unfaulted copy with the same flags). A mutant's
top-level tests stop at their first failure that is not a known failure.

A test that is listed in ``dv/tests/known_failures.txt`` and fails with
the message that the list gives for it, measured figures included, is
reported as a known failure with its reason and does not fail the run.
Any other failure of a listed test fails the run, and so does a pass or a
changed figure, until the list is brought up to date. Every listed test
is also in the known issues of the README.

Run time
~~~~~~~~

A clean clone of release 1.0 with an empty ``HOME`` passed ``.ci/run`` on
all eight cores of an otherwise idle machine in 28 minutes 24 seconds,
measured with::

   git clone <repository> ci && cd ci
   env HOME=$(mktemp -d) .ci/run

It ended with 198 passed, 0 failed and 2 known failures, every proof
passed, coverage met, and 36 mutants killed, 10 proved equivalent and 2
waived. ``make mutants`` took 979 s of it. Every mutant row took about
twice as long as in an eight-core run of an earlier tree (447 s for
``make mutants``, 16 minutes 47 seconds in all, with two layouts paused),
and we did not find why.

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 38

   * - Run of ``.ci/run``
     - Total
     - ``make mutants``
     - Tree and load
   * - Eight cores, idle machine
     - 28 min 24 s
     - 979 s
     - release 1.0, clean clone, empty ``HOME``
   * - Eight cores
     - 16 min 47 s
     - 447 s
     - an earlier tree, two layouts paused
   * - Five cores (``taskset -c 0-4``)
     - 28 min 8 s
     - 919 s
     - a tree that lacked only the last gate-level stimulus and the Yosys
       rerun of ``make elab``, the other three cores running the
       gate-level tests
   * - Two cores (``taskset -c 0,1``)
     - 59 min
     - 36 min
     - an earlier tree, the other six cores running a synthesis and two
       layouts
   * - Eight cores
     - 32 min 24 s
     - 965 s
     - this tree with the predictor and the k-induction buffer proof,
       clean clone, empty ``HOME``, machine otherwise idle
   * - Eight cores
     - 21 min 54 s
     - 650 s
     - this tree with the allocation and retire meeting test, clean
       clone, empty ``HOME``, 294 passed and 3 known failures, with other
       work of unmeasured load on the machine
   * - Two cores (``taskset -c 0,1``)
     - 115 min 0 s
     - 3,400 s
     - this tree with the predictor, clean clone, empty ``HOME``, the
       other six cores running a layout and test builds

The runs of release 1.0 and earlier trees had the same results. The two-core tree lacked
``make gates-rtl`` (25 s on one core, beside ``make lint``), the lint and
elaboration of the layout sizes (a few seconds) and the newer result
checks, and was not measured again on two cores.

On this tree, with the predictor, a clean clone with an empty ``HOME``
passed ``.ci/run`` on two cores (``taskset -c 0,1``) in 115 min 0 s,
while the other six cores ran the predictor's layout and test builds. It
used 12,570 s of user and 770 s of system CPU time, so the two cores
were busy for 97% of the run, and the largest process held 1.6 GB.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step of the two-core run
     - Wall time, from the log
     - Main costs
   * - ``make lint elab gates-rtl``
     - about 1 min
     -
   * - ``make test formal``
     - about 55 min
     - 161 top-level tests on a coverage build, the unit testbenches and
       model self-test, 18 proof tasks (the ``itp_upd`` buffer task alone
       took 1,001 s on PDR)
   * - ``make coverage``
     - about 5 min
     - merge of the test data
   * - ``make mutants``
     - 3,400 s
     - top-level baseline 805 s, 12 equivalence proofs, 3 rows that
       rebuild their whole testbench

It ended with 291 passed, 0 failed and 3 known failures, every proof
passed, coverage met, and 64 mutants killed, 12 proved equivalent and 2
waived. That misses the limit of 80 minutes on two cores. The
``itp_upd`` buffer task has since become a k-induction of about 3 s,
which saves 7 to 17 minutes of CPU time, and no two-core run has been
made since.

Yosys restart in make elab
~~~~~~~~~~~~~~~~~~~~~~~~~~

Yosys 0.69 with slang died once by SIGSEGV in ``make elab``, in a
``.ci/run`` on all eight cores, on a tree that then passed ``make elab``
55 times in a row (40 of them eight at a time). The cause was not found.
``make elab`` now starts a Yosys run that dies by a signal once more and
says so, and a second such death fails it.
