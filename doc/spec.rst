Hogchoker-BPU specification
===========================

Hogchoker-BPU predicts one 32-byte fetch block per cycle for a four-thread
SMT RV64GC core. Each cycle the arbiter picks a thread, the BTB and the
bimodal base are read at that thread's PC, and one cycle later a fast
prediction gives the block's end, its branches and the next PC. The block
then passes two more stages and is written into the fetch-target queue
(FTQ), which the fetch unit drains. The backend reports branch outcomes
(resolve), redirects (flush) and retirements. A flush restores the
thread's history from the block's checkpoint, and a retirement trains the
tables through a small write buffer.

This page is the reference for the design and for the reference model.
Everything seen at the ports and registers is in the interface
specification (``interface.rst``). Numbers and field layouts are in
``rtl/include/hc_params.vh``, and the sizes and record widths that also
size module ports are in ``rtl/include/hc_widths.vh``.

The design has the arbiter, the BTB, the bimodal base, the per-thread
history buffer, the return stacks, the FTQ, training and the register
block, described first, and the seven tagged tables with their folded
histories, the TAGE override and aging, described in section Tagged
tables.

Terms
-----

Window
   An aligned 32-byte region, ``pc[47:5]``. Offsets inside a window count
   halfwords, ``pc[4:1]``, from 0 to 15.

Block
   The unit of prediction. It starts at any halfword of a window and ends
   at the first branch predicted taken, or at offset 15.

Slot
   One of the two branch records of a BTB entry. A slot holds an offset,
   a type, a compressed flag and a target.

Handle
   The index of the FTQ entry that holds a block, 0 to 63.

Thread ID
   ``tid``, 0 to 3.

Branch types are numbered as in the table below. Only conditional
branches use the direction predictor. Every other type is always taken.

====  ===============  =================================================
Code  Type             RISC-V instructions
====  ===============  =================================================
0     conditional      ``b*``, ``c.beqz``, ``c.bnez``
1     jump             ``jal``/``c.j`` with ``rd`` = ``x0``
2     call             ``jal`` with ``rd`` = ``x1`` or ``x5``
3     return           ``jalr``/``c.jr`` with ``rd`` = ``x0``, ``rs1`` = ``x1`` or ``x5``
4     indirect jump    any other ``jalr``/``c.jr`` with ``rd`` = ``x0``
5     indirect call    ``jalr``/``c.jalr`` with ``rd`` = ``x1`` or ``x5``
====  ===============  =================================================

Pipeline
--------

A block granted in cycle ``g`` moves through four stages.

=====  ======  ==============================================================
Stage  Cycle   Work
=====  ======  ==============================================================
s0     g       The arbiter grants one thread and drives its PC. The four
               BTB ways and the bimodal row are read.
s1     g+1     Tag and thread compare, slot order, directions, end offset
               and next PC (the fast prediction). The next PC returns to
               the s0 mux, so the same thread can be granted in ``g+1``.
               The thread's history buffer and path history take the
               block's bits at the end of the cycle. The tagged tables
               are read at hashes of the block's PC, thread, path and
               folded histories.
s2     g+2     Tag compare, provider and alternate, final directions and the
               final block. An override is registered at the end of s2.
s3     g+3     The block is written into the FTQ at the end of the cycle.
               An overridden block kills its thread's blocks in s1 and s2
               and redirects the thread.
=====  ======  ==============================================================

A taken branch that hits in the BTB therefore costs no bubble. The s1 to
s0 loop (RAM clock-to-output, compare, slot select, target mux, thread
mux, index, RAM setup) is the critical path of the block.

Arbiter
~~~~~~~

Each thread has a next PC, an active flag and an FTQ usage count. A
thread is eligible in cycle ``x`` when all of the following hold:

* it is active and the initialization sweep has finished,
* the FTQ is not processing a flush of that thread in ``x`` (a flush
  without protocol error presented in ``x-1``),
* its credit allows one more block (below).

Among eligible threads the arbiter grants round robin, starting after
the thread granted last (thread 0 first after reset). A thread that
stays eligible is granted within four cycles in which a grant is
possible. In a cycle that follows four blocked cycles of the write
buffer or the aging sweep (section Tagged tables, Write buffer) no
thread is granted and the round robin does not move. Such empty cycles
are at least five cycles apart, so a thread that stays eligible is
granted within five cycles, and an override that acts in an empty cycle
is granted in a later cycle and costs its thread more than two cycles.

The next PC of a thread is taken, in priority order, from a flush being
processed for it, from an override in s3 of its block, from the s1 fast
prediction of its block granted in the previous cycle, and from the held
value.

Credit
~~~~~~

Let ``U(t)`` be the number of FTQ entries that thread ``t`` holds plus
its blocks in s1, s2 and s3. A block granted in ``g`` counts from
``g+1``. An entry counts from the cycle after its allocation up to and
including the cycle in which it is freed. A killed block stops counting
in the cycle after the kill. Thread ``t`` may be granted in a cycle only if

* ``U(t) < 32``, and
* ``max(U(t)+1, 8) + sum over u != t of max(U(u), 8) <= 64``.

The second rule reserves eight entries for every thread, so a thread
that retires nothing (for example one waiting for an interrupt) can
never take the entries another thread needs to make progress. Together
the rules keep ``sum U <= 64``, so a block that reaches s3 always finds a
free entry.

Fast prediction (s1)
~~~~~~~~~~~~~~~~~~~~

The BTB set and tag, and the bimodal index, are hashed from the block's
start PC ``pc`` and its thread ID::

   btb_set  = pc[14:5] ^ {tid, 8'b0}
   btb_tag  = pc[26:15] ^ pc[38:27]
   bim_idx  = {pc[15:5] ^ pc[26:16], tid}
   bim_row  = bim_idx[12:4]       (bimodal RAM row)
   bim_ent  = bim_idx[3:0]        (entry in the row, bits 4*bim_ent+3 : 4*bim_ent)

A way hits when its entry is valid and its thread ID and tag match. If
several ways hit, the lowest hitting way is used alone. When the
predictor is disabled (``CTRL.PRED_EN`` = 0, sampled in s1) the
prediction treats every lookup as a miss, but the training snapshot
still records the true lookup (hit, way, valid bits and entry).

A slot of the hitting entry is *in the window* when it is valid and its
offset is at least the block's start offset ``pc[4:1]``. The slots in
the window are taken in offset order. Should both slots hold the same
offset, slot 1 is ignored. Each slot's direction is taken for a
non-conditional type. For a conditional slot it is bit 1 of the bimodal
counter of that slot (counter 0 is entry bits 1:0 and belongs to slot
0, counter 1 is bits 3:2 and belongs to slot 1).

The first slot in offset order that is taken ends the block. Then

* the end offset is that slot's offset, the block is taken and the next
  PC is the slot's target (for a return with ``CTRL.RAS_EN`` set, the top
  of the thread's return stack, see Return stacks),
* otherwise the end offset is 15, the block is not taken and the next
  PC is the start of the next window, ``{pc[47:5] + 1, 5'b0}``.

A slot target is rebuilt from the slot's low target bits and its region
delta::

   target[47:21] = pc[47:21] + {0 for 00, +1 for 01, -1 for 11}
   target[20:1]  = slot target bits
   target[0]     = 0

Delta code 10 marks an indirect slot (type 4 or 5) whose target lies out
of the BTB's reach. Its target is the start of the next window,
``{pc[47:5] + 1, 5'b0}``, and the indirect-target predictor can replace it
in s3 (section Indirect-target predictor port). The code alone decides this.
A not-taken mispredict record rewrites only the type and compressed flag of
its slot (section BTB update), so a far slot can end up with another type,
and it keeps the next window as its target. The one exception is a far
slot that has become a return: with ``CTRL.RAS_EN`` set it takes the top
of the thread's return stack, as every return does. A correct backend
never reports a return as not taken, so only a malformed record gets
there.

The slots of the block are the slots in the window whose offset is at
most the end offset. These are the slots reported at the fetch-target
port, in offset order. The offset, type and direction fields of a slot
that is not valid are zero, at the port and in the FTQ bundles.

History
~~~~~~~

Each thread has a 1,024-bit circular history buffer ``ghist``, a 10-bit
head pointer ``head`` and a 16-bit path history ``path``. Pushing bit
``b`` writes ``ghist[head] = b`` and then increments ``head`` (modulo
1,024). The newest bit is therefore ``ghist[head-1]``.

In s1 the block pushes one bit per conditional slot of the block, in
offset order: 0 for a not-taken slot and 1 for the taken one. A block
pushes 0, 1 or 2 bits. If the block is taken (any type), the path
history shifts in two bits of the taken branch's address
``bpc = {pc[47:5], end_offset, 1'b0}``::

   path = {path[13:0], bpc[2:1] ^ bpc[6:5]}

The checkpoint of a block holds ``head`` and ``path`` as they were
before the block's own bits.

Return stacks
~~~~~~~~~~~~~

Each thread has a 16-entry circular return stack of return addresses
(``pc[47:1]``) and a 4-bit pointer ``ras_ptr`` to the top entry. The top
value is ``ras[ras_ptr]``. Reset and a restart flush clear the pointer
and every entry of the thread to zero.

In s1 a block whose first taken slot is a call or an indirect call
pushes its return address: ``ras_ptr`` increments (modulo 16) and the
new top becomes ``bpc + 2`` for a compressed slot or ``bpc + 4``
otherwise, with ``bpc`` the slot's address. A block whose first taken
slot is a return pops: ``ras_ptr`` decrements (modulo 16). When
``CTRL.RAS_EN`` is set the return's predicted target is the top value
before the pop, otherwise it is the slot's BTB target. The stack is
updated in both cases. A block performs at most one stack operation,
because calls and returns are always taken and end the block. With
``CTRL.PRED_EN`` clear no slot is used, so no block touches the stack.

There is no full or empty state. A push on a full stack overwrites the
oldest entry, and a pop below the oldest entry wraps and predicts
whatever that entry holds. Returns deeper than 16 therefore mispredict
and are repaired by their flush.

The checkpoint of a block holds ``ras_ptr`` and the top value before the
block's own operation. A flush of block ``B`` at offset ``o`` restores
``ras_ptr`` and writes the checkpointed top value back into
``ras[ras_ptr]``. A mispredict flush that is taken and of type call or
indirect call then pushes the return address
``{start_pc[47:5], o, 1'b0} + (fl_rvc ? 2 : 4)``, and one of type return
pops. Replay and not-a-branch flushes do nothing more. Slots before
``o`` are not-taken conditionals and do not touch the stack.

``CTRL.RAS_EN`` is sampled in s1 like ``PRED_EN`` and applies to every
block granted in or after the cycle of the write's access phase.

Kills
~~~~~

A flush without protocol error presented in cycle ``c`` is processed in
``c+1``. In ``c+1`` the thread's blocks in s1, s2 and s3 (granted in ``c``, ``c-1`` and ``c-2``)
are killed: they never reach the FTQ and return their credit. Blocks
granted earlier are in the FTQ by then and are discarded there. The
thread is not granted in ``c+1`` and may be granted again from ``c+2``,
with its repaired history and the redirect PC. The history push and the
return-stack operation of the killed s1 block in ``c+1`` do not happen,
because the repair wins over them. A flush with a protocol error kills nothing.

Fetch-target queue
------------------

The FTQ has 64 entries shared by the four threads. A free bitmap holds
the free entries. The block in s3 takes the lowest-numbered free entry.
An entry freed in cycle ``x`` (by a retire or by a flush discard) can be
allocated from ``x+1``. Every thread keeps a ring of its entries in
program order with three positions: tail (next allocation), fetch (next
block to present) and head (oldest block, next to retire).

Each entry holds, split by reader so that every part is a one-read,
one-write RAM:

============  =============================================  ============  =================
Part          Contents                                       Written       Read
============  =============================================  ============  =================
Payload       start PC, end offset, taken, next PC, slots    s3            fetch side
Checkpoint    ``head``, ``path``, start PC, both slots'      s3            flush
              valid, offset, type, compressed flag and
              direction
Snapshot      BTB hit, hit way, valid bits of the four       s3            retire
              ways, hit entry (77 bits), bimodal entry,
              physical slot of each block slot, and the
              tagged part (section Tagged tables)
Flush record  kind, offset, type, compressed flag, taken,    flush         retire
              redirect PC
============  =============================================  ============  =================

Flops per entry hold the allocation state (valid, thread, fetched), a
resolved bit and a taken bit for each block slot, and the cut (valid,
offset, inclusive).

Fetch side
~~~~~~~~~~

The fetch side presents one block per cycle. The payload is read from a
RAM, so the thread and block for a cycle are chosen in the cycle before,
round robin among threads that have blocks not yet transferred and whose
``ft_hold`` bit is low in that earlier cycle. The blocks of one thread
are presented in program order. A block is transferred when ``ft_valid``
and ``ft_ready`` are both high. A block written into the FTQ at the end
of cycle ``x`` can be presented from ``x+2`` at the earliest. A thread
whose ``ft_hold`` rises in the cycle it is presented leaves the port
empty in that cycle. The testbench does not
predict the thread order on the port, only each thread's program order. ``ft_valid`` is never high while ``ft_hold`` of the
presented thread is high, so a block that was presented but not taken
can be withdrawn and presented later.

Port processing
~~~~~~~~~~~~~~~

The FTQ processes the resolve, flush and retire of cycle ``c`` in
``c+1``, in that order. A transaction is judged against the state left
by the transactions before it in that order, so a retire whose block a
same-cycle flush discarded (a restart, for example) is a protocol
error. The backend therefore presents the retire of a thread's last
good block before, not with, the restart that follows a trap. A handle is *live* for thread ``t`` in cycle
``c`` when its entry is allocated to ``t``, its block was transferred on
the fetch-target port in ``c`` or earlier, and no earlier retire or
flush removed it.

Resolve
   A resolve of a live handle at an offset that equals the offset of one
   of the block's slots sets that slot's resolved bit and records the
   taken bit. A resolve at any other offset, or at an offset outside the
   block's cut, changes nothing and is not an error.

Flush
   A mispredict, replay or not-a-branch flush of a live handle:

   * discards every younger block of the thread and frees its entry,
   * sets the cut of the named block: inclusive of the offset for a
     mispredict or not-a-branch flush, exclusive for a replay,
   * clears the resolved bits of slots outside the new cut,
   * stores the flush record (kind, offset, type, compressed flag,
     taken, redirect PC), replacing an earlier record of the block,
   * sets the thread's tail and fetch positions just after the named
     block,
   * repairs the thread's history and PC (below).

   A restart flush ignores the handle. It discards every block of the
   thread, clears its history buffer, head and path to zero, makes the
   thread active and sets its PC to the redirect PC.

Retire
   A retire of the thread's oldest live block frees its entry and sends
   it to training. The entry's resolved bits, taken bits, cut and flush
   record are those after the same cycle's resolve and flush.

The backend names an offset inside the block's kept range: at or after
the start offset, at or before the end offset, and inside an earlier
cut of the block. The design does not check this, and a flush outside
that range is applied as described (the cut moves to the new offset).

Every block that the backend received and that was not discarded must
be retired, in order, including a block left empty by a replay at its
start offset (with a count of 0).

A slot is *inside the cut* when the block has no cut, or its offset is
at most the cut offset (inclusive cut) or below it (exclusive cut).

Protocol errors
~~~~~~~~~~~~~~~

A resolve, mispredict, replay or not-a-branch flush, or retire whose
handle is not live for its thread sets ``STATUS.ERR_HANDLE``. A retire
of a live handle that is not the thread's oldest block sets
``STATUS.ERR_ORDER``. The transaction changes nothing else, and the
protocol-error counter increments once per erroneous transaction.

Flush repair
------------

A flush of block ``B`` at offset ``o`` rebuilds the thread's history from
``B``'s checkpoint in the processing cycle:

#. ``head`` and ``path`` are restored from the checkpoint.
#. For each checkpointed conditional slot of ``B`` with offset below
   ``o``, in offset order, its direction as predicted is pushed.
#. For a mispredict flush whose type is conditional, the flush's taken
   bit is pushed. A replay or not-a-branch flush pushes nothing for the
   offset.
#. For a mispredict flush that is taken, ``path`` shifts in the branch
   address bits as in s1, with ``bpc = {start_pc[47:5], o, 1'b0}``.
#. The return stack is repaired as described in Return stacks.
#. The thread's next PC becomes the flush's redirect PC.

Bits of the history buffer beyond the restored ``head`` keep their old
values. They are older than 1,024 pushes from any later reader's view or
are overwritten before they are read.

Training
--------

hc_upd trains one retired block per cycle in three stages. For a retire
presented in cycle ``c``:

=====  =======  ==========================================================
Stage  Cycle    Work
=====  =======  ==========================================================
u1     c+1      The FTQ reads the entry (snapshot, flush record and flops)
                and frees it.
u2     c+2      The packet is computed.
u3     c+3      The packet is enqueued into the write buffer, or dropped
                if the buffer holds four packets at the start of the cycle.
=====  =======  ==========================================================

A packet holds at most one BTB write, one bimodal write and one write
per tagged table. A packet with no write is not enqueued, is not a drop
and is not counted.

Recent rows
~~~~~~~~~~~

The snapshot was read at prediction time and can be stale. For each table
hc_upd keeps the last eight writes of accepted packets to that table,
newest first (BTB: set, way and a full 77-bit entry; bimodal: the 13-bit
index and a 4-bit entry). The entry kept is the base the packet was
computed from (the view below, or the bimodal base entry) with the
written fields replaced, which may differ from the RAM in fields the
view did not know. A packet
computed in u2 sees every packet accepted earlier, including the one
accepted in the same cycle. A dropped packet leaves no record. When
several records match, the newest is used.

BTB view
~~~~~~~~

For the block's set ``S``, the view of way ``w`` is the newest record
for ``(S, w)`` if there is one. Otherwise it is the snapshot entry if
``w`` is the snapshot's hit way, or an entry whose valid bit is the
snapshot's valid bit of ``w`` and whose other fields match nothing.

The *window way* is the lowest way whose view is valid and holds the
block's thread ID and tag.

BTB update
~~~~~~~~~~

The flush record decides the BTB write. Let ``o``, ``type``, ``rvc``,
``taken`` and ``target`` be its fields. A target is *storable* when
``target[47:21] - start_pc[47:21]``, computed modulo 2^27, is 0, 1 or
2^27-1 (delta 00, 01 or 11).

A taken record of type 4 or 5 whose target is not storable is stored as a
*far* slot: delta 10 and target bits zero. Every rule below treats it as
storable with those delta and target bits, and compares a slot's target
as its delta and target bits. A far slot whose record repeats with
another far target is therefore not written again. Other types are never
stored with delta 10, since direct jumps, calls and branches always
reach their targets and returns are predicted by the return stacks.

Not-a-branch record
   If the window way exists and a valid slot at offset ``o`` is in its
   view (slot 0 when both slots are at ``o``), that slot's valid bit is
   cleared (mask: the slot's valid bit). The mispredict rules below take
   the same slot.

Mispredict record, slot at ``o`` exists in the window way's view
   If the record is not taken and its type or compressed flag differ
   from the slot's, type and compressed flag are written (mask: those
   two fields). If the record is taken and its type, compressed flag or
   target differ from the slot's (target rebuilt as in s1), then type,
   compressed flag, delta and target bits are written if the target is
   storable (mask: those four fields), and the slot's valid bit is
   cleared if it is not (mask: the valid bit). The comparison for a far
   target is against delta 10 and target bits zero. Returns are retargeted
   like any other type, so that they still predict well with
   ``CTRL.RAS_EN`` clear.

Mispredict record, taken, no slot at ``o``, window way exists, storable
   The first invalid slot of the view (slot 0, then slot 1) is written.
   If both are valid and exactly one of them is a *window loop*, the
   other slot is replaced. Otherwise the slot with the larger offset is
   replaced, and slot 1 on equal offsets. The whole slot is written
   (valid, offset, type, compressed flag, delta, target; mask: that
   slot's 31 bits).

   A window loop is a conditional slot whose target, rebuilt as in s1
   with the block's start PC, lies in the block's window at or before
   the slot's own offset (delta 00, target bits 19:4 equal to
   ``start_pc[20:5]``, target bits 3:0 at most the slot offset). The
   offsets from the target offset up to, but not including, the slot
   offset are the loop body. The slot is not a window loop when the
   other slot of the view, or the branch being inserted, has a type
   other than conditional and an offset in the loop body, because that
   branch always leaves the loop.

   We keep a window loop because its next iteration starts in the same
   window right after the flush, before a retired insertion can reach
   the table, so replacing it costs a mispredict on every iteration
   until it is inserted again. For example, with slots at 0x10162 (a
   forward branch) and 0x10172 (back to 0x10164), a taken miss of the
   conditional at 0x1016c replaces the slot of 0x10162. A conditional at
   0x1014c back to 0x10148 is not a window loop while the other slot
   holds a jump at 0x1014a.

Mispredict record, taken, no window way, storable
   A new entry is allocated in the lowest way whose view is invalid, or
   else in way ``lfsr[1:0]``. The whole entry is written: valid, thread
   ID, tag, slot 0 as above, slot 1 invalid (mask: all 77 bits). The
   LFSR advances once for every such allocation, whether or not the
   packet is later dropped.

In every other case (replay record, no record, not-taken branch without
a slot, target not storable for an insert) nothing is written to the
BTB.

The LFSR is 16 bits, reset to ``0xACE1``, and advances as a Galois LFSR:
``lfsr = (lfsr >> 1) ^ (lfsr[0] ? 0xB400 : 0)``. The victim uses the
value before the advance.

Bimodal update
~~~~~~~~~~~~~~

The base entry is the newest bimodal record for the block's 13-bit
index, or else the snapshot's bimodal entry. Then:

* every conditional block slot (type from the snapshot) that is resolved
  and inside the cut moves its counter one step toward its outcome,
  saturating at 0 and 3,
* when the BTB update writes a new slot (insert or allocation) with type
  conditional, that slot's counter is set to 2 (weakly taken), and this
  wins over the step above.

Counter ``i`` belongs to physical slot ``i`` of the BTB entry. The write
covers only counters whose value changed (two mask bits per counter). If
none changed there is no bimodal write.

Statistics
~~~~~~~~~~

At u2 every retired block adds to its thread's counters:

* retired instructions: the retire's instruction count,
* retired conditional branches: the block's conditional slots that are
  resolved and inside the cut, plus one if the flush record is a
  conditional mispredict at an offset without a block slot,
* retired conditional mispredictions: one if the flush record is a
  mispredict of type conditional.

A not-taken conditional branch that the BTB does not hold is not seen
by the predictor and is not counted.

Write buffer
~~~~~~~~~~~~

The buffer is a FIFO of four packets. Only the oldest packet issues
writes. In each cycle after its enqueue cycle, each of its remaining
writes goes to its table unless the prediction in s0 reads the same row
of that table in that cycle (for the BTB, the same set; for a tagged
table the s1 read, section Tagged tables). The packet
leaves at the end of the cycle in which its last write goes, and its
place is free from the next cycle. A write therefore never meets a read
of the same row, and reads never see the buffer. The wait for a read is
bounded as described in section Tagged tables, Write buffer (tagged
tables), which applies to the BTB and bimodal writes too.

Indirect-target predictor port
------------------------------

The BPU exports its s1 lookup, its allocations and its retired blocks to
the indirect-target predictor (hc_itp, specified in the indirect-target
predictor specification) and takes the predictor's target in s3. The
ports are listed in the BPU interface, section Indirect-target predictor
port. With ``itp_hit`` held low the BPU behaves as without the predictor,
apart from the far slots of section BTB update.

Lookup export (s1)
   In every cycle in which the tagged tables are read (a block in s1,
   including one killed in that cycle), the BPU drives ``itp_lk_valid``
   high with the block's thread, start PC, the thread's pre-block folded
   histories (the vector that hc_tage hashes) and path history.

Indirect end (s2)
   The final block *ends at an indirect slot* when it is taken and its
   taken slot has type 4 or 5. This flag is registered with the final
   block at the end of s2.

Target and override (s3)
   For a block in s3 that ends at an indirect slot while ``itp_hit`` is
   high, the final next PC is ``itp_target``, and the block has an
   *indirect override* when ``itp_target`` differs from the final next PC
   of s2 (the BTB target, the return-stack top, or the next window for a
   far slot). A block with a TAGE override, an indirect override or both
   is overridden once, exactly as in section Override (s3): same kill,
   history and return-stack restore, ``OVERRIDES`` increment and
   two-cycle cost, with the final next PC as the thread's next PC. The
   final block's end, slots and history bits do not change, because only
   the target differs. A flush repair of the thread in s3 wins over
   either kind, and the block is killed. The payload written into the FTQ
   carries the final next PC.

Allocation export (s3)
   When the s3 block is written into the FTQ, ``itp_al_valid`` is high
   with its thread, handle, the ends-at-indirect flag, the indirect
   override flag (set for an indirect override whether or not the block
   also has a TAGE override) and the final next PC.

Retire export (u1)
   In the cycle in which the FTQ processes a retire without protocol
   error (u1), ``itp_rt_valid`` is high with its thread and handle.

Outcome export (u3)
   Two cycles later ``itp_oc_valid`` is high, from flops loaded at the
   end of u2, with the block's outcome:

   * ``itp_oc_misp`` is set when the flush record is a mispredict of type
     4 or 5, and ``itp_oc_target`` is then its redirect PC (zero
     otherwise),
   * ``itp_oc_ind`` is set when ``itp_oc_misp`` is set, or when the block
     has no flush record and the final block ended at an indirect slot.

   A block with a flush record of another kind or type has
   ``itp_oc_ind`` clear, because its kept range does not end at an
   executed indirect branch.

   While ``itp_oc_valid`` is low, in reset too, ``itp_oc_ind``,
   ``itp_oc_misp`` and ``itp_oc_target`` are zero.

Tagged tables
-------------

Seven tagged tables T1 to T7 sit above the bimodal base. Each is looked
up with its own length of global history, and the longest one that
holds the block's tag and thread gives the direction of the block's
conditional slots. The fast prediction of s1 uses the bimodal base only,
so when the tagged tables disagree with it the block is corrected in s3
and the thread loses two cycles.

Tables and entries
~~~~~~~~~~~~~~~~~~

Tables T1 to T7 use the global history lengths 5, 11, 25, 57, 127, 285
and 640. Each holds 2,048 entries of 22 bits, two entries to a 44-bit
row (1,024 rows). The entry with index bit 0 clear sits in row bits 21:0.

=====  =====  ===============================================
Bits   Field  Meaning
=====  =====  ===============================================
2:0    ctr0   3-bit counter of physical slot 0, taken at 4 or more
5:3    ctr1   3-bit counter of physical slot 1
7:6    u      useful counter
19:8   tag    partial tag
21:20  tid    thread ID
=====  =====  ===============================================

The initialization sweep writes every entry with tag 0, thread 0,
``u`` 0 and both counters at 3 (weakly not taken), so every row reads
``0x0000_06C0_001B`` after it.

Each thread also has a 4-bit use-alternate counter, reset to 8, and kept
by a restart flush. It is
held by the training unit and read by the prediction in s2.

Folded histories
~~~~~~~~~~~~~~~~

With ``h[j] = ghist[head-1-j]`` the thread's history, newest first, the
fold of width ``W`` and length ``L`` is::

   F(W, L) = XOR over j = 0 .. L-1 of (h[j] << (j mod W))

Each thread keeps, for every table ``i``, an index fold ``FI(11, L_i)``
and two tag folds ``FT1(12, L_i)`` and ``FT2(11, L_i)``, 21 registers in
all. A push of bit ``b`` updates each fold in place::

   F' = rotl_W(F, 1) ^ b ^ (o << (L mod W))

where ``o = h[L-1]`` is the bit that leaves the window, read from the
buffer at ``head - L`` before the push. A block that pushes two bits
applies this twice, the second time with ``o`` read at ``head + 1 - L``.
The s1 block reads its 14 outgoing bits and keeps them, with its
pre-block folds, until s3, so that an override can recompute the folds
without reading the buffer.

Every fold equals a fresh fold of its thread's history at the start of
every cycle, except in the cycle after a flush repair of the thread. A
flush presented in ``c`` restores ``head`` and pushes the corrected bits
in its processing cycle ``c+1``. In the same cycle the newest 640 bits
of the repaired history (the buffer rotated at the restored ``head``,
with the repair's own bits in front) are registered, and in ``c+2``
fixed XOR trees recompute all 21 folds of the thread from them, so the
block granted in ``c+2`` hashes with repaired folds in its s1. We split
the refold this way because the thread mux, the 1,024-bit rotate and
the XOR trees do not fit one cycle together. A restart flush clears the
folds with the buffer.

Hashes and read (s1)
~~~~~~~~~~~~~~~~~~~~

In s1 the block's start PC, thread and pre-block folds and path give,
for table ``i`` (1 to 7)::

   idx_i = pc[15:5] ^ pc[26:16] ^ FI_i ^ rotl11(path[10:0], i-1) ^ {tid, 9'b0}
   tag_i = pc[16:5] ^ pc[28:17] ^ FT1_i ^ {FT2_i, 1'b0}

Row ``idx_i[10:1]`` of every table is read whenever a block is in s1,
including a block that is killed in that cycle. The entry is the half of
the row that ``idx_i[0]`` selects. A table write never meets this read
on the same row (Write buffer), so the read returns the table as written
up to the end of the grant cycle.

Prediction (s2)
~~~~~~~~~~~~~~~

Table ``i`` hits when the selected entry holds ``tag_i`` and the block's
thread ID, so no entry provides for another thread. The provider is the
hitting table with the longest history and the alternate is the next
hitting table below it, or the bimodal base when there is none.

The window slots of the block are the slots in the window as defined for
s1 (valid, at or after the start offset, in offset order, slot 1 dropped
on an equal offset), before the block is cut at its end. For each
conditional window slot, on the counters of its physical slot:

* the provider predicts taken when its counter is 4 or more, and the
  alternate likewise (for the bimodal base, bit 1 of the slot's 2-bit
  counter),
* a provider is *new* when its counter is 3 or 4 and its ``u`` is 0,
* the final direction is the alternate's when the provider is new and
  the thread's use-alternate counter, read in s2, is 8 or more. It is
  the provider's otherwise, and the bimodal direction when no table
  hits.

``CTRL.TAGE_EN`` is sampled in s1 and carried with the block. With it
clear the final direction is the bimodal direction. Non-conditional
slots are always taken. A block without a BTB hit, or predicted with
``PRED_EN`` clear, has no window slots and its final block is its fast
block.

The final block is rebuilt from the window slots with the final
directions, exactly as in s1: the first taken slot ends it with its
target as the next PC (a return with ``RAS_EN`` set takes the same
return-stack top that s1 used), and without a taken slot the block ends
at offset 15 with the next window as its next PC. The slots of the final
block are the window slots up to its end offset. The payload,
checkpoint and snapshot written into the FTQ describe the final block.

The block is *overridden* when the final end offset or taken bit differs
from the fast prediction. The final block and the override flag are
registered at the end of s2.

Override (s3)
~~~~~~~~~~~~~

An overridden block acts in s3 (cycle ``g+3`` for a block granted in
``g``), unless a flush repair of its thread is processed in that cycle,
in which case the block is killed like any other:

* the final block is written into the FTQ and the ``OVERRIDES`` counter
  increments,
* the thread's blocks in s1 and s2 (granted in ``g+2`` and ``g+1``) are
  killed and return their credit. Their history push and return-stack
  operation in s1 do not happen, because the override wins over them,
* the thread's ``head``, ``path`` and folds are restored to the block's
  pre-block values and advanced by the final block's history bits and
  path bits, with the outgoing bits kept from s1. The final bits are
  written into ``ghist`` from the checkpointed ``head`` on,
* the return stack is restored from the checkpoint (pointer, and the top
  value written back) and the final block's call or return is applied
  as in s1,
* the final next PC becomes the thread's next PC, and the thread can be
  granted with it in ``g+3``.

An override therefore costs the thread two cycles. For one thread a
repair wins over an override, and an override wins over an s1 update.
An override and a repair of different threads in one cycle both act.

Snapshot (tagged part)
~~~~~~~~~~~~~~~~~~~~~~

The snapshot adds, for every table, the index ``idx_i``, the tag
``tag_i`` and the entry as read, and for the block the ``TAGE_EN`` bit,
the hit vector, the provider number (0 for none) and the alternate
number (0 for the bimodal base). For each block slot it adds the
provider and alternate directions, the new-provider bit and the final
direction, all zero for a slot that is not conditional. The lookup is
recorded whatever ``TAGE_EN`` says. Field positions are in the include
file (``HC_SN_*``).

Training (tagged tables)
~~~~~~~~~~~~~~~~~~~~~~~~

A block whose snapshot has ``TAGE_EN`` clear trains the BTB and the
bimodal base only, as in section Training. Otherwise hc_upd trains the
tagged tables in u2. Like the BTB and bimodal, each tagged table has
recent-row records of the last eight accepted writes, keyed by the
11-bit index and holding the full 22-bit entry. The *base entry* of
table ``i`` is the newest record for ``idx_i``, or else the snapshot
entry.

Each conditional block slot that is resolved and inside the cut is then
trained, slot 0 first, and slot 1 on the entries that slot 0 left. Let
``P`` be the provider, ``A`` the alternate, ``taken`` the slot's outcome
and the slot's counter that of its physical slot.

#. Provider. If ``P`` is not 0 and its base entry still holds ``tag_P``
   and the thread, its counter steps toward the outcome (0 to 7). When
   the snapshot's provider and alternate directions differ, its ``u``
   steps up if the provider direction equals the outcome and down
   otherwise (0 to 3), and if the provider was new the thread's
   use-alternate counter steps up if the alternate direction equals the
   outcome and down otherwise (0 to 15). A provider whose base entry no
   longer holds its tag and thread changes nothing here.
#. Bimodal. The bimodal counter steps (section Bimodal update) only when
   ``P`` is 0.
#. Allocation. When the final direction differs from the outcome and
   ``P`` is below 7, the block *attempts an allocation*, unless the
   snapshot marks the provider as new and its provider direction equals
   the outcome (even when the provider's base entry no longer holds its
   tag). In that
   case only the use-alternate counter was wrong, and a longer entry
   would not have helped. The tables
   above ``P`` whose base entry has ``u`` 0 are the candidates. The
   lowest is chosen, or the second lowest when there is one and
   ``lfsr[2]`` is set. The chosen entry is written whole: ``tag_i``, the
   thread, ``u`` 0, the slot's counter at 4 if taken or 3 if not, and
   the other counter at 3. With no candidate, ``u`` steps down in every
   table above ``P``.

The use-alternate counter computed in u2 is written at the end of u3
under ``train_valid_u3``, whether or not the packet is later dropped, and is forwarded from the u3 flops until then.
A block in s2 in the cycle after u2 therefore sees the new value. The
LFSR of section BTB update steps once for a block that allocates a BTB
entry or attempts a tagged allocation. The step is taken and forwarded
in the same way, and every choice in the block uses the value before
the step.

A packet holds at most one write per tagged table, at row
``idx_i[10:1]`` in the half that ``idx_i[0]`` selects. The write is
masked to the fields whose final value differs from the base entry
(each counter, ``u``), so a counter that slot 0 raised and slot 1
lowered is not written. An allocation always writes all 22 bits of the
entry, even when they equal the base entry. Any other table whose base
entry did not change gets no write. The record pushed for a table is
the base entry with the written fields replaced. The use-alternate
counter steps only under the condition of step 1 that the provider and
alternate directions differ.

Write buffer (tagged tables)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A buffered write to a tagged table waits in any cycle in which a block
in s1 reads the same row of that table. Otherwise the rules of section
Write buffer apply unchanged: only the oldest packet writes, each of its
writes goes when its row is free, and it leaves with its last write.

Each tagged table has one write port, which the buffer and the aging
sweep share. A write of the oldest packet or of the sweep *can go* in a
cycle when no block in s1 reads its row. When both can go in one table,
the table's priority bit decides: the buffer writes when it is 0 and
the sweep when it is 1, the other waits, and the bit flips. When only
one of them can go, it writes and the bit keeps its value. The seven
priority bits are cleared by reset. For example, a sweep row that lost
the port to the buffer gets it the next time the two meet, so neither
side loses twice in a row.

Every wait is bounded. A cycle is *blocked* when a write of the oldest
packet, or a write of the aging sweep, waits for a read of its row. A
write that waits only because the other side won the port does not make
the cycle blocked. A cycle without a grant because no thread is
eligible does not restart the count by itself.
After four consecutive blocked cycles the arbiter grants nothing in the
next cycle (the request is registered). With no grant in cycle ``x``
there is no s0 read in ``x`` and no s1 read in ``x+1``, so in ``x+1``
every waiting write can go. The count of blocked cycles restarts after
each such empty cycle and whenever a cycle is not blocked.

A write of the oldest packet therefore waits at most six cycles for
reads. A tagged write of the oldest packet, and a row of the aging
sweep, can also lose one meeting with the other side, before or in the
read-free cycle, so each waits at most twelve cycles in all.

Aging
~~~~~

Retired conditional branches (the statistic of section Statistics) are
counted at u2 while ``CTRL.AGE_EN`` is set. The count is compared only
when a block adds to it: if the sum reaches ``2^AGE_PERIOD`` or more,
the count restarts at zero and a sweep starts in the next cycle, unless
one is running in the cycle of the compare, in which case the sweep is
not started and the count still restarts. The first sweep after reset
clears the high ``u`` bit (bit 7 of each entry), the next one the low
bit (bit 6), and so on in turn.

Each table has its own row pointer, starting at row 0. In each cycle in
which the sweep gets the table's port (Write buffer, above), the
pointer's row is written with data 0 and a mask
on the column bit of both entries, and the pointer advances. A table is
done after row 1,023, and the sweep ends when all seven are done. A
sweep is running up to and including the cycle of its last write. The
write to row ``r`` of table ``i`` also clears the column bit in every
recent-row record of table ``i`` whose index lies in row ``r`` and that
was held at the start of that cycle. A record pushed in that cycle, a
packet computed in u2 in that cycle and the packets already in the
buffer keep their values, so a later write of such a packet, or of a
block trained from its snapshot, can set the cleared bit again.

A row waits at most twelve cycles for its write, so a sweep ends within
12,288 cycles of its start. A sweep that meets no reads of its rows and
no buffered writes of its tables takes 1,024 cycles.

Initialization sweep
--------------------

After every reset the sweep writes every row of every table, one row per
cycle, rows 0 to 1,023: every BTB way row with all zeros (invalid),
bimodal rows 0 to 511 with every counter at 1 (``0x5555...``), and
every row of the seven tagged tables with ``0x0000_06C0_001B``. It takes
1,024 cycles and starts in the first cycle after the internal reset,
which is the cycle before ``bpu_ready`` rises. So ``STATUS.SWEEP_BUSY``
reads 1 in the first 1,023 cycles with ``bpu_ready`` high, and the first
grant can come in the 1,024th.
During the sweep ``STATUS.SWEEP_BUSY`` is set, no thread is granted, the
write buffer is empty (nothing can retire) and flushes are accepted, so a
restart flush during the sweep activates its thread, which is first
granted after the sweep.

Reset
-----

There is one clock and one active-low asynchronous reset ``rst_n``,
synchronized on deassertion by a two-flop reset synchronizer. Every
control flop is reset. The tables hold random values after power-up and
are cleared by the sweep. ``bpu_ready`` rises in the first cycle in
which the resolve, flush and retire ports and APB are accepted. Before
that, ``ft_valid`` and ``apb_pready`` are low and the input ports are
ignored.

Unknown values after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

The RAMs and the data flops without reset hold unknown values until they
are written, and a gate-level simulation from unknown state sees them as
X. Synthesis is free to drop a valid from logic that is already zero
whenever the valid is low, for example a write valid that ANDs the train
valid with a compare of the snapshot entry against its own trained copy.
A 0 on the valid then no longer masks unknown read data. Where read data
can reach a control flop this way, we gate it with a valid flop of its
own next to the control flop, which synthesis cannot merge with the
logic behind it.

The table lists the paths from storage that may be unwritten to control
state. The history buffers, the return stacks and the FTQ entry flops are
reset, so they are not on it.

=========================================  ==========================================  ========================================================================
Source                                     Control state reached                       Why it stays known
=========================================  ==========================================  ========================================================================
FTQ snapshot and flush-record RAMs         write buffer count, pointers and pending    ``train_valid_u3`` (reset, loaded from ``train_valid_u2``) gates the u3
                                           bits, recent-row valids, enqueue and drop   packet, the per-table enqueue valids and every recent-row push.
FTQ snapshot and flush-record RAMs         use-alternate counters, allocation LFSR     The u2 change is kept in u3 flops and written at the end of u3 under
                                                                                       ``train_valid_u3``. It is forwarded until then, so s2 and the next u2
                                                                                       still see it in the cycle after u2.
FTQ snapshot and flush-record RAMs         hc_regs counters, aging branch count        Every term of ``stat_cond`` and ``stat_misp`` is a product with
                                                                                       ``train_valid_u2`` that the read data does not bypass, and both counters
                                                                                       add only under ``stat_valid``.
FTQ snapshot and flush-record RAMs         ``itp_oc_ind``, ``itp_oc_misp``,            The u3 outcome flops are reset, and each loads a product with
                                           ``itp_oc_target`` (predictor training)      ``train_valid_u2``. ``itp_oc_valid`` (reset, loaded from
                                                                                       ``train_valid_u2``) qualifies them, and the predictor reads them only
                                                                                       under it.
FTQ checkpoint RAM                         history head and path, return-stack         Restored only under ``repair_valid``, which needs the flop
                                           pointer, top and entries                    ``fl_valid_u1``. A live block's checkpoint is written at allocation, and
                                                                                       a restart clears the state without reading it.
FTQ payload RAM                            none                                        Read only for the fetch-target payload.
FTQ thread rings                           presented handle, fetched flags             The ring words between the fetch and tail pointers are written, and a
                                                                                       fetched flag is set only under ``ft_xfer``, which needs
                                                                                       ``pres_valid_f1``.
Retire handle while idle                   FTQ free list                               The handle is decoded first and ``rt_ok_u1`` masks the one-hot. A shift
                                                                                       of the retire bit by an unknown handle would give an unknown vector.
Flush handle while idle                    discard vector, ring pointers and counts    Every term is masked by ``fl_ok_u1``, which needs ``fl_valid_u1``.
BTB, bimodal and tagged tables             s1 to s3 valids, override, redirects,       The sweep writes every row before the first grant, and older read data
                                           ``itp_al_ind``, ``itp_al_ovr``              is masked by ``valid_s1`` to ``valid_s3``. The predictor reads the
                                                                                       allocation fields only under ``itp_al_valid``.
Write buffer packet arrays                 grants, blocked count                       A packet is read only under its pending bits, which are reset.
Recent-row keys and data                   none (u2 packet data only)                  Lookups are masked by the reset row valids.
s2 and s3 fold copies of hc_ghr            thread folds                                Loaded only for a live override (``ovr_valid_s3``).
=========================================  ==========================================  ========================================================================

The u3 table valids, ``usealt_wr_u3`` and ``lfsr_step_u3`` are reset
but load whatever the u2 logic computes, so they can hold unknown values
while no block retires. They are read only under ``train_valid_u3``.
