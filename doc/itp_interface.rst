Indirect-target predictor interface
===================================

The predictor has one clock, ``clk``, and one active-low asynchronous
reset, ``rst_n``, both shared with the BPU (section Reset of the
indirect-target predictor specification). Every input is sampled and
every output changes on the rising edge of ``clk``. Its port group
connects by name to the BPU's ports of the same names. The APB port is a
completer of its own on the same clock.

The design rules behind the values on these ports are in the
indirect-target predictor specification, and the BPU's side in the BPU
specification, section Indirect-target predictor port.

Ports
-----

While a valid of the lookup, allocation, retire or outcome group is low,
the other inputs of that group are ignored, and the APB payload inputs
are ignored while ``apb_psel`` is low.

Clock, reset and status
~~~~~~~~~~~~~~~~~~~~~~~

=============  ===  =====  ====================================================
Port           Dir  Width  Meaning
=============  ===  =====  ====================================================
``clk``        in   1      Core clock, the BPU's
``rst_n``      in   1      Asynchronous reset, active low, the BPU's
``itp_ready``  out  1      High from the first cycle in which allocations,
                           trainings and APB transfers are accepted
=============  ===  =====  ====================================================

Lookup (in, BPU s1)
~~~~~~~~~~~~~~~~~~~

==================  =====  ========================================================
Port                Width  Meaning
==================  =====  ========================================================
``itp_lk_valid``    1      A block is in the BPU's s1
``itp_lk_tid``      2      Thread
``itp_lk_pc``       47     Start PC of the block, ``pc[47:1]``
``itp_lk_fold``     238    The thread's folded histories as hc_tage hashes them:
                           bits 76:0 the index folds FI of tables 1 to 7 (11
                           bits each, table 1 lowest), bits 160:77 the tag
                           folds FT1 (12 bits each), bits 237:161 the tag
                           folds FT2 (11 bits each)
``itp_lk_path``     16     The thread's path history
==================  =====  ========================================================

Prediction (out, BPU s3)
~~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  ========================================================
Port                Width  Meaning
==================  =====  ========================================================
``itp_hit``         1      The predictor has a target for the block in the BPU's s3
``itp_target``      47     Predicted target, ``pc[47:1]``, zero without a hit
==================  =====  ========================================================

Both come from flops. ``itp_hit`` is low while the predictor is in reset,
during its initialization sweep and for every lookup that sampled
``CTRL.EN`` clear in i1, so ``itp_hit`` follows a write of ``CTRL.EN`` from
the third cycle after its access phase.

Allocation (in, BPU s3)
~~~~~~~~~~~~~~~~~~~~~~~

==================  =====  ========================================================
Port                Width  Meaning
==================  =====  ========================================================
``itp_al_valid``    1      The BPU writes its s3 block into the FTQ
``itp_al_tid``      2      Thread
``itp_al_handle``   6      FTQ handle of the block
``itp_al_ind``      1      The block ends at an indirect slot
``itp_al_ovr``      1      The block was overridden because the predictor's target
                           differs from the BPU's s2 next PC
``itp_al_target``   47     The block's final next PC, ``pc[47:1]``
==================  =====  ========================================================

Retire (in, BPU u1)
~~~~~~~~~~~~~~~~~~~

==================  =====  ========================================================
Port                Width  Meaning
==================  =====  ========================================================
``itp_rt_valid``    1      The BPU's FTQ processes a retire without protocol error
``itp_rt_tid``      2      Thread
``itp_rt_handle``   6      Handle of the retired block
==================  =====  ========================================================

Outcome (in, BPU u3)
~~~~~~~~~~~~~~~~~~~~

The outcome of a retire comes exactly two cycles after its retire group.

==================  =====  ========================================================
Port                Width  Meaning
==================  =====  ========================================================
``itp_oc_valid``    1      Outcome of the retire exported two cycles earlier
``itp_oc_ind``      1      The block's kept range ends at an executed indirect branch
``itp_oc_misp``     1      That branch's target was mispredicted
``itp_oc_target``   47     Correct target, ``pc[47:1]``, when ``itp_oc_misp`` is set
==================  =====  ========================================================

APB
~~~

A 32-bit APB4 completer, with the same ports, timing and error responses
as the BPU's (BPU interface, section APB), ``itp_ready`` in place of
``bpu_ready``: ``apb_psel``, ``apb_penable``, ``apb_pwrite``,
``apb_paddr`` (12 bits), ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
(ignored), ``apb_prdata``, ``apb_pready`` and ``apb_pslverr``.

Registers
---------

============  ====================  ====  ===========  ==================================================
Offset        Name                  Type  Reset        Fields
============  ====================  ====  ===========  ==================================================
0x000         ``ID``                RO    0x48434954   Block identifier
0x004         ``CTRL``              RW    0x00000003   0 ``EN``, 1 ``AGE_EN``
0x008         ``AGE_PERIOD``        RW    0x0000000A   4:0 aging period exponent
0x00C         ``STATUS``            RO    0x00000001   0 ``SWEEP_BUSY``, 1 ``AGE_BUSY``
0x100+0x20t   ``IND_T{t}``          RW    0            Retired indirect branches of thread t (64-bit)
0x108+0x20t   ``MISP_T{t}``         RW    0            Retired indirect target mispredictions of thread t
0x110+0x20t   ``USED_T{t}``         RW    0            Blocks of thread t that used the predictor's target
0x180         ``OVERRIDES``         RW    0            Indirect overrides
0x188         ``ALLOCS``            RW    0            Allocations
0x190         ``ALLOC_FAIL``        RW    0            Allocation attempts without a candidate
0x198         ``DROPPED``           RW    0            Training packets dropped
0x1A0         ``NO_RECORD``         RW    0            Trainings whose record was not valid
============  ====================  ====  ===========  ==================================================

Counters are 64 bits wide and behave as the BPU's (BPU interface, section
Registers): low word at the offset and high word at offset + 4, the high
word latched by a read of the low word, byte strobes on every writable
field, a write that meets an increment wins, and unused bits read as zero
and ignore writes. An access to an undefined address or a write to a
read-only register completes with ``apb_pslverr`` high, reads as zero and
changes nothing. ``STATUS.AGE_BUSY`` is set while an aging sweep runs.

For a retire presented to the BPU in cycle ``c`` the counters change at the
end of the cycle below, and a read shows the change from the next cycle on.

=============================================================  ==========
Counter                                                        Changes in
=============================================================  ==========
``IND``, ``MISP``, ``ALLOCS``, ``ALLOC_FAIL``, ``NO_RECORD``   ``c+3``
``DROPPED``                                                    ``c+4``
=============================================================  ==========

``USED`` and ``OVERRIDES`` change at the end of the cycle of the
allocation export (the BPU's s3, ``g+3`` for a block granted in ``g``).

``CTRL.EN`` applies to every lookup in i1 from the cycle after the write's
access phase, so to every block granted in or after the cycle of the
access phase. With ``EN`` clear the lookups, records and counters go on,
``itp_hit`` is low, and records carry EN 0, so they train nothing.
``CTRL.AGE_EN`` and ``AGE_PERIOD`` apply to the aging count from the cycle
after the access phase. Clearing ``AGE_EN`` lets a running sweep finish.

Where requests meet
-------------------

===============================================================  =====================================================
Requests in one cycle                                            Outcome
===============================================================  =====================================================
Lookup read and buffered write on one row of a table             The write goes. i2 takes the written entry in place
                                                                 of the RAM data.
Lookup read and aging-sweep write on one row of a table          The write goes. i2 takes an entry of all zeros, a
                                                                 miss in that table.
Buffered write and aging-sweep write for one table               The table's priority bit decides, and flips.
Training read and allocation of one handle                       The allocation wins: the record is written with the
                                                                 lookup's valid bit, and the training finds the record
                                                                 invalid and counts ``NO_RECORD``. The BPU never
                                                                 presents this, because a handle it frees is
                                                                 allocated the next cycle at the earliest.
Two trainings of one handle without an allocation between        The second finds the record invalid, trains nothing
                                                                 and counts ``NO_RECORD``.
TAGE override and indirect override of one block                 One override (BPU specification).
Flush of a thread and an indirect override of its s3 block       The flush repair wins and the block is killed, as for
                                                                 a TAGE override (BPU specification).
Lookup during the initialization sweep                           The lookup is invalid: no hit, invalid record.
APB write to a counter and its increment                         The write wins.
===============================================================  =====================================================

Reset
-----

``rst_n`` resets the BPU and the predictor together. A reset of one of
them alone is outside this interface. While the internal reset is
asserted, and until ``itp_ready`` rises, ``itp_hit`` and ``apb_pready``
are low and allocations and trainings are ignored. After reset every
record is invalid, the counters are zero, ``CTRL`` and ``AGE_PERIOD``
hold their reset values, and the initialization sweep runs for 512
cycles.
