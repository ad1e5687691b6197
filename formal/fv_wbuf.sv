// Training write buffer against a queue of accepted packets
// The aging sweep is modelled abstractly by a free request and a free row per
// table, so the sweep side may ask, give up or move to another row in any
// cycle. That includes everything hc_upd_age does.
module fv_wbuf (
    input logic clk,

    input logic issue_enable,

    input logic         packet_btb_valid,
    input logic [  1:0] packet_btb_way,
    input logic [  9:0] packet_btb_row,
    input logic [ 76:0] packet_btb_data,
    input logic [ 76:0] packet_btb_mask,
    input logic         packet_bim_valid,
    input logic [ 12:0] packet_bim_idx,
    input logic [  3:0] packet_bim_entry,
    input logic [  1:0] packet_bim_changed,
    input logic [  6:0] packet_tage_valid,
    input logic [ 76:0] packet_tage_idx,
    input logic [153:0] packet_tage_entry,
    input logic [153:0] packet_tage_mask,

    input logic        btb_rd_en_s0,
    input logic [ 9:0] btb_rd_row_s0,
    input logic        bim_rd_en_s0,
    input logic [ 8:0] bim_rd_row_s0,
    input logic        tage_rd_en_s1,
    input logic [69:0] tage_rd_row_s1,

    input logic [ 6:0] age_request,
    input logic [69:0] age_row
);

  `include "hc_params.vh"

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [  2:0] count;
  logic [  3:0] btb_wr_en;
  logic [  9:0] btb_wr_row;
  logic [ 76:0] btb_wr_data;
  logic [ 76:0] btb_wr_mask;
  logic         bim_wr_en;
  logic [  8:0] bim_wr_row;
  logic [ 63:0] bim_wr_data;
  logic [ 63:0] bim_wr_mask;
  logic [  6:0] tage_wr_en;
  logic [ 69:0] tage_wr_row;
  logic [307:0] tage_wr_data;
  logic [307:0] tage_wr_mask;
  logic [  6:0] age_grant;
  logic         grant_stall;
  logic         wait_blocked;

  // Enqueue as hc_upd does it
  // A packet with no write never reaches the buffer, and a full buffer drops.
  wire          packet = packet_btb_valid || packet_bim_valid || packet_tage_valid != 7'd0;
  wire          enq_valid = rst_n && packet && count != 3'd4;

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
      .enq_tage_valid (packet_tage_valid),
      .enq_tage_idx   (packet_tage_idx),
      .enq_tage_entry (packet_tage_entry),
      .enq_tage_mask  (packet_tage_mask),
      .btb_rd_en_s0   (btb_rd_en_s0),
      .btb_rd_row_s0  (btb_rd_row_s0),
      .bim_rd_en_s0   (bim_rd_en_s0),
      .bim_rd_row_s0  (bim_rd_row_s0),
      .tage_rd_en_s1  (tage_rd_en_s1),
      .tage_rd_row_s1 (tage_rd_row_s1),
      .age_request    (age_request),
      .age_row        (age_row),
      .count          (count),
      .btb_wr_en      (btb_wr_en),
      .btb_wr_row     (btb_wr_row),
      .btb_wr_data    (btb_wr_data),
      .btb_wr_mask    (btb_wr_mask),
      .bim_wr_en      (bim_wr_en),
      .bim_wr_row     (bim_wr_row),
      .bim_wr_data    (bim_wr_data),
      .bim_wr_mask    (bim_wr_mask),
      .tage_wr_en     (tage_wr_en),
      .tage_wr_row    (tage_wr_row),
      .tage_wr_data   (tage_wr_data),
      .tage_wr_mask   (tage_wr_mask),
      .age_grant      (age_grant),
      .grant_stall    (grant_stall),
      .wait_blocked   (wait_blocked)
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
  logic [6:0] ref_tage_pending[4];
  logic [76:0] ref_tage_idx[4];
  logic [153:0] ref_tage_entry[4];
  logic [153:0] ref_tage_mask[4];

  wire btb_write = btb_wr_en != 4'd0;
  wire btb_left = !ref_btb_pending[ref_head] || btb_write;
  wire bim_left = !ref_bim_pending[ref_head] || bim_wr_en;
  wire tage_left = (ref_tage_pending[ref_head] & ~tage_wr_en) == 7'd0;
  wire ref_leave = ref_count != 3'd0 && btb_left && bim_left && tage_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_head <= '0;
      ref_tail <= '0;
      ref_count <= '0;
      ref_btb_pending <= '0;
      ref_bim_pending <= '0;
      for (int p = 0; p < 4; p++) ref_tage_pending[p] <= '0;
    end else begin
      if (btb_write) ref_btb_pending[ref_head] <= 1'b0;
      if (bim_wr_en) ref_bim_pending[ref_head] <= 1'b0;
      ref_tage_pending[ref_head] <= ref_tage_pending[ref_head] & ~tage_wr_en;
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
        ref_tage_pending[ref_tail] <= packet_tage_valid;
        ref_tage_idx[ref_tail] <= packet_tage_idx;
        ref_tage_entry[ref_tail] <= packet_tage_entry;
        ref_tage_mask[ref_tail] <= packet_tage_mask;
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

  // Reference priority bits, 1 where the sweep wins the next meeting
  logic [6:0] ref_sweep_first;
  wire  [6:0] buffer_can_go;
  wire  [6:0] age_can_go;

  always_ff @(posedge clk) begin
    if (!rst_n) ref_sweep_first <= '0;
    else ref_sweep_first <= ref_sweep_first ^ (buffer_can_go & age_can_go);
  end

  always_comb begin
    if (rst_n) assert (ref_sweep_first == u_wbuf.sweep_priority);
  end

  // Tagged writes of the oldest packet, in the half that index bit 0 picks
  genvar t;
  generate
    for (t = 0; t < 7; t = t + 1) begin : g_table
      wire [10:0] head_idx = ref_tage_idx[ref_head][11*t+:11];
      wire [21:0] head_entry = ref_tage_entry[ref_head][22*t+:22];
      wire [21:0] head_mask = ref_tage_mask[ref_head][22*t+:22];
      wire [43:0] head_data = head_idx[0] ? {head_entry, 22'd0} : {22'd0, head_entry};
      wire [43:0] head_row_mask = head_idx[0] ? {head_mask, 22'd0} : {22'd0, head_mask};
      wire read_here = tage_rd_en_s1 && tage_rd_row_s1[10*t+:10] == head_idx[10:1];
      wire age_read_here = tage_rd_en_s1 && tage_rd_row_s1[10*t+:10] == age_row[10*t+:10];

      assign buffer_can_go[t] = issue_enable && ref_count != 3'd0 && ref_tage_pending[ref_head][t] &&
                                !read_here;
      assign age_can_go[t] = issue_enable && age_request[t] && !age_read_here;

      always_comb begin
        if (rst_n && tage_wr_en[t]) begin
          assert (ref_count != 3'd0 && ref_tage_pending[ref_head][t]);
          assert (tage_wr_row[10*t+:10] == head_idx[10:1]);
          assert (tage_wr_data[44*t+:44] == head_data);
          assert (tage_wr_mask[44*t+:44] == head_row_mask);
          assert (!(tage_rd_en_s1 && tage_rd_row_s1[10*t+:10] == tage_wr_row[10*t+:10]));
        end
        if (rst_n && age_grant[t]) begin
          assert (issue_enable && age_request[t] && !age_read_here);
          assert (!tage_wr_en[t]);
        end
      end

      // Port sharing against the priority bits
      always_comb begin
        if (rst_n) begin
          assert (tage_wr_en[t] == (buffer_can_go[t] && !(age_can_go[t] && ref_sweep_first[t])));
          assert (age_grant[t] == (age_can_go[t] && !(buffer_can_go[t] && !ref_sweep_first[t])));
        end
      end
    end
  endgenerate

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

  // Four cycles without reads, enqueues or sweep requests drain the buffer.
  // With the sweep asking, each tagged write can lose the port once, so
  // eight cycles drain it.
  logic [2:0] quiet_cycles;
  logic [3:0] shared_quiet_cycles;
  wire shared_quiet = issue_enable && !btb_rd_en_s0 && !bim_rd_en_s0 && !tage_rd_en_s1 && !enq_valid;
  wire quiet = shared_quiet && age_request == 7'd0;
  wire head_first = ref_count != 3'd0 && (ref_tage_pending[ref_head] & ref_sweep_first) == 7'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || !quiet) quiet_cycles <= '0;
    else if (quiet_cycles != 3'd4) quiet_cycles <= quiet_cycles + 3'd1;
    if (!rst_n || !shared_quiet) shared_quiet_cycles <= '0;
    else if (shared_quiet_cycles != 4'd8) shared_quiet_cycles <= shared_quiet_cycles + 4'd1;
  end

  always_comb begin
    if (rst_n) assert (4'(count) + 4'(quiet_cycles) <= 4'd4);
    if (rst_n && quiet_cycles == 3'd4) assert (count == 3'd0);
    if (rst_n) assert (5'(count) * 5'd2 + 5'(shared_quiet_cycles) <= 5'd8 + 5'(head_first));
    if (rst_n && shared_quiet_cycles == 4'd8) assert (count == 3'd0);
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
          assert (u_wbuf.tage_pending[7*p+:7] == 7'd0);
          assert (!ref_btb_pending[p] && !ref_bim_pending[p]);
          assert (ref_tage_pending[p] == 7'd0);
        end
        if (rst_n && in_use) begin
          assert (ref_btb_pending[p] == u_wbuf.btb_pending[p]);
          assert (ref_bim_pending[p] == u_wbuf.bim_pending[p]);
          assert (ref_tage_pending[p] == u_wbuf.tage_pending[7*p+:7]);
          assert (ref_btb_pending[p] || ref_bim_pending[p] || ref_tage_pending[p] != 7'd0);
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
          for (int i = 0; i < 7; i++) begin
            if (ref_tage_pending[p][i]) begin
              assert (ref_tage_idx[p][11*i+:11] == u_wbuf.tage_idx[p][11*i+:11]);
              assert (ref_tage_entry[p][22*i+:22] == u_wbuf.tage_entry[p][22*i+:22]);
              assert (ref_tage_mask[p][22*i+:22] == u_wbuf.tage_mask[p][22*i+:22]);
            end
          end
        end
      end
    end
  endgenerate

  // Wait bound
  // The arbiter grants nothing in a grant_stall cycle, so that cycle has no
  // s0 read and the next one no s1 read. We count, per write of the oldest
  // packet and per sweep row, the cycles it has waited so far. The
  // specification bounds that at six for BTB and bimodal writes and for a
  // tagged write that meets no sweep request, and at twelve for a tagged
  // write and a sweep row in general.
  logic stall_last;

  always_ff @(posedge clk) begin
    if (!rst_n) stall_last <= 1'b0;
    else stall_last <= grant_stall;
  end

  always_comb begin
    if (rst_n) begin
      assume (!grant_stall || (!btb_rd_en_s0 && !bim_rd_en_s0));
      assume (!stall_last || !tage_rd_en_s1);
    end
  end

  // A side has lost once it could go and the other side wrote instead, and a
  // tagged write has met the sweep once the sweep asked for its table while
  // it waited. Both flags cover the cycles counted so far.
  logic [2:0] btb_waited;
  logic [2:0] bim_waited;
  logic [3:0] tage_waited[7];
  logic [3:0] age_waited[7];
  logic [6:0] tage_lost;
  logic [6:0] tage_met_sweep;
  logic [6:0] age_lost;
  wire btb_waits = issue_enable && ref_count != 3'd0 && ref_btb_pending[ref_head] && !btb_write;
  wire bim_waits = issue_enable && ref_count != 3'd0 && ref_bim_pending[ref_head] && !bim_wr_en;
  wire [6:0] tage_waits = {7{issue_enable && ref_count != 3'd0}} & ref_tage_pending[ref_head] & ~tage_wr_en;
  wire [6:0] age_waits = {7{issue_enable}} & age_request & ~age_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      btb_waited <= '0;
      bim_waited <= '0;
      tage_lost <= '0;
      tage_met_sweep <= '0;
      age_lost <= '0;
      for (int i = 0; i < 7; i++) begin
        tage_waited[i] <= '0;
        age_waited[i]  <= '0;
      end
    end else begin
      btb_waited <= btb_waits ? btb_waited + 3'd1 : 3'd0;
      bim_waited <= bim_waits ? bim_waited + 3'd1 : 3'd0;
      tage_lost <= tage_waits & (tage_lost | buffer_can_go);
      tage_met_sweep <= tage_waits & (tage_met_sweep | age_request);
      age_lost <= age_waits & (age_lost | age_can_go);
      for (int i = 0; i < 7; i++) begin
        tage_waited[i] <= tage_waits[i] ? tage_waited[i] + 4'd1 : 4'd0;
        age_waited[i]  <= age_waits[i] ? age_waited[i] + 4'd1 : 4'd0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (btb_waited <= 3'd6);
      assert (bim_waited <= 3'd6);
      for (int i = 0; i < 7; i++) begin
        assert (tage_waited[i] <= 4'd12);
        assert (age_waited[i] <= 4'd12);
        if (!tage_met_sweep[i]) assert (tage_waited[i] <= 4'd6);
      end
    end
  end

  // Blocked cycles and the stall request against the specification
  wire btb_read_here = btb_rd_en_s0 && btb_rd_row_s0 == ref_btb_row[ref_head];
  wire bim_read_here = bim_rd_en_s0 && bim_rd_row_s0 == ref_bim_idx[ref_head][12:4];
  wire [6:0] tage_read_here = {
    g_table[6].read_here,
    g_table[5].read_here,
    g_table[4].read_here,
    g_table[3].read_here,
    g_table[2].read_here,
    g_table[1].read_here,
    g_table[0].read_here
  };
  wire [6:0] age_read_here = {
    g_table[6].age_read_here,
    g_table[5].age_read_here,
    g_table[4].age_read_here,
    g_table[3].age_read_here,
    g_table[2].age_read_here,
    g_table[1].age_read_here,
    g_table[0].age_read_here
  };
  wire expect_blocked = issue_enable
                        && ((ref_count != 3'd0
                             && ((ref_btb_pending[ref_head] && btb_read_here)
                                 || (ref_bim_pending[ref_head] && bim_read_here)
                                 || (ref_tage_pending[ref_head] & tage_read_here) != 7'd0))
                            || (age_request & age_read_here) != 7'd0);
  logic [2:0] blocked_run;
  logic expect_stall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_run  <= '0;
      expect_stall <= 1'b0;
    end else begin
      blocked_run  <= (expect_stall || !expect_blocked) ? 3'd0 : blocked_run + 3'd1;
      expect_stall <= expect_blocked && blocked_run == 3'(HC_WAIT_LIMIT - 1);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (wait_blocked == expect_blocked);
      assert (grant_stall == expect_stall);
      assert (blocked_run == u_wbuf.blocked_count);
    end
  end

  // Blocked-cycle count, which closes the induction of the bound
  always_comb begin
    if (rst_n) begin
      assert (u_wbuf.blocked_count <= 3'd4);
      assert ((u_wbuf.blocked_count == 3'd4) == grant_stall);
      if (stall_last) begin
        assert (u_wbuf.blocked_count == 3'd0 && !grant_stall);
        assert (btb_waited == 3'd0 && bim_waited == 3'd0);
      end
      if (!stall_last) begin
        assert (btb_waited <= u_wbuf.blocked_count);
        assert (bim_waited <= u_wbuf.blocked_count);
      end
    end
  end

  // A side that lost has the priority bit until it writes. Before its loss
  // a side waits only for reads, which run up the blocked count, and the
  // loss can restart the count once.
  wire [3:0] read_wait_limit = stall_last ? 4'd5 : 4'(u_wbuf.blocked_count);

  always_comb begin
    if (rst_n) begin
      assert ((tage_lost & ~tage_met_sweep) == 7'd0);
      assert ((tage_lost & ref_sweep_first) == 7'd0);
      assert ((age_lost & ~ref_sweep_first) == 7'd0);
      for (int i = 0; i < 7; i++) begin
        assert (tage_waited[i] <= read_wait_limit + (tage_lost[i] ? 4'd6 : 4'd0));
        assert (age_waited[i] <= read_wait_limit + (age_lost[i] ? 4'd6 : 4'd0));
      end
    end
  end

  // Longest waits
  always_comb begin
    if (rst_n) cover (tage_waited[0] == 4'd11);
    if (rst_n) cover (age_waited[0] == 4'd11);
    if (rst_n) cover (!tage_met_sweep[0] && tage_waited[0] == 4'd5);
    if (rst_n) cover (btb_waited == 3'd4);
  end

  // Full buffer with a blocked head
  always_comb begin
    if (rst_n) cover (count == 3'd4 && packet && !btb_write && !bim_wr_en);
  end

endmodule
