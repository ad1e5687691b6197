// APB register block
module hc_regs (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          port_enable,   // bpu_ready

    input  wire          apb_psel,
    input  wire          apb_penable,
    input  wire          apb_pwrite,
    input  wire [11:0]   apb_paddr,
    input  wire [31:0]   apb_pwdata,
    input  wire [3:0]    apb_pstrb,
    input  wire [2:0]    apb_pprot,
    output wire [31:0]   apb_prdata,
    output wire          apb_pready,
    output wire          apb_pslverr,

    output wire          ctrl_pred_en,
    output wire          ctrl_tage_en,
    output wire          ctrl_ras_en,
    output wire          ctrl_age_en,
    output wire [4:0]    age_period,

    input  wire          sweep_busy,
    input  wire          err_handle_set,
    input  wire          err_order_set,
    input  wire [1:0]    err_count,
    input  wire          stat_valid,
    input  wire [1:0]    stat_tid,
    input  wire [4:0]    stat_instr,
    input  wire [1:0]    stat_cond,
    input  wire          stat_misp,
    input  wire          pkt_drop,
    input  wire          override_event
);

`include "hc_params.vh"

endmodule
