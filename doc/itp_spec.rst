Indirect-target predictor specification
=======================================

The indirect-target predictor (hc_itp) predicts the targets of indirect
jumps and indirect calls (branch types 4 and 5) for Hogchoker-BPU. It holds
five tagged target tables in the style of ITTAGE and hands its target to
the BPU, which uses it in place of the BTB target of a block that ends at
an indirect slot. Returns stay with the return stacks.

The predictor keeps no history of its own. It hashes the BPU's folded
histories and path history, which the BPU repairs on every flush, so the
predictor holds no speculative state and has no flush port. It runs in
lock step with the BPU pipeline, never stalls it, and trains only on
blocks that the BPU retires, so the BPU's ordering rules hold for it
unchanged: every block trains once, in program order per thread, and
wrong-path blocks never train.

This page is the reference for the design and for the reference model.
The ports, registers and the outcome where requests meet are in the
indirect-target predictor interface. The BPU's side
of the port group (the lookup export, the override rule, the allocation,
retire and outcome exports and the far-target slots) is in the BPU
specification, section Indirect-target predictor port. Numbers and field
layouts are in the predictor's include file.

Tables and entries
------------------

The five tables T1 to T5 each hold 512 entries of 64 bits, one entry per
RAM row. Table ``j`` is looked up with the folded histories of the BPU's
tagged table ``j+1``, so the five tables see 11, 25, 57, 127 and 285 bits
of global history.

=====  ========  ===================================================
Bits   Field     Meaning
=====  ========  ===================================================
46:0   target    predicted target, ``pc[47:1]``
58:47  tag       partial tag
60:59  tid       thread ID
62:61  conf      confidence counter, 0 to 3
63     u         useful bit
=====  ========  ===================================================

The initialization sweep writes every entry with all zeros. An entry whose
target is zero never hits, so a swept entry (tag 0, thread 0) cannot
provide address 0 to a thread-0 lookup whose tag hashes to 0.

There is no base table. Without a hit the BPU keeps its BTB target.

Lookup (i1)
-----------

The predictor's stages i1, i2 and i3 are the BPU's s1, s2 and s3 of the
same block. In i1 the BPU exports the s1 block: a valid bit, the thread
``tid``, the start PC ``pc``, the thread's folded histories as hc_tage
hashes them and the path history ``path``. With ``FI_i``, ``FT1_i`` and
``FT2_i`` the index fold and the two tag folds of BPU table ``i`` (BPU
specification, Folded histories), table ``j`` (1 to 5) uses::

   fi      = FI_(j+1)
   idx_j   = fi[8:0] ^ {7'b0, fi[10:9]} ^ pc[13:5] ^ pc[22:14]
             ^ rotl9(path[8:0], j) ^ {tid, 7'b0}
   tag_j   = pc[16:5] ^ pc[28:17] ^ FT1_(j+1) ^ {FT2_(j+1), 1'b0}

``rotl9(x, n)`` rotates the 9-bit value ``x`` left by ``n`` places. Row
``idx_j`` of every table is read in every cycle in which the lookup valid
is high, including a block that the BPU kills in that cycle.

The lookup is *valid* when the BPU's lookup valid is high and the
initialization sweep is not running (section Initialization sweep). An
invalid lookup gives no hit and an invalid record.

``CTRL.EN`` is sampled in i1 and carried with the lookup as its enable bit.

Prediction (i2)
---------------

The entry ``E_j`` of table ``j`` is the RAM's read data, except when table
``j``'s write port wrote row ``idx_j`` in the i1 cycle of the lookup
(section Write port). Then the RAM data is undefined and ``E_j`` is the
written entry for a write of the write buffer, or an entry of all zeros for
a write of the aging sweep.

Table ``j`` *hits* when the lookup is valid and ``E_j`` holds ``tag_j``,
the lookup's thread and a target other than zero. No entry therefore
provides for another thread. The provider ``P`` is the hitting table with
the highest number and the alternate ``A`` the next hitting table below it
(0 for none).

* With no hit there is no prediction.
* Otherwise the predicted target is the provider's, or the alternate's
  when the provider's ``conf`` is 0 and an alternate exists.

The hit, masked by the lookup's enable bit, and the predicted target are
registered at the end of i2 and drive the BPU in i3. The target is zero
whenever the registered hit is low, including a lookup with the enable
bit clear. The rest of the lookup is registered alongside for the record.

Records (i3)
------------

The predictor keeps one record per FTQ handle (64 records). When the BPU
allocates its s3 block (the allocation export, in i3 of the same block),
the record of that handle is written with the block's lookup and the
BPU's allocation fields:

=======  ======  =========================================================
Field    Width   Contents
=======  ======  =========================================================
EN       1       the lookup's enable bit
HIT      5       bit ``j-1``: table ``j`` hit
PROV     3       provider number, 0 for none
ALT      3       alternate number, 0 for none
IDX      45      ``idx_j``, 9 bits per table
TAG      60      ``tag_j``, 12 bits per table
CONF     10      ``conf`` of every ``E_j``, 2 bits per table
U        5       ``u`` of every ``E_j``
PTGT     47      target of ``E_P``, zero without a provider
ATGT     47      target of ``E_A``, zero without an alternate
USED     47      the BPU's final next PC of the block
IND      1       the block ends at an indirect slot
=======  ======  =========================================================

Field positions are in the include file (``HC_IR_*``). A record also has a
valid bit in a flop, cleared by reset. The allocation sets it to the
lookup's valid bit. A training read of the handle clears it. When both
meet on one handle in one cycle, the allocation wins: the record is
written and valid, and the training finds it invalid. A record is
therefore trained at most once per allocation, and never before it.

Training
--------

The BPU exports each retired block twice. In the cycle in which its FTQ
processes the retire (BPU u1) it sends the thread and handle, and two
cycles later (BPU u3) the outcome: whether the block's kept range ends at an
executed indirect branch (``ind``), whether that branch's target was
mispredicted (``misp``) and, if so, the correct target. The predictor
trains in four stages. For a retire presented to the BPU in cycle ``c``:

=====  ======  ===========================================================
Stage  Cycle   Work
=====  ======  ===========================================================
t1     c+1     The record of the handle is read and its valid bit cleared.
t2     c+2     The record is registered.
t3     c+3     The outcome arrives. Counters, aging count and the LFSR are
               updated and the packet is computed and registered. The
               packet's writes are pushed into the recent-write records.
t4     c+4     The packet is enqueued into the write buffer, or dropped if
               the buffer holds four packets at the start of the cycle.
=====  ======  ===========================================================

The record is read in t1, the cycle in which the BPU frees the handle,
because the BPU can allocate the handle again from the next cycle.

A training whose record is not valid trains nothing and increments
``NO_RECORD``. A valid record trains the tables when ``ind`` is set and
the record's EN bit is set. Let ``R`` be the record, ``t`` the thread and
the *actual target* ``X`` the outcome's target when ``misp`` is set, or
``R.USED`` otherwise.

Base entries
~~~~~~~~~~~~

The record was written at prediction time and can be stale. Each table
keeps recent-write records of its last four packet writes, newest first,
each holding the row and the whole 64-bit entry written. The *base
entry* ``B_j`` is the newest recent-write record of table ``j`` for row
``R.IDX_j``, or else the entry as the record has it: target ``R.PTGT`` for
``j = P``, ``R.ATGT`` for ``j = A`` and zero otherwise, tag ``R.TAG_j``,
thread ``t``, ``R.CONF_j`` and ``R.U_j``. For a table that neither
provided nor was the alternate, training uses only ``u`` of its base
entry.

Provider update
~~~~~~~~~~~~~~~

If ``P`` is not 0 and ``B_P`` still holds ``R.TAG_P``, thread ``t`` and a
target other than zero:

* ``conf`` steps up (saturating at 3) when ``B_P``'s target equals ``X``.
  Otherwise it steps down when above 0, and when it is 0 the target is
  replaced by ``X`` and ``conf`` stays 0.
* ``u`` is set when ``R.PTGT`` equals ``X`` and the alternate's target does
  not (no alternate, or ``R.ATGT`` differs from ``X``). It is cleared when
  ``R.PTGT`` differs from ``X`` and an alternate exists with ``R.ATGT``
  equal to ``X``. Otherwise it keeps its value.

The provider's entry is written, whole, when any of the three fields
changed. A provider whose base entry no longer holds its tag, thread or a
target changes nothing.

Allocation
~~~~~~~~~~

The block *attempts an allocation* when ``misp`` is set, ``P`` is below
5, and the provider did not hold the actual target (``P`` is 0 or
``R.PTGT`` differs from ``X``). In that last case only the confidence
choice was wrong, and a longer entry would not have helped.

The tables above ``P`` whose base entry has ``u`` 0 are the candidates.
The lowest is chosen, or the second lowest when there is one and
``lfsr[0]`` is set. The chosen entry is written whole: target ``X``, tag
``R.TAG_j``, thread ``t``, ``conf`` 0 and ``u`` 0. The attempt increments
``ALLOCS``, or ``ALLOC_FAIL`` when there is no candidate.

The LFSR is 16 bits, reset to ``0xB5AD``, and steps once per attempt as a
Galois LFSR: ``lfsr = (lfsr >> 1) ^ (lfsr[0] ? 0xB400 : 0)``. The choice
uses the value before the step, and the step happens whether or not the
packet is later dropped.

For example, a call through a vtable that alternates between two targets
with no other history misses in every table at first. The first
misprediction allocates in T1 (tables above 0 with ``u`` 0, the lowest
or, with ``lfsr[0]`` set, T2). Each later misprediction of that entry
lowers or replaces its target, and when T1 provides the wrong target with
a correct alternate absent, the next attempt allocates above it.

Packets
~~~~~~~

A packet holds at most one write per table (the provider update and the
allocation are always in different tables), each a whole 64-bit row at
row ``R.IDX_j``. A packet without a write is not enqueued, is not a drop
and is not counted. Each write of a packet is pushed into its table's
recent-write records at the end of t3, whether or not the packet is
later dropped, so a block trained in the next cycle sees it.

Counters
~~~~~~~~

At t3 every training adds to the counters of its thread ``t``: ``IND``
when ``ind`` is set and ``MISP`` when ``misp`` is set, whatever the
record. ``USED`` and ``OVERRIDES`` count at the allocation export: a
block that ends at an indirect slot and took the predictor's hit adds to
``USED`` of its thread, and a block whose indirect override flag is set
adds to ``OVERRIDES``. ``DROPPED`` counts at t4.

Write buffer
------------

The buffer is a FIFO of four packets. Only the oldest packet writes. In
each cycle after its enqueue cycle, each of its remaining writes goes to
its table unless the aging sweep takes that table's write port in that
cycle (section Write port). The packet leaves at the end of the cycle in
which its last write goes, and its place is free from the next cycle.

Buffered writes never wait for reads. A write to the row that a lookup
reads in the same cycle goes ahead, and i2 takes the written entry (section
Prediction). A thread that reads the same rows every cycle therefore
cannot starve training.

Write port
~~~~~~~~~~

Each table has one write port, which the buffer and the aging sweep share.
When both have a write for one table in a cycle, the table's priority bit
decides: the buffer writes when it is 0 and the sweep when it is 1, the
other waits, and the bit flips. When only one has a write, it writes and
the bit keeps its value. The five priority bits are cleared by reset.
Neither side loses the port twice in a row, so a buffered write waits at
most one cycle, the oldest packet leaves within two cycles of its first
write cycle, and an aging sweep row waits at most one cycle.

Aging
-----

While ``CTRL.AGE_EN`` is set, every training with ``ind`` set adds one to
the aging count at t3, whatever its record holds. When the count after the
add is ``2^AGE_PERIOD`` or more, it restarts at zero and a sweep starts in the next cycle, unless an aging sweep or the
initialization sweep is running in the cycle of the compare, in which case
the sweep is not started and the count still restarts.

Each table has its own row pointer, starting at row 0. In each cycle in
which the sweep gets a table's port, the pointer's row is written with
data 0 and a mask on bit 63 (``u``) only, and the pointer advances. A
table is done after row 511, and the sweep ends when all five are done. A
sweep is running up to and including the cycle of its last write, so it
takes between 512 and 1,024 cycles.

The write to row ``r`` of table ``j`` also clears ``u`` in every
recent-write record of table ``j`` for row ``r`` held at the start of that
cycle. A record pushed in that cycle, the packet computed in t3 in that
cycle (which reads the records as held at the start of the cycle) and the
packets in the buffer keep their values, so a later write of such a packet
can set the bit again.

Initialization sweep
--------------------

After every reset the sweep writes every row of the five tables with all
zeros, one row per cycle, rows 0 to 511. It starts in the first cycle
after the internal reset, which is the cycle before ``itp_ready`` rises,
and runs for 512 cycles, in which ``STATUS.SWEEP_BUSY`` is set. So
``STATUS.SWEEP_BUSY`` reads 1 in the first 511 cycles with ``itp_ready``
high, and the first valid lookup can come in the 512th. Every lookup in those cycles is invalid, so
a block read before the sweep's last write never hits and leaves an
invalid record. The buffer cannot hold a packet during the sweep, because
every record is invalid after reset.

In the integrated system the BPU's own sweep is longer (1,024 cycles) and
no thread is granted before it ends, so no lookup meets this sweep.

Reset
-----

The predictor and the BPU form one clock and reset domain. The
predictor's ``rst_n`` is the BPU's, synchronized on deassertion by a
two-flop synchronizer of its own. In simulation both internal resets end
in the same cycle, but when ``rst_n`` rises close to a clock edge the two
synchronizers can resolve a cycle apart. Nothing depends on the same
cycle, because every cross-block valid stays low until the BPU's own
1,024-cycle sweep has ended. A reset of one block alone is not supported. Every
cross-block signal goes from a flop of one block to logic of the other
within one cycle, and an asynchronous reset of one block would change
those signals between clock edges, so the other block could take half an
override or half a buffer entry. A reset of the domain in mid-traffic
resets both.

Every control flop is reset: the record valid bits, the i1 to i3 and t1
to t4 valids, the buffer, the recent-write record valids, the priority
bits, the aging count and sweep, the LFSR and the registers. The tables
and the record RAM hold random values after power-up. While in reset the
predictor reports no hit, ignores allocations and trainings, and its APB
port accepts no transfer. ``itp_ready`` rises one cycle after the internal
reset ends, as ``bpu_ready`` does.

The predictor judges no protocol errors. The BPU filters the retires that
it exports.
