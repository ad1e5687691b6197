// Indirect-target table writes: the write buffer's wait bound beside the aging
// sweep, and the initialization sweep. FV_SWEEPS and FV_BUFFER pick the groups of
// assertions, because the two groups are proved far faster apart.
module fv_itp_upd (
    input logic clk,

    input logic       ctrl_age_en,
    input logic [4:0] age_period,

    input logic         train_valid_t3,
    input logic [  1:0] train_tid_t3,
    input logic         train_rec_valid_t3,
    input logic [273:0] train_record_t3,
    input logic         oc_valid,
    input logic         oc_ind,
    input logic         oc_misp,
    input logic [ 47:1] oc_target
);

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  localparam integer TABLES = 5;
  localparam logic [63:0] AGE_MASK = 64'd1 << HC_IE_U_BIT;
  localparam logic [9:0] AGE_DONE = 10'(HC_ITP_ROWS);

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [  4:0] wr_en;
  logic [ 44:0] wr_row;
  logic [319:0] wr_data;
  logic [319:0] wr_mask;
  logic [  4:0] wr_age;
  logic         wr_init;
  logic         init_busy;
  logic         age_busy;
  logic [ 15:0] lfsr;
  logic         stat_valid_t3;
  logic [  1:0] stat_tid_t3;
  logic         stat_ind_t3;
  logic         stat_misp_t3;
  logic         stat_no_record_t3;
  logic         stat_alloc_t3;
  logic         stat_alloc_fail_t3;
  logic         pkt_enqueue_t4;
  logic         pkt_drop_t4;

  hc_itp_upd u_upd (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_age_en       (ctrl_age_en),
      .age_period        (age_period),
      .train_valid_t3    (train_valid_t3),
      .train_tid_t3      (train_tid_t3),
      .train_rec_valid_t3(train_rec_valid_t3),
      .train_record_t3   (train_record_t3),
      .oc_valid          (oc_valid),
      .oc_ind            (oc_ind),
      .oc_misp           (oc_misp),
      .oc_target         (oc_target),
      .wr_en             (wr_en),
      .wr_row            (wr_row),
      .wr_data           (wr_data),
      .wr_mask           (wr_mask),
      .wr_age            (wr_age),
      .wr_init           (wr_init),
      .init_busy         (init_busy),
      .age_busy          (age_busy),
      .lfsr              (lfsr),
      .stat_valid_t3     (stat_valid_t3),
      .stat_tid_t3       (stat_tid_t3),
      .stat_ind_t3       (stat_ind_t3),
      .stat_misp_t3      (stat_misp_t3),
      .stat_no_record_t3 (stat_no_record_t3),
      .stat_alloc_t3     (stat_alloc_t3),
      .stat_alloc_fail_t3(stat_alloc_fail_t3),
      .pkt_enqueue_t4    (pkt_enqueue_t4),
      .pkt_drop_t4       (pkt_drop_t4)
  );

  // Every record is invalid until the BPU allocates a block after the sweep
  always_comb begin
    if (rst_n) assume (!(init_busy && train_valid_t3 && train_rec_valid_t3));
  end

  // Write kinds
  wire  [TABLES-1:0] buffer_write = wr_en & ~wr_age & ~{TABLES{wr_init}};
  wire  [TABLES-1:0] age_write = wr_en & wr_age;
  wire               write_cycle = buffer_write != '0;
  wire               sweep_cycle = age_write != '0;

  // Initialization sweep
  logic [       9:0] init_count;
  logic              init_before;
  logic              init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count  <= '0;
      init_before <= 1'b0;
      init_done   <= 1'b0;
    end else begin
      init_before <= init_busy;
      if (init_busy) init_count <= init_count + 10'd1;
      if (init_before && !init_busy) init_done <= 1'b1;
    end
  end

`ifdef FV_SWEEPS
  always_comb begin
    if (rst_n) begin
      assert (init_busy || init_count != '0);
      assert (!init_busy || init_count < 10'(HC_ITP_SWEEP_ROWS));
      assert (!(init_before && !init_busy) || init_count == 10'(HC_ITP_SWEEP_ROWS));
      assert (!(init_done && init_busy));
      assert (!(init_busy && age_busy));
      assert (!(init_busy && (pkt_enqueue_t4 || pkt_drop_t4)));
      assert (!(wr_init && (wr_en & wr_age) != '0));
      assert (!(wr_init && wr_en != '0) || init_busy);
      for (int j = 0; j < TABLES; j++) begin
        if (init_busy) begin
          assert (wr_en[j] && wr_init && wr_row[9*j+:9] == init_count[8:0]);
          assert (wr_mask[64*j+:64] == '1 && wr_data[64*j+:64] == '0);
        end
      end
    end
  end
`endif

  // Aging sweep
  logic [TABLES-1:0][9:0] age_rows;
  logic [TABLES-1:0]      age_lost;
  logic                   age_before;
  logic [TABLES-1:0]      age_pending;

  always_comb begin
    for (int j = 0; j < TABLES; j++) age_pending[j] = age_busy && age_rows[j] != AGE_DONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_rows   <= '0;
      age_lost   <= '0;
      age_before <= 1'b0;
    end else begin
      age_before <= age_busy;
      for (int j = 0; j < TABLES; j++) begin
        if (!age_busy) age_rows[j] <= '0;
        else if (age_write[j]) age_rows[j] <= age_rows[j] + 10'd1;
      end
      age_lost <= age_pending & ~age_write;
    end
  end

  // The sweep's 1,024-cycle bound follows: a pending table writes a row at
  // least every second cycle, and the sweep is busy only while a row is pending.
`ifdef FV_SWEEPS
  always_comb begin
    if (rst_n) begin
      assert (!age_busy || age_pending != '0);
      assert (!(age_before && !age_busy) || age_rows == {TABLES{AGE_DONE}});
      for (int j = 0; j < TABLES; j++) begin
        if (age_write[j]) begin
          assert (age_pending[j] && !init_busy && wr_row[9*j+:9] == age_rows[j][8:0]);
          assert (wr_data[64*j+:64] == '0 && wr_mask[64*j+:64] == AGE_MASK);
        end
        if (age_pending[j] && !age_write[j]) assert (buffer_write[j]);
        if (age_lost[j] && age_pending[j]) assert (age_write[j]);
        if (buffer_write[j]) assert (wr_mask[64*j+:64] == '1);
      end
    end
  end
`endif

`ifdef FV_SWEEPS
  // Unit state behind the counters
  // Without these the induction would have to run through a whole sweep, so we
  // tie each counter of the harness to the row pointer of the unit that it
  // follows, and the lost-port flag to the table's priority bit.
  always_comb begin
    if (rst_n) begin
      if (init_busy) begin
        assert (init_count == {1'b0, u_upd.init_row});
        assert (init_before == (init_count != '0) && !init_done);
        assert (u_upd.pkt_write_t4 == '0);
      end else begin
        assert (init_count == 10'(HC_ITP_SWEEP_ROWS));
        assert (init_done == !init_before);
      end
      for (int j = 0; j < TABLES; j++) begin
        if (age_busy)
          assert (age_rows[j] == {u_upd.u_age.table_done[j], u_upd.u_age.row_pointer[9*j+:9]});
        if (age_lost[j]) assert (u_upd.u_wbuf.sweep_priority[j]);
      end
    end
  end
`endif

  // Write buffer, with bounds on the packets held
  logic [2:0] held_min;
  logic [2:0] held_max;
  logic       blocked_before;
  logic [6:0] recent_enqueues;
  logic [3:0] grown_min;
  logic [3:0] grown_max;

  always_comb begin
    grown_min = 4'(held_min) + 4'(pkt_enqueue_t4);
    grown_max = 4'(held_max) + 4'(pkt_enqueue_t4);
    if (write_cycle && !sweep_cycle && grown_max != '0) grown_max = grown_max - 4'd1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_min <= '0;
      held_max <= '0;
      blocked_before <= 1'b0;
      recent_enqueues <= '0;
    end else begin
      held_min <= grown_min > 4'(write_cycle) ? 3'(grown_min - 4'(write_cycle)) : 3'd0;
      held_max <= grown_max > 4'd4 ? 3'd4 : 3'(grown_max);
      blocked_before <= held_min != '0 && !write_cycle;
      recent_enqueues <= {recent_enqueues[5:0], pkt_enqueue_t4};
    end
  end

`ifdef FV_BUFFER
  always_comb begin
    if (rst_n) begin
      if (write_cycle) assert (held_max != '0);
      if (held_min != '0 && !write_cycle) assert (sweep_cycle);
      if (blocked_before) assert (write_cycle);
      assert (held_min <= 3'($countones(recent_enqueues)));
      if (pkt_enqueue_t4) assert (held_min < 3'd4);
      if (pkt_drop_t4) assert (held_max == 3'd4);
      assert (!(pkt_enqueue_t4 && pkt_drop_t4));
      assert (held_min <= held_max);
    end
  end
`endif

`ifdef FV_BUFFER
  // Unit state behind the bounds
  // The wait bound spans seven cycles, too long for a short induction, so we
  // say how far along each held packet is. The head leaves in this cycle
  // unless one of its tables has the sweep's priority, and in the next one
  // otherwise, and every packet behind it takes up to two cycles more. The
  // packet p places behind the head must then have been enqueued within the
  // last 7 - 2p cycles, or 6 - 2p while the head may still need two.
  wire  [       2:0] packets = u_upd.u_wbuf.count_q;
  wire  [       1:0] head = u_upd.u_wbuf.head_ptr;
  wire  [       1:0] tail = u_upd.u_wbuf.tail_ptr;
  wire  [      19:0] slot_pending = u_upd.u_wbuf.pending;
  wire  [TABLES-1:0] head_pending = slot_pending[TABLES*head+:TABLES];
  wire               head_slow = (head_pending & u_upd.u_wbuf.sweep_priority) != '0;
  logic [       6:0] window;

  always_comb begin
    window = '0;
    if (rst_n) begin
      assert (packets <= 3'd4 && tail == head + packets[1:0]);
      for (int s = 0; s < 4; s++) begin
        assert ((3'(2'(s - head)) < packets) == (slot_pending[TABLES*s+:TABLES] != '0));
      end
      if (init_busy) assert (packets == '0 && u_upd.pkt_write_t4 == '0);
      assert (held_min <= packets && packets <= held_max && held_max <= 3'd4);
      if (blocked_before) assert (packets != '0 && !head_slow);
      for (int p = 0; p < 4; p++) begin
        window = 7'((8'd1 << (7 - 2 * p - int'(head_slow))) - 8'd1);
        if (p < packets) assert (3'($countones(recent_enqueues & window)) >= packets - 3'(p));
      end
    end
  end
`endif

  // A full buffer during a sweep, and a meeting lost by each side
  // The cover search is far faster with no trainings during the first sweep, and
  // the BPU retires nothing then.
  always_comb begin
    if (rst_n) begin
`ifdef FV_COVER
      assume (!(init_busy && train_valid_t3));
`endif
      cover (pkt_drop_t4 && age_busy);
      cover (age_lost[0] && age_write[0]);
      cover (blocked_before && write_cycle);
    end
  end

endmodule
