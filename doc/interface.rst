Hogchoker-BPU interface
=======================

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. Every input is sampled and every output changes on the rising
edge of ``clk``. The APB port runs on the same clock (``PCLK`` is
``clk``) and the same reset. Virtual addresses are 48 bits and
instructions are halfword-aligned, so bit 0 of every PC is zero.

The design rules behind the values on these ports (hashes, training,
history) are in the specification (``spec.rst``).

Ports
-----

While the valid of resolve, flush or retire is low, the other inputs of
that port are ignored, and ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata``,
``apb_pstrb`` and ``apb_pprot`` are ignored while ``apb_psel`` is low.
They may take any value in those cycles and never change the state or
the outputs of the block.

Clock, reset and status
~~~~~~~~~~~~~~~~~~~~~~~

=============  ===  =====  ====================================================
Port           Dir  Width  Meaning
=============  ===  =====  ====================================================
``clk``        in   1      Core clock, 333 MHz in the reference flow
``rst_n``      in   1      Asynchronous reset, active low
``bpu_ready``  out  1      High from the first cycle in which resolve, flush,
                           retire and APB transfers are accepted
=============  ===  =====  ====================================================

Fetch target (out)
~~~~~~~~~~~~~~~~~~

A block is transferred in a cycle in which ``ft_valid`` and ``ft_ready``
are both high. At most one block is transferred per cycle.

====================  =====  ===========================================================
Port                  Width  Meaning
====================  =====  ===========================================================
``ft_valid``          1      A block is presented
``ft_ready``          1      (in) The fetch unit takes the block
``ft_hold``           4      (in) Bit ``t`` set: do not present thread ``t``
``ft_tid``            2      Thread
``ft_handle``         6      FTQ entry of the block
``ft_start_pc``       48     First instruction of the block
``ft_end_offset``     4      Offset of the taken slot, or 15 for a block that is not taken
``ft_taken``          1      The block ends in a branch predicted taken
``ft_next_pc``        48     Start of the thread's next block
``ft_slot_valid``     2      Block slot present, slot 0 first in offset order
``ft_slot_offset``    8      Offset of slot ``i`` in bits ``4*i+3:4*i``
``ft_slot_type``      6      Type of slot ``i`` in bits ``3*i+2:3*i``
``ft_slot_taken``     2      Predicted direction of slot ``i``
====================  =====  ===========================================================

``ft_hold`` must come from a register in the fetch unit and must not
depend on ``ft_valid``. ``ft_valid`` is low in every cycle in which
``ft_hold`` of the presented thread is high. A presented block that is
not taken may be withdrawn (``ft_valid`` falls, or another thread is
presented). The blocks of each thread are transferred in program order,
each once. A block discarded by a flush presented in cycle ``c`` is never
presented from ``c+1`` on. Fields other than ``ft_valid`` are undefined
while ``ft_valid`` is low.

Resolve (in)
~~~~~~~~~~~~

One resolve per cycle, always accepted while ``bpu_ready`` is high. The
backend sends one resolve for every executed branch of a block before it
retires the block.

==============  =====  ==================================================
Port            Width  Meaning
==============  =====  ==================================================
``rs_valid``    1      A resolve is presented
``rs_tid``      2      Thread
``rs_handle``   6      Block handle
``rs_offset``   4      Halfword offset of the branch in the block's window
``rs_type``     3      Branch type (ignored)
``rs_rvc``      1      Compressed (2-byte) branch (ignored)
``rs_taken``    1      Outcome
``rs_target``   48     Actual next PC of the branch (ignored)
==============  =====  ==================================================

Training uses ``rs_taken`` of branches at the block's slot offsets. The
type, compressed flag and target of a mispredicted branch reach the
block through its flush.

Flush (in)
~~~~~~~~~~

One flush per cycle, always accepted while ``bpu_ready`` is high.

==============  =====  ==================================================
Port            Width  Meaning
==============  =====  ==================================================
``fl_valid``    1      A flush is presented
``fl_tid``      2      Thread
``fl_kind``     2      0 mispredict, 1 replay, 2 restart, 3 not a branch
``fl_handle``   6      Block that holds the instruction at ``fl_offset``
``fl_offset``   4      Halfword offset of that instruction
``fl_type``     3      Branch type (mispredict)
``fl_rvc``      1      Compressed instruction (mispredict)
``fl_taken``    1      Actual direction (mispredict)
``fl_pc``       48     Redirect PC, where the thread continues
==============  =====  ==================================================

``fl_type``, ``fl_rvc`` and ``fl_taken`` are used only by a mispredict. A
replay, restart or not-a-branch flush ignores them.

Flush kinds:

mispredict
   The branch at ``fl_offset`` resolved differently from the prediction
   (direction, target or type, or a taken branch the BTB does not hold).
   ``fl_pc`` is its actual next PC. The block keeps the instructions up
   to and including the offset.

replay
   The instruction at ``fl_offset`` is fetched again. ``fl_pc`` is its
   address. The block keeps the instructions before the offset.

restart
   The thread starts at ``fl_pc`` with empty history. Every block of the
   thread is discarded and ``fl_handle``, ``fl_offset``, ``fl_type``,
   ``fl_rvc`` and ``fl_taken`` are ignored. A thread is inactive after
   reset until its first restart.

not a branch
   A block slot at ``fl_offset`` was predicted where no branch exists.
   ``fl_pc`` is the next instruction after it. The block keeps the
   instructions up to and including the offset, no history bit is pushed
   for it, and the slot is removed from the BTB when the block retires.

Retire (in)
~~~~~~~~~~~

One retire per cycle, always accepted while ``bpu_ready`` is high.

==============  =====  ===========================================================
Port            Width  Meaning
==============  =====  ===========================================================
``rt_valid``    1      A retire is presented
``rt_tid``      2      Thread
``rt_handle``   6      The thread's oldest block
``rt_count``    5      Instructions of the block that retired (0 to 16)
==============  =====  ===========================================================

Indirect-target predictor port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These ports connect by name to the indirect-target predictor (indirect-target
predictor interface). Their values are defined in the specification, section
Indirect-target predictor port. The lookup outputs come from the s1 block's
registered state through the thread multiplexer and the outcome outputs from
flops. The allocation and retire outputs are decoded from s3 and u1 flops in
their cycle, and ``itp_al_ovr`` and ``itp_al_target`` also depend on
``itp_hit`` and ``itp_target`` of the same cycle. With the predictor absent,
``itp_hit`` and ``itp_target`` are tied low.

===================  ===  =====  ==========================================================
Port                 Dir  Width  Meaning
===================  ===  =====  ==========================================================
``itp_lk_valid``     out  1      A block is in s1 (tagged tables read)
``itp_lk_tid``       out  2      Thread of the s1 block
``itp_lk_pc``        out  47     Start PC of the s1 block, ``pc[47:1]``
``itp_lk_fold``      out  238    The thread's pre-block folded histories: bits 76:0
                                 the index folds FI of tables 1 to 7 (11 bits each,
                                 table 1 lowest), bits 160:77 the tag folds FT1 (12
                                 bits each), bits 237:161 the tag folds FT2 (11 bits
                                 each)
``itp_lk_path``      out  16     The thread's pre-block path history
``itp_hit``          in   1      The predictor has a target for the s3 block
``itp_target``       in   47     The predictor's target, ``pc[47:1]``
``itp_al_valid``     out  1      The s3 block is written into the FTQ
``itp_al_tid``       out  2      Thread
``itp_al_handle``    out  6      Handle
``itp_al_ind``       out  1      The final block ends at an indirect slot
``itp_al_ovr``       out  1      The block has an indirect override
``itp_al_target``    out  47     Final next PC, ``pc[47:1]``
``itp_rt_valid``     out  1      The FTQ processes a retire without protocol error (u1)
``itp_rt_tid``       out  2      Thread
``itp_rt_handle``    out  6      Handle
``itp_oc_valid``     out  1      Outcome of the retire exported two cycles earlier (u3)
``itp_oc_ind``       out  1      The kept range ends at an executed indirect branch
``itp_oc_misp``      out  1      The flush record is a mispredict of type 4 or 5
``itp_oc_target``    out  47     Its redirect PC, ``pc[47:1]``, zero otherwise
===================  ===  =====  ==========================================================

APB
~~~

A 32-bit APB4 completer on ``clk``.

===============  ===  =====  ==============================================
Port             Dir  Width  Meaning
===============  ===  =====  ==============================================
``apb_psel``     in   1      Select
``apb_penable``  in   1      Access phase
``apb_pwrite``   in   1      Write
``apb_paddr``    in   12     Byte address
``apb_pwdata``   in   32     Write data
``apb_pstrb``    in   4      Byte strobes
``apb_pprot``    in   3      Ignored
``apb_prdata``   out  32     Read data
``apb_pready``   out  1      High in the access phase once ``bpu_ready`` is high
``apb_pslverr``  out  1      Error response
===============  ===  =====  ==============================================

Every access completes in its first access cycle once ``bpu_ready`` is
high (no wait states). An address whose bits 1:0 are not zero is
undefined. An access to an undefined address, or a write to
a read-only register, completes with ``apb_pslverr`` high, reads as zero
and changes nothing.

Registers
---------

============  ===================  ====  ===========  ==================================================
Offset        Name                 Type  Reset        Fields
============  ===================  ====  ===========  ==================================================
0x000         ``ID``               RO    0x48434250   Block identifier
0x004         ``CTRL``             RW    0x0000000F   0 ``PRED_EN``, 1 ``TAGE_EN``, 2 ``RAS_EN``,
                                                      3 ``AGE_EN``
0x008         ``AGE_PERIOD``       RW    0x00000012   4:0 aging period exponent
0x00C         ``STATUS``           mix   0x00000001   0 ``SWEEP_BUSY`` (RO), 1 ``ERR_HANDLE`` (W1C),
                                                      2 ``ERR_ORDER`` (W1C)
0x100+0x20t   ``RETIRED_T{t}``     RW    0            Retired instructions of thread t (64-bit)
0x108+0x20t   ``COND_T{t}``        RW    0            Retired conditional branches of thread t
0x110+0x20t   ``MISP_T{t}``        RW    0            Retired conditional mispredictions of thread t
0x180         ``DROPPED``          RW    0            Training packets dropped
0x188         ``OVERRIDES``        RW    0            Overrides in s3 (TAGE and indirect)
0x190         ``PROTO_ERR``        RW    0            Protocol errors
============  ===================  ====  ===========  ==================================================

Every counter is 64 bits wide. Unused bits read as zero and ignore
writes. When an error sets a ``STATUS`` bit in the cycle of a W1C write
to it, the bit stays set. ``OVERRIDES`` counts the blocks overridden in
s3 (spec, Override (s3) and Indirect-target predictor port). Byte
strobes apply to every writable field. ``STATUS.SWEEP_BUSY`` is set for
the whole initialization sweep.

Each 64-bit counter is two words, low word at the offset and high word at
offset + 4. Reading the low word latches the counter's high word, and a
following read of that counter's high word returns the latched value, so
the pair is consistent. A read of a high word whose low word was not the
last counter low word read returns the live high word. A write does not
change the latched value. A write to either word sets the bytes of that
word selected by ``apb_pstrb``. When a write and an increment meet in one cycle the
write wins and that cycle's increment is lost, even when no strobe is
set.

The counters wrap at 2^64. ``PROTO_ERR`` increments by the number of
erroneous transactions in a cycle (up to three). For a transaction
presented in cycle ``c`` the counters change at the end of the cycle
below, and a read shows the change from the next cycle on.

===================================  ==========
Counter                              Changes in
===================================  ==========
``PROTO_ERR`` and ``STATUS`` errors  ``c+1``
``RETIRED``, ``COND``, ``MISP``      ``c+2``
``DROPPED``                          ``c+3``
===================================  ==========

``OVERRIDES`` changes at the end of the s3 cycle of the overridden block
(``g+3`` for a block granted in ``g``).

``CTRL.PRED_EN`` and ``CTRL.RAS_EN`` apply to every block granted in or
after the cycle of the write's access phase. With ``PRED_EN`` clear every
BTB lookup is a miss, so every block runs to the end of its window,
pushes no history and is not taken. With ``RAS_EN`` clear a return is
predicted with the target held in its BTB slot, and the return stacks
keep their pushes and pops. Training continues in both cases.
``CTRL.TAGE_EN`` applies the same way, to every block granted in or
after the cycle of the write's access phase. ``CTRL.AGE_EN`` and
``AGE_PERIOD`` apply to the aging count from the cycle after the write's
access phase. Clearing ``AGE_EN`` stops the count but lets a running
sweep finish. ``STATUS.SWEEP_BUSY`` shows the initialization sweep only,
not an aging sweep.

Where requests meet
-------------------

=========================================================  =====================================================
Requests in one cycle                                       Outcome
=========================================================  =====================================================
Flush of thread t and a fetch-target transfer of thread t   The transfer happens. The fetch unit drops the block
                                                            if it is younger than the flushed block. From the
                                                            next cycle discarded blocks are not presented.
Flush of thread t and a grant of thread t                   The granted block is killed in the next cycle and
                                                            never reaches the FTQ. Thread t is next granted two
                                                            cycles after the flush at the earliest.
Flush and resolve of one thread                             The resolve is applied first, then the flush. A
                                                            resolved bit outside the new cut is cleared. A
                                                            resolve of a block the flush discards is dropped
                                                            with it and is not an error.
Flush and retire of one thread                              The flush is applied first. If it names the retired
                                                            block, training sees its new cut and record. If it
                                                            discards the retired block (a restart), the retire
                                                            is a protocol error.
Resolve and retire of one block                             The resolve is applied first and trains.
Retire freeing an entry and an allocation                   The freed entry is free from the cycle after the
                                                            FTQ processes the retire (see spec, Fetch-target
                                                            queue).
Prediction read and buffered write on one row               The write waits. The read returns the old value.
Initialization sweep and any other table write              Nothing else is written during the sweep.
APB write to a counter and its increment                    The write wins.
Two flushes of one thread in consecutive cycles             Each is processed in turn. The second repair, if
                                                            it has no protocol error, replaces the first.
=========================================================  =====================================================

Reset
-----

``rst_n`` resets the whole block. While the internal reset is asserted,
and until ``bpu_ready`` rises, ``ft_valid`` and ``apb_pready`` are low
and resolve, flush and retire inputs are ignored. A transfer in the
first cycle with ``bpu_ready`` high is taken. After reset every thread
is inactive, the counters and ``STATUS`` error bits are zero, ``CTRL``
and ``AGE_PERIOD`` hold their reset values, and the initialization sweep
runs for 1,024 cycles.
