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

A unit's share is drawn once its own tests pass, and it joins CI together
with those tests. For example::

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

``make mutants`` runs the whole table with ``MUTANT_JOBS`` mutants at once
(the core count by default) and fails unless every row ends as killed,
equivalent or waived. It calls::

   scripts/mutants.py run --jobs 8 --timeout 900

``--id M007,M012`` runs a few rows. Every test command is first run on an
unmutated copy of the working tree (the baseline), and a row starts once
the baseline of its own test has passed. If a baseline fails, the rows
under that test are marked ``baseline-fail`` and the run fails. Each unit
testbench has a baseline of its own. The top-level commands share one,
a single run of ``dv/run_tests.sh`` with all their name filters joined,
so the testbench is built once and a test named by several rows runs
once. That run goes on past a failure and gets the time limits of all
those commands added up. A command passes it when its filter selects at
least one test and every test it selects passes or is a known failure.
The unit rows are queued first, so they run while the top-level baseline
is still going.

Each mutant is then copied to ``build/mutants/<id>``, linted with Verilator
and run with its test from the root of the copy. A row is found by its old
text, and where that text appears more than once, the copy nearest to the
recorded line is taken. The copy builds its testbench once and runs all of
the row's tests on it. A row's top-level tests stop at the first failure
that is not a known failure (``STOP_AT_FAIL``), because that failure
already kills the row.

The builds are plain ones (``COVERAGE=0``). The unit testbenches build
their generated C++ with ``-O0``, passed to Verilator's make through
``MAKEFLAGS``. The top-level testbench keeps ``TB_OPT`` (``-O2`` by
default), because ``dv/run_tests.sh`` passes it after those flags. Every copy compiles
through ccache where it is installed, with one cache in ``build/ccache``.
By default Verilator packs the model into as many compile units as build
jobs, so a one-line fault would recompile half of the model. The script
therefore passes ``--output-groups 0 --output-split 3000
--output-split-cfuncs 3000`` to the top-level build (``TB_EXTRA``) and to
the unit builds (``UNIT_EXTRA``). The top-level model then comes out as
about a hundred files, and a fault usually changes one to three of them,
which are all that ccache has to compile. A fault that adds or removes a
signal changes the model's class header, and then every file is compiled
again (M029 is one). The unit scripts give Verilator their sources by
relative path, because Verilator writes the file names into the C++ and
an absolute path would differ in every copy.

==============  ==============================================================
Verdict         Meaning
==============  ==============================================================
killed          The test exited non-zero, and the run is none of the timeout,
                error or no-build cases. A failed check, an assertion and the
                testbench's own cycle watchdog all count. So does any other
                failure of the run, such as a missing trace file, which the
                baseline run catches only when it persists.
error           The test or the lint run did not reach a verdict. A process
                died by a signal (an exit above 128 or a ``killed by signal``
                line), a command was not found (exit 127 or a ``not found``
                line), the compiler was killed for memory
                (``Killed signal terminated program``), or the name filter
                selected no test.
equivalent      The test passed, the row is marked equivalent and its proof
                passed (see below).
waived          The test passed and the row carries a written waiver.
survived        The test passed with the fault in place, or a proof did not pass.
no-build        Lint failed, or the test's build failed.
timeout         The wall-clock limit (``--timeout``) ran out. This is not a kill.
baseline-fail   The test fails without the fault, so the mutant is not judged.
line-gone       The row's old text is no longer in its file.
==============  ==============================================================

Only killed, equivalent and waived pass. A ``line-gone`` row is reported
by name and fails the run until it is taken out of the table, which is the
one edit besides a row that does not build that the table allows. Verdicts go to
``build/mutants/results.tsv``, which is not committed, and ``--record``
copies them into the result column below.

Survivors
---------

A survivor gets a new test, or is proved equivalent to the original. The
``waiver`` column of ``dv/mutants/mutants.tsv`` holds the reason for every
exception. A reason that begins with ``equivalent`` makes the run prove the
row. Any other reason is a waiver, and at most two rows may carry one.

The first run of the table started three minutes before the table was
committed. The committed table is the file that was drawn, unchanged, and
the verdicts below come from runs after the commit. The first run left 11
survivors, handled as follows.

=====  ========================================================================
Id     Handling
=====  ========================================================================
M019   Killed by the new hc_upd unit test ``equal``. It retires a mispredicted
       taken jump beside a BTB entry whose two slots hold one offset, and
       checks that slot 1 is replaced.
M028   Killed by the top-level ``apb`` test, which reads a counter's low
       word, writes its high word, reads ``ID`` and then expects the latched
       high word.
M030   Killed by the top-level ``apb`` test, which writes a counter's high
       word right after reset and reads it back before any low-word read.
M009   Waived. The fetch side may start its round robin at any thread after
       reset, and the testbench predicts only each thread's program order.
M010   Waived. ``ft_tid`` is undefined while ``ft_valid`` is low.
       ``pres_tid_f1`` is reloaded on the first clock after reset, while
       ``pres_valid_f1`` still holds ``ft_valid`` low.
M001   Proved equivalent. ``train_cut_valid_q`` is reloaded on the first clock
       after reset, and until then ``train_valid_u2`` is low.
M002   Proved equivalent. ``rec_valid_q`` of an entry is read only while the
       entry is allocated, and allocation clears it.
M005   Proved equivalent. The reset of a pure data register.
       ``fl_handle_u1`` is read only under ``fl_valid_u1``.
M006   Proved equivalent. The reset of a pure data register.
       ``rt_handle_u1`` is read only under ``rt_valid_u1``.
M008   Proved equivalent. The reset of a pure data register. ``taken_q`` of
       an entry is read only while the entry is allocated, and allocation
       clears it.
M027   Proved equivalent. An unreachable case arm of the hc_ghr repair
       (slot 1 without slot 0), and even there bit 2 of ``repair_bits`` is
       written to the history only for a repair count of 3, while this arm
       has a count of 2.
=====  ========================================================================

Equivalence proofs
------------------

Every proof is a SymbiYosys job in ``dv/mutants/proofs``, one per unit
(``hc_ftq.sby``, ``hc_ghr.sby``, ``hc_upd_tage_slot.sby``, ``hc_btb.sby``,
``hc_btb_slots.sby``). The script copies the unit, applies the
fault, renames the module to ``<unit>_mutant`` and runs the job with the
committed unit beside it. It then runs the same job once for every refuting
change named in the job's first lines (``# refute: old ==> new``). Each of
those must end with a counterexample, which shows that the job can fail. A
proof that ends unknown, times out or does not build leaves the row a
survivor. To run one row::

   scripts/mutants.py run --id M002

Both copies start from the same power-up contents, because only the
mutated line differs between them. The reset is a free input from then on,
so the proofs also cover a reset in mid-traffic.

hc_ftq
~~~~~~

``fv_ftq_miter.sv`` drives both copies of the full-size unit with the same
inputs and proves by k-induction (depth 2, smtbmc with bitwuzla) that
every output agrees whenever its consumer reads it. The RAMs are replaced by
a model that returns zero, and their pins are compared instead, the read
and write addresses and the write data only under their enables. A real RAM
returns the same words to both copies when their enabled accesses agree, and
no RAM output feeds back into the unit's state, so this is enough.

The outputs are compared as their consumers read them:

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Outputs
     - Compared only when
     - Consumer
   * - ``ft_*`` other than ``ft_valid``
     - ``ft_valid``
     - Fetch unit. The fields are undefined while ``ft_valid`` is low.
   * - ``repair_*`` other than ``repair_valid``
     - ``repair_valid``
     - hc_arb, hc_ghr, hc_ras and hc_tage act only on ``repair_valid``.
   * - ``train_*`` other than ``train_valid_u2``
     - ``train_valid_u2``
     - hc_upd reads the packet only under ``train_valid_u2``.
   * - ``retire_tid_u1`` and ``retire_handle_u1``
     - ``retire_valid_u1``
     - The indirect-target predictor reads the retire export only under its
       valid.
   * - ``alloc_handle_s3``, ``thread_entries``, ``err_*`` and the four valids
     - always
     -

The induction needs the following invariant, which the job proves along
with the outputs. Every register of the two copies agrees, except for
these:

* ``fl_handle_u1`` and ``rt_handle_u1`` agree only while ``fl_valid_u1``
  and ``rt_valid_u1`` are set.
* ``train_tid_q`` to ``train_rec_valid_q`` and ``rec_forward_u2`` agree
  only while ``train_valid_q`` is set.
* An entry's ``taken_q`` and ``rec_valid_q`` agree only while the entry is
  allocated (its ``free_q`` bit is clear).

Undefined constants in the elaborated design are set to zero in both
copies alike. One job covers M001, M002, M005, M006 and M008. The refuting
change resets ``fl_valid_u1`` to 1, and the base case rejects it on the
first clock.

hc_ghr
~~~~~~

In hc_ghr the two copies hold the same state whenever they start equal, so
``hc_ghr.sby`` proves that invariant directly. Every register output of
both copies is cut into a shared input (``expose -dff -cut``), and the value
that each register loads becomes an output. A bounded check of two steps
from a zero power-up then compares every next-state value and every output
of the two copies for any shared state and any inputs. Passing it means that
equal states always lead to equal states, which is an unbounded proof of
equivalence. The history buffers are registers like any other here, so they
are compared bit for bit although no port reads them.

The refuting change inverts the top bit pushed by the three-bit repair
(``3'b111``), and the check rejects it at the second step. The job also
reads the unit's submodules from ``rtl/core``, so it runs unchanged on the
version of hc_ghr with folded histories.

hc_upd_tage_slot
~~~~~~~~~~~~~~~~

The unit is combinational, so ``hc_upd_tage_slot.sby`` builds a miter of
the two copies and checks one step for any inputs. The refuting change
drops the counter's decrement, and the check rejects it at once.

hc_btb
~~~~~~

``hc_btb.sby`` works like the hc_ghr job. Every register of both copies is
cut into a shared input, and a two-step check compares every next-state
value and every output. The way RAMs are replaced by a bare read register
(``fv_ram_cut.v``), which the cut turns into a free word shared by both
copies. This is enough because the RAM read enable and row are outputs of
hc_btb, which the check compares, and the write pins come straight from
its inputs. The refuting change sets bit 0 of the window target's miss
value, and the check rejects it.

hc_btb_slots
~~~~~~~~~~~~

The unit is combinational. ``fv_btb_slots_miter.sv`` drives both copies
with the same inputs and compares every output for one step, except that
the type of the second block slot must agree only while that slot is
taken, because hc_ras, its only reader, looks at it for a taken slot
alone. The refuting change gives the second slot the type of the first,
and the check rejects it.

Rows of the tagged-table units
------------------------------

Eight rows (M031 to M038) were drawn in the tagged-table units once
their tests passed. hc_ghr_fold_push has no candidate line, because its
logic sits in declarations. Its folds are checked by the fold checker in
every top-level test, by the hc_ghr unit testbench and by the ``ghr``
proof. The draw picked the line and fault of M027 a second time as M035,
and the hc_ghr proof covers it the same way. M037 widens the
zero-extended decrement in a subtraction whose result is cut to the
three-bit counter, so every result bit is unchanged, and it is proved
equivalent. The other six are killed by their tests.

Rows of the BTB and return-stack units
--------------------------------------

Ten rows (M039 to M048) were drawn later in the units that had none, five
in control logic and five in data: three in hc_btb, two each in
hc_btb_slots and hc_ras, and one each in hc_ras_restore, hc_tage and
hc_upd_tage. hc_ghr_fold_push again has no candidate line. Each unit's
test command was chosen before the draw:

.. list-table::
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

M038 and M048 first named the top-level tests ``write_wait_aging``,
``age_meet`` and ``tage_en``. Both were later run against the testbench of
their own unit and fail its checks there. M038 leaves the aging writes
on row 0 in ``dv/unit/upd``, and M048 drops training writes that the
model expects in ``dv/unit/updt``. Their rows now name those testbenches,
which build and run in about a minute.

Two rows cannot change what the block does. M040 starts the window-target
mux from a 95-bit zero, which is cut to the 94-bit variable. M042 gives an
invalid second block slot the jump type instead of 0, and hc_ras, the
only reader of that field, looks at it for a taken second slot alone. Both
carry an equivalence reason and are proved by the ``hc_btb`` and
``hc_btb_slots`` jobs above.

Rows of the indirect-target predictor
-------------------------------------

Rows M049 to M078 were drawn once with the script across the predictor's
units and the BPU lines changed for its port group, with ``--since`` at
the last commit before the predictor work, so that only the changed
lines of hc_bpu_top, hc_tage, hc_btb_slots and hc_upd_pkt were
candidates. hc_btb_slots had no candidate among its changed lines, and
hc_tage_pred and hc_ftq none in control logic, so the thirtieth row is a
second control row of hc_bpu_top. Fifteen rows are control and fifteen
data. The rows of hc_itp_upd and its submodules run its unit testbench,
hc_upd_pkt's run the hc_upd testbench, and the others short lists of
top-level tests.

In runs before the last CI run, 24 rows were killed by their tests.
M051 and M053 survived, because they change the reset values of the i2
thread and bypass flags, which nothing reads before the first lookup
reloads them. The miter ``dv/mutants/proofs/hc_itp_pred.sby`` proves both
equivalent, and it rejects the refuting change that makes ``valid_i2``
reset to 1. M055 and M056 survived every top-level test, because they
change the record valid bits only for a retire of a handle that was never
allocated or was already trained, which the BPU never presents. They are
killed by the record proof ``formal/itp_rec.sby``, which now stands in
their test column in place of the top-level tests drawn with them.

M074 makes the u3 outcome flag ``oc_ind_u3`` of hc_bpu_top reset to 1. It
survived its tests in the first CI run that judged it, because the
predictor reads the flag only under ``itp_oc_valid``, and nothing had
checked the outcome fields while their valid is low. The BPU
specification (section Indirect-target predictor port) now says that
they are zero then, in reset too, and the testbench checks it in every
cycle from the first reset on, which kills M074. M075 and M078 are killed
by their tests.

Results
-------

The verdicts below come from ``make mutants`` inside the two-core run of
``.ci/run`` on a clean clone of this tree (``taskset -c 0,1``, empty
ccache), which took 3,400 s with two jobs. A top-level copy is built
without module inlining and without the DFG optimizer, besides the split
files (Hogchoker-BPU sign-off, section Continuous integration), so ccache
serves every module that the fault left alone. Most top-level rows then
took 30 to 60 s. M029, M041 and M052 took 500 to 600 s. We did not look
into them one by one. The likely cause is that their faults make signals
constant, so Verilator drops them from the module's class and every file
that includes the class header is compiled again.
The top-level baseline, which builds the unfaulted copy and runs the 28
top-level tests that the rows name, took 805 s, and each proof of an
equivalent row with its refuting run 2 to 150 s.

=============  =====
Verdict        Rows
=============  =====
killed         64
equivalent     12
waived         2
=============  =====

The proved rows are M001, M002, M005, M006, M008, M027, M035, M037, M040,
M042, M051 and M053, and the waived rows are M009 and M010. Every row of
the BTB and return-stack units other than M040 and M042 is killed by its
test, and so is every predictor row other than M051 and M053.

Earlier runs of the release 1.0 rows, before the copies were built
without inlining, took 36 min on two cores and 7 min 27 s to 16 min 19 s
on eight, and a top-level row took 110 to 360 s before the split files.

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
     - ``dv/unit/upd/run.sh``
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
     - ``win_target_mux = {`HC_WIN_TARGET_W{1'b0}};``
     - ``win_target_mux = {(`HC_WIN_TARGET_W + 1){1'b0}};``
     - data
     - ``dv/run_tests.sh 'btb_sets|pred_en'``
     - equivalent
   * - M041
     - rtl/core/hc_btb.v
     - 265
     - ``win_type_mux = win_type_mux | ({6{select_s1[n]}} & way_win_type[6*n+:6]);``
     - ``win_type_mux = win_type_mux & ({6{select_s1[n]}} & way_win_type[6*n+:6]);``
     - data
     - ``dv/run_tests.sh 'btb_sets|pred_en'``
     - killed
   * - M042
     - rtl/core/hc_btb_slots.v
     - 107
     - ``assign slot_type[5:3] = slot_valid[1] ? branch_type[second_phys] : 3'd0;``
     - ``assign slot_type[5:3] = slot_valid[1] ? branch_type[second_phys] : 3'd1;``
     - control
     - ``dv/run_tests.sh 'slot1_flush|window_loop|ras_call_return'``
     - equivalent
   * - M043
     - rtl/core/hc_btb_slots.v
     - 115
     - ``assign second_cond = slot_valid[1] && (slot_type[5:3] == HC_TYPE_COND);``
     - ``assign second_cond = slot_valid[1] || (slot_type[5:3] == HC_TYPE_COND);``
     - data
     - ``dv/run_tests.sh 'slot1_flush|window_loop|ras_call_return'``
     - killed
   * - M044
     - rtl/core/hc_ras.v
     - 195
     - ``end else if (s1_hit && pop_s1) begin``
     - ``end else if (s1_hit || pop_s1) begin``
     - control
     - ``dv/run_tests.sh 'ras_call_return|ras_wrong_path|ras_overflow'``
     - killed
   * - M045
     - rtl/core/hc_ras.v
     - 120
     - ``assign repair_branch = (repair_kind == HC_FLUSH_MISPREDICT) && repair_taken;``
     - ``assign repair_branch = (repair_kind == HC_FLUSH_MISPREDICT) || repair_taken;``
     - data
     - ``dv/run_tests.sh 'ras_call_return|ras_wrong_path|ras_overflow'``
     - killed
   * - M046
     - rtl/core/hc_ras_restore.v
     - 44
     - ``assign return_low = {1'b0, end_offset} + (taken_rvc ? 5'd1 : 5'd2);``
     - ``assign return_low = {1'b1, end_offset} + (taken_rvc ? 5'd1 : 5'd2);``
     - control
     - ``dv/run_tests.sh 'ras_call_return|ras_wrong_path|ras_overflow'``
     - killed
   * - M047
     - rtl/core/hc_tage.v
     - 260
     - ``valid_s2           <= 1'b0;``
     - ``valid_s2           <= 1'b1;``
     - control
     - ``dv/run_tests.sh 'single_period20|single_quicksort|four_thread_a|override_cost|provider_t4'``
     - killed
   * - M048
     - rtl/core/hc_upd_tage.v
     - 67
     - ``& (entry[HC_TE_TID_LSB+:HC_TID_W] == train_tid_u2);``
     - ``& (entry[HC_TE_TID_LSB+:HC_TID_W] != train_tid_u2);``
     - data
     - ``dv/unit/updt/run.sh``
     - killed
   * - M049
     - rtl/core/hc_itp_pred.v
     - 243
     - ``lookup_valid_i3 <= 1'b0;``
     - ``lookup_valid_i3 <= 1'b1;``
     - control
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - killed
   * - M050
     - rtl/core/hc_itp_pred.v
     - 199
     - ``provider_select_i2    = {TABLES{1'b0}};``
     - ``provider_select_i2    = {TABLES{1'b1}};``
     - control
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - killed
   * - M051
     - rtl/core/hc_itp_pred.v
     - 173
     - ``tid_i2    <= {HC_TID_W{1'b0}};``
     - ``tid_i2    <= {HC_TID_W{1'b1}};``
     - data
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - equivalent
   * - M052
     - rtl/core/hc_itp_pred.v
     - 209
     - ``alternate_target_i2 = {TGT_W{1'b0}};``
     - ``alternate_target_i2 = {TGT_W{1'b1}};``
     - data
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - killed
   * - M053
     - rtl/core/hc_itp_pred.v
     - 176
     - ``bypass_i2 <= {TABLES{1'b0}};``
     - ``bypass_i2 <= {TABLES{1'b1}};``
     - data
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - equivalent
   * - M054
     - rtl/core/hc_itp_hash.v
     - 31
     - ``assign fold_reduced = fold_index[IDX_W-1:0] ^ {{(IDX_W - FOLD_HIGH_W) {1'b0}}, fold_index[HC_FOLD_IDX_W-1:IDX_W]};``
     - ``assign fold_reduced = fold_index[IDX_W-1:0] ^ {{(IDX_W - FOLD_HIGH_W) {1'b1}}, fold_index[HC_FOLD_IDX_W-1:IDX_W]};``
     - data
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - killed
   * - M055
     - rtl/core/hc_itp_rec.v
     - 98
     - ``record_valid <= {HANDLES{1'b0}};``
     - ``record_valid <= {HANDLES{1'b1}};``
     - control
     - ``make formal-itp_rec``
     - killed
   * - M056
     - rtl/core/hc_itp_rec.v
     - 101
     - ``| (alloc_select & {HANDLES{lookup_valid_i3}});``
     - ``| (alloc_select | {HANDLES{lookup_valid_i3}});``
     - data
     - ``make formal-itp_rec``
     - killed
   * - M057
     - rtl/core/hc_itp_regs.v
     - 183
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - control
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - killed
   * - M058
     - rtl/core/hc_itp_regs.v
     - 84
     - ``1:       counter_offset = thread_base + HC_ITP_REG_MISP;``
     - ``0:       counter_offset = thread_base + HC_ITP_REG_MISP;``
     - data
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - killed
   * - M059
     - rtl/core/hc_itp_top.v
     - 148
     - ``if (!rst_sync_n) begin``
     - ``if (!(!rst_sync_n)) begin``
     - control
     - ``dv/run_tests.sh 'itp_call_ras|itp_hot_loop|itp_apb|itp_reset_traffic|itp_age_meet|itp_four_a'``
     - killed
   * - M060
     - rtl/core/hc_itp_upd.v
     - 113
     - ``end else if (alloc_attempt_t3) begin``
     - ``end else if (!(alloc_attempt_t3)) begin``
     - control
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M061
     - rtl/core/hc_itp_upd.v
     - 111
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - control
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M062
     - rtl/core/hc_itp_upd.v
     - 100
     - ``assign stat_ind_t3        = train_t3 & oc_ind;``
     - ``assign stat_ind_t3        = train_t3 | oc_ind;``
     - data
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M063
     - rtl/core/hc_itp_upd_train.v
     - 129
     - ``if (base_conf != CONF_MAX) conf_next = base_conf + 1'b1;``
     - ``if (base_conf != CONF_MAX) conf_next = base_conf - 1'b1;``
     - control
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M064
     - rtl/core/hc_itp_upd_train.v
     - 137
     - ``if (provider_right & ~alternate_right) useful_next = 1'b1;``
     - ``if (provider_right | ~alternate_right) useful_next = 1'b1;``
     - control
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M065
     - rtl/core/hc_itp_upd_train.v
     - 99
     - ``provider_tag  = {TAG_W{1'b0}};``
     - ``provider_tag  = {TAG_W{1'b1}};``
     - data
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M066
     - rtl/core/hc_itp_upd_train.v
     - 144
     - ``& (~target_match | (base_conf != CONF_MAX) | (useful_next != base_useful));``
     - ``& (~target_match | (base_conf != CONF_MAX) | (useful_next == base_useful));``
     - data
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M067
     - rtl/core/hc_itp_upd_recent.v
     - 55
     - ``end else if (push_valid) begin``
     - ``end else if (!(push_valid)) begin``
     - control
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M068
     - rtl/core/hc_itp_upd_recent.v
     - 75
     - ``assign match[held] = record_valid[held] & (record_row[held*ROW_W+:ROW_W] == lookup_row);``
     - ``assign match[held] = record_valid[held] | (record_row[held*ROW_W+:ROW_W] == lookup_row);``
     - data
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M069
     - rtl/core/hc_itp_upd_wbuf.v
     - 96
     - ``head_ptr <= head_ptr + 1'b1;``
     - ``head_ptr <= head_ptr - 1'b1;``
     - control
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M070
     - rtl/core/hc_itp_upd_wbuf.v
     - 115
     - ``slot_pending <= slot_pending & ~buffer_go;``
     - ``slot_pending <= slot_pending | ~buffer_go;``
     - data
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M071
     - rtl/core/hc_itp_upd_age.v
     - 47
     - ``end else if (counting) begin``
     - ``end else if (!(counting)) begin``
     - control
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M072
     - rtl/core/hc_itp_upd_age.v
     - 76
     - ``row_pointer[table_index*ROW_W+:ROW_W] <= pointer + 1'b1;``
     - ``row_pointer[table_index*ROW_W+:ROW_W] <= pointer + 1'b0;``
     - data
     - ``dv/unit/itpupd/run.sh``
     - killed
   * - M073
     - rtl/core/hc_bpu_top.v
     - 784
     - ``assign mon_ind_override_valid = alloc_valid_s3 && ind_override_s3;``
     - ``assign mon_ind_override_valid = alloc_valid_s3 || ind_override_s3;``
     - control
     - ``dv/run_tests.sh 'itp_far|itp_call_ras|itp_end_moved|itp_flush_override|itp_four_a|four_thread_a'``
     - killed
   * - M074
     - rtl/core/hc_bpu_top.v
     - 736
     - ``oc_ind_u3    <= 1'b0;``
     - ``oc_ind_u3    <= 1'b1;``
     - data
     - ``dv/run_tests.sh 'itp_far|itp_call_ras|itp_end_moved|itp_flush_override|itp_four_a|four_thread_a'``
     - killed
   * - M075
     - rtl/core/hc_tage.v
     - 454
     - ``assign ovr_valid_s3 = alloc_valid_s3 && (override_s3 || ind_override_s3);``
     - ``assign ovr_valid_s3 = alloc_valid_s3 && (override_s3 && ind_override_s3);``
     - control
     - ``dv/run_tests.sh 'itp_far|itp_call_ras|itp_end_moved|itp_flush_override|itp_four_a|four_thread_a'``
     - killed
   * - M076
     - rtl/core/hc_upd_pkt.v
     - 87
     - ``| (region_diff == {{(REGION_W-1){1'b0}}, 1'b1})``
     - ``| (region_diff != {{(REGION_W-1){1'b0}}, 1'b1})``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M077
     - rtl/core/hc_upd_pkt.v
     - 138
     - ``& (found_bits[HC_SLOT_TGT_LSB+:HC_SLOT_TGT_W] == stored_bits);``
     - ``& (found_bits[HC_SLOT_TGT_LSB+:HC_SLOT_TGT_W] != stored_bits);``
     - data
     - ``dv/unit/upd/run.sh``
     - killed
   * - M078
     - rtl/core/hc_bpu_top.v
     - 734
     - ``if (!rst_sync_n) begin``
     - ``if (!(!rst_sync_n)) begin``
     - control
     - ``dv/run_tests.sh 'itp_far|itp_call_ras|itp_end_moved|itp_flush_override|itp_four_a|four_thread_a'``
     - killed

.. mutant table end
