// Four training packets wait here in order, and only the oldest one writes.
// Each of its pending writes goes in any cycle in which the prediction does
// not read that row (s0 for the BTB and bimodal, s1 for the tagged tables),
// and the packet leaves with its last write. A tagged port is shared with the
// aging sweep, and when both sides can go a per-table bit picks one and flips.
// After four blocked cycles in a row we ask the arbiter for one cycle without
// a grant, which frees the rows.

`include "hc_widths.vh"

module hc_upd_wbuf (
    input wire clk,
    input wire rst_n,
    input wire issue_enable,

    input wire                            enq_valid,
    input wire                            enq_btb_valid,
    input wire [                     1:0] enq_btb_way,
    input wire [       `HC_BTB_SET_W-1:0] enq_btb_row,
    input wire [     `HC_BTB_ENTRY_W-1:0] enq_btb_data,
    input wire [     `HC_BTB_ENTRY_W-1:0] enq_btb_mask,
    input wire                            enq_bim_valid,
    input wire [                    12:0] enq_bim_idx,
    input wire [                     3:0] enq_bim_entry,
    input wire [                     1:0] enq_bim_changed,
    input wire [                     6:0] enq_tage_valid,
    input wire [  `HC_TAGE_IDX_ALL_W-1:0] enq_tage_idx,
    input wire [`HC_TAGE_ENTRY_ALL_W-1:0] enq_tage_entry,
    input wire [`HC_TAGE_ENTRY_ALL_W-1:0] enq_tage_mask,

    input wire                          btb_rd_en_s0,
    input wire [     `HC_BTB_SET_W-1:0] btb_rd_row_s0,
    input wire                          bim_rd_en_s0,
    input wire [     `HC_BIM_ROW_W-1:0] bim_rd_row_s0,
    input wire                          tage_rd_en_s1,
    input wire [`HC_TAGE_ROW_ALL_W-1:0] tage_rd_row_s1,

    input wire [6:0] age_request,
    input wire [`HC_TAGE_ROW_ALL_W-1:0] age_row,

    output wire [                    2:0] count,
    output wire [                    3:0] btb_wr_en,
    output wire [      `HC_BTB_SET_W-1:0] btb_wr_row,
    output wire [    `HC_BTB_ENTRY_W-1:0] btb_wr_data,
    output wire [    `HC_BTB_ENTRY_W-1:0] btb_wr_mask,
    output wire                           bim_wr_en,
    output wire [      `HC_BIM_ROW_W-1:0] bim_wr_row,
    output wire [     `HC_BIM_DATA_W-1:0] bim_wr_data,
    output wire [     `HC_BIM_DATA_W-1:0] bim_wr_mask,
    output wire [                    6:0] tage_wr_en,
    output wire [ `HC_TAGE_ROW_ALL_W-1:0] tage_wr_row,
    output wire [`HC_TAGE_DATA_ALL_W-1:0] tage_wr_data,
    output wire [`HC_TAGE_DATA_ALL_W-1:0] tage_wr_mask,
    output wire [                    6:0] age_grant,

    output wire grant_stall,
    output wire wait_blocked
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PACKETS = HC_WBUF_PACKETS;
  localparam integer PTR_W = 2;
  localparam integer ENTRY_SHIFT = 2;
  localparam integer TABLES = HC_TAGE_TABLES;
  localparam integer IDX_W = HC_TAGE_IDX_W;
  localparam integer ROW_W = HC_TAGE_ROW_W;
  localparam integer ENTRY_W = HC_TAGE_ENTRY_W;
  localparam integer WAIT_W = 3;

  // Control state
  reg [         PTR_W-1:0] head_ptr;
  reg [         PTR_W-1:0] tail_ptr;
  reg [               2:0] count_q;
  reg [       PACKETS-1:0] btb_pending;
  reg [       PACKETS-1:0] bim_pending;
  reg [PACKETS*TABLES-1:0] tage_pending;

  // Packet storage
  reg [               1:0] btb_way      [0:PACKETS-1];
  reg [  HC_BTB_SET_W-1:0] btb_row      [0:PACKETS-1];
  reg [HC_BTB_ENTRY_W-1:0] btb_data     [0:PACKETS-1];
  reg [HC_BTB_ENTRY_W-1:0] btb_mask     [0:PACKETS-1];
  reg [  HC_BIM_IDX_W-1:0] bim_idx      [0:PACKETS-1];
  reg [HC_BIM_ENTRY_W-1:0] bim_entry    [0:PACKETS-1];
  reg [               1:0] bim_changed  [0:PACKETS-1];
  reg [  TABLES*IDX_W-1:0] tage_idx     [0:PACKETS-1];
  reg [TABLES*ENTRY_W-1:0] tage_entry   [0:PACKETS-1];
  reg [TABLES*ENTRY_W-1:0] tage_mask    [0:PACKETS-1];

  always @(posedge clk) begin
    if (enq_valid) begin
      btb_way[tail_ptr]     <= enq_btb_way;
      btb_row[tail_ptr]     <= enq_btb_row;
      btb_data[tail_ptr]    <= enq_btb_data;
      btb_mask[tail_ptr]    <= enq_btb_mask;
      bim_idx[tail_ptr]     <= enq_bim_idx;
      bim_entry[tail_ptr]   <= enq_bim_entry;
      bim_changed[tail_ptr] <= enq_bim_changed;
      tage_idx[tail_ptr]    <= enq_tage_idx;
      tage_entry[tail_ptr]  <= enq_tage_entry;
      tage_mask[tail_ptr]   <= enq_tage_mask;
    end
  end

  // Oldest packet
  wire head_btb_pending = btb_pending[head_ptr];
  wire head_bim_pending = bim_pending[head_ptr];
  wire [HC_BTB_SET_W-1:0] head_btb_row = btb_row[head_ptr];
  wire [HC_BIM_IDX_W-1:0] head_bim_idx = bim_idx[head_ptr];
  wire [HC_BIM_ROW_W-1:0] head_bim_row = head_bim_idx[HC_BIM_IDX_W-1:HC_BIM_IDX_W-HC_BIM_ROW_W];
  wire [HC_BIM_IDX_W-HC_BIM_ROW_W-1:0] head_bim_slot = head_bim_idx[HC_BIM_IDX_W-HC_BIM_ROW_W-1:0];

  wire [TABLES-1:0] head_tage_pending = tage_pending[head_ptr*TABLES+:TABLES];
  wire [TABLES*IDX_W-1:0] head_tage_idx = tage_idx[head_ptr];
  wire [TABLES*ENTRY_W-1:0] head_tage_entry = tage_entry[head_ptr];
  wire [TABLES*ENTRY_W-1:0] head_tage_mask = tage_mask[head_ptr];

  // Row conflict with the prediction reads
  wire btb_read_conflict = btb_rd_en_s0 & (btb_rd_row_s0 == head_btb_row);
  wire bim_read_conflict = bim_rd_en_s0 & (bim_rd_row_s0 == head_bim_row);
  wire [TABLES-1:0] tage_read_conflict;
  wire [TABLES-1:0] age_read_conflict;
  wire [TABLES*ROW_W-1:0] head_tage_row;

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_conflict
      wire [ROW_W-1:0] row = head_tage_idx[table_index*IDX_W+1+:ROW_W];

      assign head_tage_row[table_index*ROW_W+:ROW_W] = row;
      assign tage_read_conflict[table_index] = tage_rd_en_s1
          & (tage_rd_row_s1[table_index*ROW_W+:ROW_W] == row);
      assign age_read_conflict[table_index] = tage_rd_en_s1
          & (tage_rd_row_s1[table_index*ROW_W+:ROW_W] == age_row[table_index*ROW_W+:ROW_W]);
    end
  endgenerate

  wire btb_go = issue_enable & head_btb_pending & ~btb_read_conflict;
  wire bim_go = issue_enable & head_bim_pending & ~bim_read_conflict;

  // Tagged port sharing
  // Each side compares its own row with s1 first, and the priority bit only
  // picks between the two results, which keeps the path to the write enables
  // one compare and two gates deep.
  reg [TABLES-1:0] sweep_priority;
  wire [TABLES-1:0] buffer_can_go = {TABLES{issue_enable}} & head_tage_pending & ~tage_read_conflict;
  wire [TABLES-1:0] age_can_go = {TABLES{issue_enable}} & age_request & ~age_read_conflict;
  wire [TABLES-1:0] port_meet = buffer_can_go & age_can_go;
  wire [TABLES-1:0] tage_go = buffer_can_go & ~(port_meet & sweep_priority);
  wire [TABLES-1:0] age_go = age_can_go & ~(port_meet & ~sweep_priority);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_priority <= {TABLES{1'b0}};
    end else begin
      sweep_priority <= sweep_priority ^ port_meet;
    end
  end

  wire leave = (count_q != 3'd0)
             & (~head_btb_pending | btb_go)
             & (~head_bim_pending | bim_go)
             & (&(~head_tage_pending | tage_go));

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

  // Pending tagged writes
  integer tagged_packet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tage_pending <= {(PACKETS * TABLES) {1'b0}};
    end else begin
      for (tagged_packet = 0; tagged_packet < PACKETS; tagged_packet = tagged_packet + 1) begin
        if (enq_valid && (tail_ptr == tagged_packet[PTR_W-1:0])) begin
          tage_pending[tagged_packet*TABLES+:TABLES] <= enq_tage_valid;
        end else if (head_ptr == tagged_packet[PTR_W-1:0]) begin
          tage_pending[tagged_packet*TABLES+:TABLES] <= tage_pending[tagged_packet*TABLES+:TABLES] & ~tage_go;
        end
      end
    end
  end

  assign count = count_q;

  // Wait bound
  // Only a wait for a read makes a cycle blocked. A side that lost the port
  // to the other one does not count, because it wins their next meeting.
  // The grant stall is registered, so it acts in the cycle after the fourth
  // blocked cycle.
  wire blocked = issue_enable & ((head_btb_pending & btb_read_conflict)
                               | (head_bim_pending & bim_read_conflict)
                               | (|(head_tage_pending & tage_read_conflict))
                               | (|(age_request & age_read_conflict)));

  reg [WAIT_W-1:0] blocked_count;
  reg grant_stall_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_count <= {WAIT_W{1'b0}};
      grant_stall_q <= 1'b0;
    end else begin
      if (grant_stall_q | ~blocked) begin
        blocked_count <= {WAIT_W{1'b0}};
      end else begin
        blocked_count <= blocked_count + 1'b1;
      end
      grant_stall_q <= blocked & (blocked_count == HC_WAIT_LIMIT[WAIT_W-1:0] - 1'b1);
    end
  end

  assign grant_stall  = grant_stall_q;
  assign wait_blocked = blocked;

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

  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_tage_port
      wire half = head_tage_idx[table_index*IDX_W];
      wire [ENTRY_W-1:0] entry = head_tage_entry[table_index*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] mask = head_tage_mask[table_index*ENTRY_W+:ENTRY_W];

      assign tage_wr_row[table_index*ROW_W+:ROW_W] = head_tage_row[table_index*ROW_W+:ROW_W];
      assign tage_wr_data[table_index*HC_TAGE_DATA_W+:HC_TAGE_DATA_W] = half
          ? {entry, {ENTRY_W{1'b0}}}
          : {{ENTRY_W{1'b0}}, entry};
      assign tage_wr_mask[table_index*HC_TAGE_DATA_W+:HC_TAGE_DATA_W] = half
          ? {mask, {ENTRY_W{1'b0}}}
          : {{ENTRY_W{1'b0}}, mask};
    end
  endgenerate

  assign tage_wr_en = tage_go;
  assign age_grant  = age_go;

endmodule
