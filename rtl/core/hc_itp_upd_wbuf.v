// Four training packets wait here in order, and only the oldest one writes,
// from the cycle after its enqueue. Each of its pending writes goes unless
// the aging sweep takes that table's port, and the packet leaves with its
// last write. When both sides want a port, the table's priority bit picks
// one and flips, so neither side waits more than one cycle.

`include "hc_widths.vh"

module hc_itp_upd_wbuf (
    input wire clk,
    input wire rst_n,
    input wire issue_enable,

    input wire                           enq_valid,
    input wire [     `HC_ITP_TABLES-1:0] enq_write,
    input wire [  `HC_ITP_IDX_ALL_W-1:0] enq_row,
    input wire [`HC_ITP_ENTRY_ALL_W-1:0] enq_entry,

    input wire [`HC_ITP_TABLES-1:0] age_request,

    output wire                           full,
    output wire [     `HC_ITP_TABLES-1:0] buffer_grant,
    output wire [  `HC_ITP_IDX_ALL_W-1:0] buffer_row,
    output wire [`HC_ITP_ENTRY_ALL_W-1:0] buffer_entry,
    output wire [     `HC_ITP_TABLES-1:0] age_grant
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PACKETS = HC_ITP_WBUF_PACKETS;
  localparam integer PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer TABLES = HC_ITP_TABLES;
  localparam integer ROWS_W = TABLES * HC_ITP_IDX_W;
  localparam integer ENTRIES_W = TABLES * HC_ITP_ENTRY_W;

  // Control state
  reg [    PTR_W-1:0] head_ptr;
  reg [    PTR_W-1:0] tail_ptr;
  reg [  COUNT_W-1:0] count_q;

  // Packet storage
  reg [   ROWS_W-1:0] packet_row  [0:PACKETS-1];
  reg [ENTRIES_W-1:0] packet_entry[0:PACKETS-1];

  always @(posedge clk) begin
    if (enq_valid) begin
      packet_row[tail_ptr]   <= enq_row;
      packet_entry[tail_ptr] <= enq_entry;
    end
  end

  // Oldest packet
  wire    [PACKETS*TABLES-1:0] pending;
  reg     [        TABLES-1:0] head_pending;
  integer                      slot;

  always @* begin
    head_pending = {TABLES{1'b0}};
    for (slot = 0; slot < PACKETS; slot = slot + 1) begin
      if (head_ptr == slot[PTR_W-1:0]) head_pending = pending[slot*TABLES+:TABLES];
    end
  end

  // Port sharing
  reg  [TABLES-1:0] sweep_priority;
  wire [TABLES-1:0] buffer_request = {TABLES{issue_enable}} & head_pending;
  wire [TABLES-1:0] port_meet = buffer_request & age_request;
  wire [TABLES-1:0] buffer_go = buffer_request & ~(port_meet & sweep_priority);
  wire [TABLES-1:0] age_go = age_request & ~(port_meet & ~sweep_priority);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_priority <= {TABLES{1'b0}};
    end else begin
      sweep_priority <= sweep_priority ^ port_meet;
    end
  end

  wire leave = (count_q != {COUNT_W{1'b0}}) & ~(|(head_pending & ~buffer_go));

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr <= {PTR_W{1'b0}};
      tail_ptr <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
    end else begin
      if (enq_valid) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
      if (leave) begin
        head_ptr <= head_ptr + 1'b1;
      end
      count_q <= count_q + {{(COUNT_W - 1) {1'b0}}, enq_valid} - {{(COUNT_W - 1) {1'b0}}, leave};
    end
  end

  // Pending writes
  genvar packet;
  generate
    for (packet = 0; packet < PACKETS; packet = packet + 1) begin : g_pending
      localparam [PTR_W-1:0] SLOT = packet;
      reg [TABLES-1:0] slot_pending;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_pending <= {TABLES{1'b0}};
        end else if (enq_valid && (tail_ptr == SLOT)) begin
          slot_pending <= enq_write;
        end else if (head_ptr == SLOT) begin
          slot_pending <= slot_pending & ~buffer_go;
        end
      end

      assign pending[packet*TABLES+:TABLES] = slot_pending;
    end
  endgenerate

  assign full         = count_q == PACKETS[COUNT_W-1:0];
  assign buffer_grant = buffer_go;
  assign buffer_row   = packet_row[head_ptr];
  assign buffer_entry = packet_entry[head_ptr];
  assign age_grant    = age_go;

endmodule
