// Per-handle records of the indirect-target predictor
//
// Every FTQ handle has one record, written with the block's lookup when the
// BPU allocates the block in i3 and read once when the block retires. The
// fields sit in a RAM and the valid bits in reset flops, so after a reset
// every record is invalid whatever the RAM holds. The read record reaches
// training in t3 flops.

`include "hc_widths.vh"

module hc_itp_rec (
    input wire clk,
    input wire rst_n,

    // i3 allocation
    input wire         al_valid,
    input wire [  1:0] al_tid,
    input wire [  5:0] al_handle,
    input wire         al_ind,
    input wire [ 47:1] al_target,
    input wire         lookup_valid_i3,
    input wire [225:0] lookup_meta_i3,

    // t1 retire
    input wire       rt_valid_t1,
    input wire [1:0] rt_tid_t1,
    input wire [5:0] rt_handle_t1,

    // t3 training
    output reg                        train_valid_t3,
    output reg [                 1:0] train_tid_t3,
    output reg [                 5:0] train_handle_t3,
    output reg                        train_rec_valid_t3,
    output reg [`HC_ITP_RECORD_W-1:0] train_record_t3
);

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  localparam integer HANDLES = HC_ITP_HANDLES;
  localparam integer HANDLE_W = HC_FTQ_IDX_W;
  localparam integer RECORD_W = HC_ITP_RECORD_W;

  // The allocating thread is for the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HC_TID_W-1:0] tid_unused = al_tid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [RECORD_W-1:0] alloc_record;
  wire [RECORD_W-1:0] read_record_t2;
  wire [HANDLES-1:0] alloc_select;
  wire [HANDLES-1:0] retire_select_t1;
  wire collide_t1;
  reg [HANDLES-1:0] record_valid;

  // t2
  reg train_valid_t2;
  reg [HC_TID_W-1:0] train_tid_t2;
  reg [HANDLE_W-1:0] train_handle_t2;
  reg train_rec_valid_t2;

  // Record RAM
  assign alloc_record[HC_IR_USED_LSB-1:0] = lookup_meta_i3;
  assign alloc_record[HC_IR_USED_LSB+:HC_ITP_TGT_W] = al_target;
  assign alloc_record[HC_IR_IND_BIT] = al_ind;

  hc_ram_1r1w #(
      .DEPTH (HANDLES),
      .WIDTH (RECORD_W),
      .ADDR_W(HANDLE_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rt_valid_t1),
      .rd_addr(rt_handle_t1),
      .rd_data(read_record_t2),
      .wr_en  (al_valid),
      .wr_addr(al_handle),
      .wr_data(alloc_record),
      .wr_mask({RECORD_W{1'b1}})
  );

  // Handle decode
  // The valids mask each decoded bit, so an idle handle never reaches the
  // valid bits.
  genvar h;
  generate
    for (h = 0; h < HANDLES; h = h + 1) begin : g_handle
      localparam [HANDLE_W-1:0] HANDLE = h;
      assign alloc_select[h] = al_valid && (al_handle == HANDLE);
      assign retire_select_t1[h] = rt_valid_t1 && (rt_handle_t1 == HANDLE);
    end
  endgenerate

  // Valid bits
  // An allocation wins over a training read of the same handle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= {HANDLES{1'b0}};
    end else begin
      record_valid <= (record_valid & ~retire_select_t1 & ~alloc_select)
                    | (alloc_select & {HANDLES{lookup_valid_i3}});
    end
  end

  // A retire that meets an allocation of its handle finds no record, because
  // the RAM read data is undefined in that cycle. The BPU never does this.
  assign collide_t1 = |(alloc_select & retire_select_t1);

  // t1 to t2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid_t2     <= 1'b0;
      train_tid_t2       <= {HC_TID_W{1'b0}};
      train_handle_t2    <= {HANDLE_W{1'b0}};
      train_rec_valid_t2 <= 1'b0;
    end else begin
      train_valid_t2     <= rt_valid_t1;
      train_tid_t2       <= rt_tid_t1;
      train_handle_t2    <= rt_handle_t1;
      train_rec_valid_t2 <= (|(retire_select_t1 & record_valid)) && !collide_t1;
    end
  end

  // t2 to t3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid_t3     <= 1'b0;
      train_tid_t3       <= {HC_TID_W{1'b0}};
      train_handle_t3    <= {HANDLE_W{1'b0}};
      train_rec_valid_t3 <= 1'b0;
      train_record_t3    <= {RECORD_W{1'b0}};
    end else begin
      train_valid_t3     <= train_valid_t2;
      train_tid_t3       <= train_tid_t2;
      train_handle_t3    <= train_handle_t2;
      train_rec_valid_t3 <= train_rec_valid_t2;
      if (train_valid_t2) begin
        train_record_t3 <= read_record_t2;
      end
    end
  end

endmodule
