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
==========================  =====  ============================================

Event order
-----------

In each cycle the testbench samples the ports and the observation points
and calls the model in this order: control-register write (an APB write
to ``CTRL`` whose access phase is this cycle), grant, FTQ allocation,
fetch-target transfer, write-buffer decision, BTB and bimodal writes,
resolve, flush, retire, end of cycle. This is the order in which the
specification defines their effects.
