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
declarations, port connections, bit selects and the assignment operator
itself are never changed. A line counts as control logic when it holds a
condition, a case selector or a ternary, or when it assigns a signal whose
name marks control state (valid, enable, ready, pointer, count, state,
grant, flush and similar). Every other line is data.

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

``scripts/mutants.py run`` runs every row, and ``--id M007`` runs one. Before
the first mutant of a unit, the unmutated tree is copied, linted and tested.
If that fails, the unit's mutants are marked ``baseline-fail`` and the run
exits with an error. Each mutant is then copied to ``build/mutants/<id>``,
linted with Verilator and run with its test from the root of the copy.

==============  ==============================================================
Verdict         Meaning
==============  ==============================================================
killed          The test exited with an error. A cycle watchdog in the testbench
                counts, because it fails the test.
survived        The test passed with the fault in place.
no-build        Lint failed, or the test's build reported the mutated line.
timeout         The wall-clock limit (``--timeout``, 1,800 s by default) ran
                out. This is not a kill.
baseline-fail   The test fails without the fault, so the mutant is not judged.
==============  ==============================================================

Verdicts go to ``build/mutants/results.tsv``, which is not committed. A row
leaves the table only when its line is gone from the RTL or it does not
build, and the script prints which of the two applies. A moved line is
found again by its text.

A survivor gets a new test, or is shown equivalent to the original with
eqy or mcy. At most two survivors may be waived, and each waiver is listed
here with its reason.

Mutants
-------

.. mutant table begin

.. list-table::
   :header-rows: 1
   :widths: 6 18 6 30 30 8 20

   * - Id
     - File
     - Line
     - Old text
     - New text
     - Class
     - Test

.. mutant table end
