// Fetch-target queue
module hc_ftq (
    input  wire                          clk,
    input  wire                          rst_n,       // synchronized internal reset
    input  wire                          port_enable, // bpu_ready: port inputs are ignored while low

    // s3 allocation; handle is the lowest free entry, valid in the same cycle
    input  wire                          alloc_valid_s3,
    input  wire [1:0]                    alloc_tid_s3,
    input  wire [116:0]                  alloc_payload_s3,
    input  wire [143:0]                  alloc_ckpt_s3,
    input  wire [138:0]                  alloc_snap_s3,
    output wire [5:0]                    alloc_handle_s3,

    // entries held per thread, registered, for the arbiter's credit
    output wire [4*7-1:0]                thread_entries,

    // fetch-target port
    output wire                          ft_valid,
    input  wire                          ft_ready,
    input  wire [3:0]                    ft_hold,
    output wire [1:0]                    ft_tid,
    output wire [5:0]                    ft_handle,
    output wire [47:0]                   ft_start_pc,
    output wire [3:0]                    ft_end_offset,
    output wire                          ft_taken,
    output wire [47:0]                   ft_next_pc,
    output wire [1:0]                    ft_slot_valid,
    output wire [7:0]                    ft_slot_offset,
    output wire [5:0]                    ft_slot_type,
    output wire [1:0]                    ft_slot_taken,

    // resolve, flush and retire ports, raw
    input  wire                          rs_valid,
    input  wire [1:0]                    rs_tid,
    input  wire [5:0]                    rs_handle,
    input  wire [3:0]                    rs_offset,
    input  wire                          rs_taken,
    input  wire                          fl_valid,
    input  wire [1:0]                    fl_tid,
    input  wire [1:0]                    fl_kind,
    input  wire [5:0]                    fl_handle,
    input  wire [3:0]                    fl_offset,
    input  wire [2:0]                    fl_type,
    input  wire                          fl_rvc,
    input  wire                          fl_taken,
    input  wire [47:0]                   fl_pc,
    input  wire                          rt_valid,
    input  wire [1:0]                    rt_tid,
    input  wire [5:0]                    rt_handle,
    input  wire [4:0]                    rt_count,

    // repair, in the flush processing cycle (port cycle + 1), only for a flush without error
    output wire                          repair_valid,
    output wire [1:0]                    repair_tid,
    output wire [1:0]                    repair_kind,
    output wire [3:0]                    repair_offset,
    output wire [2:0]                    repair_type,
    output wire                          repair_rvc,
    output wire                          repair_taken,
    output wire [47:0]                   repair_pc,
    output wire [143:0]                  repair_ckpt,

    // training, in u2 (retire port cycle + 2)
    output wire                          train_valid_u2,
    output wire [1:0]                    train_tid_u2,
    output wire [5:0]                    train_handle_u2,
    output wire [4:0]                    train_count_u2,
    output wire [138:0]                  train_snap_u2,
    output wire [1:0]                    train_resolved_u2,
    output wire [1:0]                    train_taken_u2,
    output wire                          train_cut_valid_u2,
    output wire [3:0]                    train_cut_offset_u2,
    output wire                          train_cut_incl_u2,
    output wire                          train_rec_valid_u2,
    output wire [57:0]                   train_rec_u2,

    // protocol errors, in the processing cycle
    output wire                          err_handle_set,
    output wire                          err_order_set,
    output wire [1:0]                    err_count
);

`include "hc_params.vh"

endmodule
