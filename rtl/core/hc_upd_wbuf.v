// Four training packets wait here in order, and only the oldest one writes.
// Each of its pending writes goes in any cycle in which the s0 read of that
// table is on another row, and the packet leaves with its last write. The
// s0 row arrives late in the cycle, so it only meets a compare and the
// write enable.
module hc_upd_wbuf (
    input wire clk,
    input wire rst_n,
    input wire issue_enable,

    input wire        enq_valid,
    input wire        enq_btb_valid,
    input wire [ 1:0] enq_btb_way,
    input wire [ 9:0] enq_btb_row,
    input wire [76:0] enq_btb_data,
    input wire [76:0] enq_btb_mask,
    input wire        enq_bim_valid,
    input wire [12:0] enq_bim_idx,
    input wire [ 3:0] enq_bim_entry,
    input wire [ 1:0] enq_bim_changed,

    input wire       btb_rd_en_s0,
    input wire [9:0] btb_rd_row_s0,
    input wire       bim_rd_en_s0,
    input wire [8:0] bim_rd_row_s0,

    output wire [ 2:0] count,
    output wire [ 3:0] btb_wr_en,
    output wire [ 9:0] btb_wr_row,
    output wire [76:0] btb_wr_data,
    output wire [76:0] btb_wr_mask,
    output wire        bim_wr_en,
    output wire [ 8:0] bim_wr_row,
    output wire [63:0] bim_wr_data,
    output wire [63:0] bim_wr_mask
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PACKETS = HC_WBUF_PACKETS;
  localparam integer PTR_W = 2;
  localparam integer ENTRY_SHIFT = 2;

  // Control state
  reg [         PTR_W-1:0] head_ptr;
  reg [         PTR_W-1:0] tail_ptr;
  reg [               2:0] count_q;
  reg [       PACKETS-1:0] btb_pending;
  reg [       PACKETS-1:0] bim_pending;

  // Packet storage
  reg [               1:0] btb_way     [0:PACKETS-1];
  reg [  HC_BTB_SET_W-1:0] btb_row     [0:PACKETS-1];
  reg [HC_BTB_ENTRY_W-1:0] btb_data    [0:PACKETS-1];
  reg [HC_BTB_ENTRY_W-1:0] btb_mask    [0:PACKETS-1];
  reg [  HC_BIM_IDX_W-1:0] bim_idx     [0:PACKETS-1];
  reg [HC_BIM_ENTRY_W-1:0] bim_entry   [0:PACKETS-1];
  reg [               1:0] bim_changed [0:PACKETS-1];

  always @(posedge clk) begin
    if (enq_valid) begin
      btb_way[tail_ptr]     <= enq_btb_way;
      btb_row[tail_ptr]     <= enq_btb_row;
      btb_data[tail_ptr]    <= enq_btb_data;
      btb_mask[tail_ptr]    <= enq_btb_mask;
      bim_idx[tail_ptr]     <= enq_bim_idx;
      bim_entry[tail_ptr]   <= enq_bim_entry;
      bim_changed[tail_ptr] <= enq_bim_changed;
    end
  end

  // Oldest packet
  wire head_btb_pending = btb_pending[head_ptr];
  wire head_bim_pending = bim_pending[head_ptr];
  wire [HC_BTB_SET_W-1:0] head_btb_row = btb_row[head_ptr];
  wire [HC_BIM_IDX_W-1:0] head_bim_idx = bim_idx[head_ptr];
  wire [HC_BIM_ROW_W-1:0] head_bim_row = head_bim_idx[HC_BIM_IDX_W-1:HC_BIM_IDX_W-HC_BIM_ROW_W];
  wire [HC_BIM_IDX_W-HC_BIM_ROW_W-1:0] head_bim_slot = head_bim_idx[HC_BIM_IDX_W-HC_BIM_ROW_W-1:0];

  // Row conflict with the s0 read
  wire btb_go = issue_enable & head_btb_pending & ~(btb_rd_en_s0 & (btb_rd_row_s0 == head_btb_row));
  wire bim_go = issue_enable & head_bim_pending & ~(bim_rd_en_s0 & (bim_rd_row_s0 == head_bim_row));
  wire leave = (count_q != 3'd0) & (~head_btb_pending | btb_go) & (~head_bim_pending | bim_go);

  // Pointers, count and pending writes
  integer packet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr    <= {PTR_W{1'b0}};
      tail_ptr    <= {PTR_W{1'b0}};
      count_q     <= 3'd0;
      btb_pending <= {PACKETS{1'b0}};
      bim_pending <= {PACKETS{1'b0}};
    end else begin
      if (enq_valid) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
      if (leave) begin
        head_ptr <= head_ptr + 1'b1;
      end
      count_q <= count_q + {2'b00, enq_valid} - {2'b00, leave};

      for (packet = 0; packet < PACKETS; packet = packet + 1) begin
        if (enq_valid && (tail_ptr == packet[PTR_W-1:0])) begin
          btb_pending[packet] <= enq_btb_valid;
          bim_pending[packet] <= enq_bim_valid;
        end else if (head_ptr == packet[PTR_W-1:0]) begin
          btb_pending[packet] <= btb_pending[packet] & ~btb_go;
          bim_pending[packet] <= bim_pending[packet] & ~bim_go;
        end
      end
    end
  end

  assign count = count_q;

  // Write ports
  wire [HC_BIM_DATA_W-1:0] bim_entry_row = {
    {(HC_BIM_DATA_W - HC_BIM_ENTRY_W) {1'b0}}, bim_entry[head_ptr]
  };
  wire [HC_BIM_DATA_W-1:0] bim_mask_row = {
    {(HC_BIM_DATA_W - HC_BIM_ENTRY_W) {1'b0}},
    {2{bim_changed[head_ptr][1]}},
    {2{bim_changed[head_ptr][0]}}
  };
  wire [HC_BIM_IDX_W-HC_BIM_ROW_W+ENTRY_SHIFT-1:0] bim_shift = {head_bim_slot, {ENTRY_SHIFT{1'b0}}};

  assign btb_wr_en   = {HC_BTB_WAYS{btb_go}} & (4'b0001 << btb_way[head_ptr]);
  assign btb_wr_row  = head_btb_row;
  assign btb_wr_data = btb_data[head_ptr];
  assign btb_wr_mask = btb_mask[head_ptr];
  assign bim_wr_en   = bim_go;
  assign bim_wr_row  = head_bim_row;
  assign bim_wr_data = bim_entry_row << bim_shift;
  assign bim_wr_mask = bim_mask_row << bim_shift;

endmodule
