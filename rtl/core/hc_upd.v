// Retire-time training, write buffer and initialization sweep
module hc_upd (
    input  wire          clk,
    input  wire          rst_n,

    // retired block from the FTQ, in u2
    input  wire          train_valid_u2,
    input  wire [1:0]    train_tid_u2,
    input  wire [4:0]    train_count_u2,
    input  wire [138:0]  train_snap_u2,
    input  wire [1:0]    train_resolved_u2,
    input  wire [1:0]    train_taken_u2,
    input  wire          train_cut_valid_u2,
    input  wire [3:0]    train_cut_offset_u2,
    input  wire          train_cut_incl_u2,
    input  wire          train_rec_valid_u2,
    input  wire [57:0]   train_rec_u2,

    // rows read by the prediction in s0 this cycle
    input  wire          btb_rd_en_s0,
    input  wire [9:0]    btb_rd_row_s0,
    input  wire          bim_rd_en_s0,
    input  wire [8:0]    bim_rd_row_s0,

    // table write ports
    output wire [3:0]    btb_wr_en,
    output wire [9:0]    btb_wr_row,
    output wire [76:0]   btb_wr_data,
    output wire [76:0]   btb_wr_mask,
    output wire          bim_wr_en,
    output wire [8:0]    bim_wr_row,
    output wire [63:0]   bim_wr_data,
    output wire [63:0]   bim_wr_mask,

    // initialization sweep
    output wire          sweep_busy,

    // statistics, in u2
    output wire          stat_valid,
    output wire [1:0]    stat_tid,
    output wire [4:0]    stat_instr,
    output wire [1:0]    stat_cond,
    output wire          stat_misp,

    // write buffer events, in u3
    output wire          pkt_enqueue,
    output wire          pkt_drop
);

`include "hc_params.vh"

endmodule
