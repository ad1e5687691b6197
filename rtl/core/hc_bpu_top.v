// Hogchoker-BPU top level
module hc_bpu_top (
    input  wire        clk,
    input  wire        rst_n,
    output wire        bpu_ready,

    // Fetch target
    output wire        ft_valid,
    input  wire        ft_ready,
    input  wire [ 3:0] ft_hold,
    output wire [ 1:0] ft_tid,
    output wire [ 5:0] ft_handle,
    output wire [47:0] ft_start_pc,
    output wire [ 3:0] ft_end_offset,
    output wire        ft_taken,
    output wire [47:0] ft_next_pc,
    output wire [ 1:0] ft_slot_valid,
    output wire [ 7:0] ft_slot_offset,
    output wire [ 5:0] ft_slot_type,
    output wire [ 1:0] ft_slot_taken,

    // Resolve
    input  wire        rs_valid,
    input  wire [ 1:0] rs_tid,
    input  wire [ 5:0] rs_handle,
    input  wire [ 3:0] rs_offset,
    input  wire [ 2:0] rs_type,
    input  wire        rs_rvc,
    input  wire        rs_taken,
    input  wire [47:0] rs_target,

    // Flush
    input  wire        fl_valid,
    input  wire [ 1:0] fl_tid,
    input  wire [ 1:0] fl_kind,
    input  wire [ 5:0] fl_handle,
    input  wire [ 3:0] fl_offset,
    input  wire [ 2:0] fl_type,
    input  wire        fl_rvc,
    input  wire        fl_taken,
    input  wire [47:0] fl_pc,

    // Retire
    input  wire        rt_valid,
    input  wire [ 1:0] rt_tid,
    input  wire [ 5:0] rt_handle,
    input  wire [ 4:0] rt_count,

    // APB4 completer
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr
);

`include "hc_params.vh"

endmodule
