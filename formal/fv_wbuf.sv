// Training write buffer against a queue of accepted packets
module fv_wbuf (
    input logic clk,

    input logic issue_enable,

    input logic        packet_btb_valid,
    input logic [ 1:0] packet_btb_way,
    input logic [ 9:0] packet_btb_row,
    input logic [76:0] packet_btb_data,
    input logic [76:0] packet_btb_mask,
    input logic        packet_bim_valid,
    input logic [12:0] packet_bim_idx,
    input logic [ 3:0] packet_bim_entry,
    input logic [ 1:0] packet_bim_changed,

    input logic       btb_rd_en_s0,
    input logic [9:0] btb_rd_row_s0,
    input logic       bim_rd_en_s0,
    input logic [8:0] bim_rd_row_s0
);

  `include "hc_params.vh"

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [ 2:0] count;
  logic [ 3:0] btb_wr_en;
  logic [ 9:0] btb_wr_row;
  logic [76:0] btb_wr_data;
  logic [76:0] btb_wr_mask;
  logic        bim_wr_en;
  logic [ 8:0] bim_wr_row;
  logic [63:0] bim_wr_data;
  logic [63:0] bim_wr_mask;

  // Enqueue as hc_upd does it
  // A packet with no write never reaches the buffer, and a full buffer drops.
  wire         packet = packet_btb_valid || packet_bim_valid;
  wire         enq_valid = rst_n && packet && count != 3'd4;

  hc_upd_wbuf u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_enable   (issue_enable),
      .enq_valid      (enq_valid),
      .enq_btb_valid  (packet_btb_valid),
      .enq_btb_way    (packet_btb_way),
      .enq_btb_row    (packet_btb_row),
      .enq_btb_data   (packet_btb_data),
      .enq_btb_mask   (packet_btb_mask),
      .enq_bim_valid  (packet_bim_valid),
      .enq_bim_idx    (packet_bim_idx),
      .enq_bim_entry  (packet_bim_entry),
      .enq_bim_changed(packet_bim_changed),
      .btb_rd_en_s0   (btb_rd_en_s0),
      .btb_rd_row_s0  (btb_rd_row_s0),
      .bim_rd_en_s0   (bim_rd_en_s0),
      .bim_rd_row_s0  (bim_rd_row_s0),
      .count          (count),
      .btb_wr_en      (btb_wr_en),
      .btb_wr_row     (btb_wr_row),
      .btb_wr_data    (btb_wr_data),
      .btb_wr_mask    (btb_wr_mask),
      .bim_wr_en      (bim_wr_en),
      .bim_wr_row     (bim_wr_row),
      .bim_wr_data    (bim_wr_data),
      .bim_wr_mask    (bim_wr_mask)
  );

  // Reference queue
  logic [1:0] ref_head;
  logic [1:0] ref_tail;
  logic [2:0] ref_count;
  logic [3:0] ref_btb_pending;
  logic [3:0] ref_bim_pending;
  logic [1:0] ref_btb_way[4];
  logic [9:0] ref_btb_row[4];
  logic [76:0] ref_btb_data[4];
  logic [76:0] ref_btb_mask[4];
  logic [12:0] ref_bim_idx[4];
  logic [3:0] ref_bim_entry[4];
  logic [1:0] ref_bim_changed[4];

  wire btb_write = btb_wr_en != 4'd0;
  wire btb_left = !ref_btb_pending[ref_head] || btb_write;
  wire bim_left = !ref_bim_pending[ref_head] || bim_wr_en;
  wire ref_leave = ref_count != 3'd0 && btb_left && bim_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_head <= '0;
      ref_tail <= '0;
      ref_count <= '0;
      ref_btb_pending <= '0;
      ref_bim_pending <= '0;
    end else begin
      if (btb_write) ref_btb_pending[ref_head] <= 1'b0;
      if (bim_wr_en) ref_bim_pending[ref_head] <= 1'b0;
      if (ref_leave) ref_head <= ref_head + 2'd1;
      if (enq_valid) begin
        ref_btb_pending[ref_tail] <= packet_btb_valid;
        ref_bim_pending[ref_tail] <= packet_bim_valid;
        ref_btb_way[ref_tail] <= packet_btb_way;
        ref_btb_row[ref_tail] <= packet_btb_row;
        ref_btb_data[ref_tail] <= packet_btb_data;
        ref_btb_mask[ref_tail] <= packet_btb_mask;
        ref_bim_idx[ref_tail] <= packet_bim_idx;
        ref_bim_entry[ref_tail] <= packet_bim_entry;
        ref_bim_changed[ref_tail] <= packet_bim_changed;
        ref_tail <= ref_tail + 2'd1;
      end
      ref_count <= ref_count + 3'(enq_valid) - 3'(ref_leave);
    end
  end

  // Expected bimodal row write of the oldest packet
  wire [3:0] head_bim_slot = ref_bim_idx[ref_head][3:0];
  wire [1:0] head_changed = ref_bim_changed[ref_head];
  wire [63:0] head_bim_data = 64'(ref_bim_entry[ref_head]) << (4 * head_bim_slot);
  wire [63:0] head_bim_mask = 64'({{2{head_changed[1]}}, {2{head_changed[0]}}}) << (4 * head_bim_slot);

  // Occupancy
  always_comb begin
    if (rst_n) begin
      assert (count <= 3'd4);
      assert (count == ref_count);
    end
  end

  // Writes come only from the oldest packet, once each
  always_comb begin
    if (rst_n && btb_write) begin
      assert (ref_count != 3'd0 && ref_btb_pending[ref_head]);
      assert (btb_wr_en == 4'd1 << ref_btb_way[ref_head]);
      assert (btb_wr_row == ref_btb_row[ref_head]);
      assert (btb_wr_data == ref_btb_data[ref_head]);
      assert (btb_wr_mask == ref_btb_mask[ref_head]);
    end
    if (rst_n && bim_wr_en) begin
      assert (ref_count != 3'd0 && ref_bim_pending[ref_head]);
      assert (bim_wr_row == ref_bim_idx[ref_head][12:4]);
      assert (bim_wr_data == head_bim_data);
      assert (bim_wr_mask == head_bim_mask);
    end
  end

  // No write meets a read of its row
  always_comb begin
    if (rst_n) begin
      assert (!(btb_write && btb_rd_en_s0 && btb_rd_row_s0 == btb_wr_row));
      assert (!(bim_wr_en && bim_rd_en_s0 && bim_rd_row_s0 == bim_wr_row));
    end
  end

  // Progress
  // A pending write of the oldest packet goes in every cycle in which issue
  // is enabled and the s0 read is on another row.
  wire btb_free = !(btb_rd_en_s0 && btb_rd_row_s0 == ref_btb_row[ref_head]);
  wire bim_free = !(bim_rd_en_s0 && bim_rd_row_s0 == ref_bim_idx[ref_head][12:4]);

  always_comb begin
    if (rst_n && ref_count != 3'd0 && issue_enable) begin
      if (ref_btb_pending[ref_head] && btb_free) assert (btb_write);
      if (ref_bim_pending[ref_head] && bim_free) assert (bim_wr_en);
    end
  end

  // Four cycles without reads or enqueues drain the buffer.
  logic [2:0] quiet_cycles;
  wire quiet = issue_enable && !btb_rd_en_s0 && !bim_rd_en_s0 && !enq_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !quiet) quiet_cycles <= '0;
    else if (quiet_cycles != 3'd4) quiet_cycles <= quiet_cycles + 3'd1;
  end

  always_comb begin
    if (rst_n) assert (4'(count) + 4'(quiet_cycles) <= 4'd4);
    if (rst_n && quiet_cycles == 3'd4) assert (count == 3'd0);
  end

  // Agreement with the buffer state, which closes the induction
  always_comb begin
    if (rst_n) begin
      assert (ref_head == u_wbuf.head_ptr);
      assert (ref_tail == u_wbuf.tail_ptr);
      assert (ref_tail == ref_head + ref_count[1:0]);
    end
  end

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_packet
      wire in_use = 3'(2'(p - ref_head)) < ref_count;

      always_comb begin
        if (rst_n && !in_use) begin
          assert (!u_wbuf.btb_pending[p] && !u_wbuf.bim_pending[p]);
          assert (!ref_btb_pending[p] && !ref_bim_pending[p]);
        end
        if (rst_n && in_use) begin
          assert (ref_btb_pending[p] == u_wbuf.btb_pending[p]);
          assert (ref_bim_pending[p] == u_wbuf.bim_pending[p]);
          assert (ref_btb_pending[p] || ref_bim_pending[p]);
          if (ref_btb_pending[p]) begin
            assert (ref_btb_way[p] == u_wbuf.btb_way[p]);
            assert (ref_btb_row[p] == u_wbuf.btb_row[p]);
            assert (ref_btb_data[p] == u_wbuf.btb_data[p]);
            assert (ref_btb_mask[p] == u_wbuf.btb_mask[p]);
          end
          if (ref_bim_pending[p]) begin
            assert (ref_bim_idx[p] == u_wbuf.bim_idx[p]);
            assert (ref_bim_entry[p] == u_wbuf.bim_entry[p]);
            assert (ref_bim_changed[p] == u_wbuf.bim_changed[p]);
          end
        end
      end
    end
  endgenerate

  // Full buffer with a blocked head
  always_comb begin
    if (rst_n) cover (count == 3'd4 && packet && !btb_write && !bim_wr_en);
  end

endmodule
