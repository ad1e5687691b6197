// Indirect-target table writes: the two sweeps, write forms and the write buffer bound

// The internal reset both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_itp_writes #(
    // 0 at the second binding of one design, so that events are counted once
    parameter bit COUNTS = 1'b1,
    // 1 where rst_n is the port reset, ahead of the unit's two-flop synchronizer
    parameter bit SYNC_RESET = 1'b0,
    // 1 where the unit's sweep state below is connected
    parameter bit STATE_SEEN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_due,

    input logic [  4:0] wr_en,
    input logic [ 44:0] wr_row,
    input logic [319:0] wr_data,
    input logic [319:0] wr_mask,
    input logic [  9:0] wr_source,

    input logic init_busy,
    input logic age_busy,
    input logic pkt_enqueue,
    input logic pkt_drop,

    // unit state
    input logic [ 8:0] init_row,
    input logic [ 4:0] packet_t4,
    input logic [44:0] age_pointer,
    input logic [ 4:0] age_done,
    input logic [ 4:0] sweep_priority,
    input logic [ 2:0] buffer_count,
    input logic [ 1:0] buffer_head,
    input logic [ 1:0] buffer_tail,
    input logic [19:0] buffer_pending
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = 5;
  localparam logic [63:0] AGE_MASK = 64'd1 << HC_IE_U_BIT;
  localparam logic [9:0] AGE_DONE = 10'(HC_ITP_ROWS);
  localparam integer AGE_CYCLES_MAX = 2 * HC_ITP_ROWS;

  // Write kinds
  logic [TABLES-1:0] buffer_write;
  logic [TABLES-1:0] age_write;
  logic [TABLES-1:0] init_write;

  always_comb begin
    for (int j = 0; j < TABLES; j++) begin
      buffer_write[j] = wr_en[j] && wr_source[2*j+:2] == HC_ITP_SRC_BUFFER;
      age_write[j] = wr_en[j] && wr_source[2*j+:2] == HC_ITP_SRC_AGE;
      init_write[j] = wr_en[j] && wr_source[2*j+:2] == HC_ITP_SRC_INIT;
    end
  end

  // Internal reset
  logic [1:0] reset_sync;
  logic       reset_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_sync <= '0;
    else reset_sync <= {reset_sync[0], 1'b1};
  end

  assign reset_n = SYNC_RESET ? reset_sync[1] : rst_n;

  wire        write_cycle = buffer_write != '0;
  wire        sweep_cycle = age_write != '0;

  // Initialization sweep
  logic [9:0] init_count;
  logic       init_before;
  logic       init_done;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      init_count  <= '0;
      init_before <= 1'b0;
      init_done   <= 1'b0;
    end else begin
      init_before <= init_busy;
      if (init_busy) init_count <= init_count + 10'd1;
      if (init_before && !init_busy) init_done <= 1'b1;
    end
  end

  init_started :
  assert property (@(posedge clk) disable iff (!reset_n) sweep_due |-> init_busy || init_count != '0)
  else $error("%m: initialization sweep not started when due");

  init_bounded :
  assert property (@(posedge clk) disable iff (!reset_n)
    init_busy |-> init_count < 10'(HC_ITP_SWEEP_ROWS))
  else $error("%m: initialization sweep busy for more than %0d cycles", HC_ITP_SWEEP_ROWS);

  init_length_exact :
  assert property (@(posedge clk) disable iff (!reset_n)
    init_before && !init_busy |-> init_count == 10'(HC_ITP_SWEEP_ROWS))
  else $error("%m: initialization sweep ended after %0d cycles", init_count);

  init_once :
  assert property (@(posedge clk) disable iff (!reset_n) init_done |-> !init_busy)
  else $error("%m: initialization sweep restarted without a reset");

  init_no_aging :
  assert property (@(posedge clk) disable iff (!reset_n) init_busy |-> !age_busy)
  else $error("%m: aging sweep during the initialization sweep");

  init_no_packet :
  assert property (@(posedge clk) disable iff (!reset_n) init_busy |-> !pkt_enqueue && !pkt_drop)
  else $error("%m: training packet during the initialization sweep");

  // Aging sweep
  // Each table's row pointer is followed from the aging writes themselves.
  logic [TABLES-1:0][9:0] age_rows;
  logic [TABLES-1:0]      age_lost;
  logic [      10:0]      age_cycles;
  logic                   age_before;
  logic [TABLES-1:0]      age_pending;

  always_comb begin
    for (int j = 0; j < TABLES; j++) age_pending[j] = age_busy && age_rows[j] != AGE_DONE;
  end

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      age_rows   <= '0;
      age_lost   <= '0;
      age_cycles <= '0;
      age_before <= 1'b0;
    end else begin
      age_before <= age_busy;
      age_cycles <= !age_busy ? 11'd0 : age_cycles != '1 ? age_cycles + 11'd1 : age_cycles;
      for (int j = 0; j < TABLES; j++) begin
        if (!age_busy) age_rows[j] <= '0;
        else if (age_write[j]) age_rows[j] <= age_rows[j] + 10'd1;
      end
      age_lost <= age_pending & ~age_write;
    end
  end

  age_sweep_ends :
  assert property (@(posedge clk) disable iff (!reset_n) age_busy |-> age_pending != '0)
  else $error("%m: aging sweep still busy after every table was done");

  age_sweep_complete :
  assert property (@(posedge clk) disable iff (!reset_n)
    age_before && !age_busy |-> age_rows == {TABLES{AGE_DONE}})
  else $error("%m: aging sweep ended before every table was done");

  age_sweep_length :
  assert property (@(posedge clk) disable iff (!reset_n)
    age_busy |-> age_cycles < 11'(AGE_CYCLES_MAX))
  else $error("%m: aging sweep still running after %0d cycles", AGE_CYCLES_MAX);

  genvar j;
  generate
    for (j = 0; j < TABLES; j = j + 1) begin : g_table
      wire [ 8:0] row = wr_row[9*j+:9];
      wire [63:0] data = wr_data[64*j+:64];
      wire [63:0] mask = wr_mask[64*j+:64];

      write_source_known :
      assert property (@(posedge clk) disable iff (!reset_n) wr_en[j] |-> wr_source[2*j+:2] != 2'd3)
      else $error("%m: T%0d write from no known source", j + 1);

      init_write_form :
      assert property (@(posedge clk) disable iff (!reset_n)
        init_busy |-> init_write[j] && row == init_count[8:0] && &mask && data == '0)
      else
        $error(
            "%m: sweep cycle %0d T%0d write en %b source %0d row %0d is not the sweep write",
            init_count,
            j + 1,
            wr_en[j],
            wr_source[2*j+:2],
            row
        );

      init_write_in_sweep :
      assert property (@(posedge clk) disable iff (!reset_n) init_write[j] |-> init_busy)
      else $error("%m: T%0d initialization write outside the sweep", j + 1);

      age_write_in_order :
      assert property (@(posedge clk) disable iff (!reset_n)
        age_write[j] |-> age_pending[j] && !init_busy && row == age_rows[j][8:0] &&
                         data == '0 && mask == AGE_MASK)
      else
        $error(
            "%m: T%0d aging write to row %0d mask %h, expected row %0d of a running sweep",
            j + 1,
            row,
            mask,
            age_rows[j]
        );

      // The sweep gives its port up only to a buffered write, and then for one cycle
      age_waits_for_buffer :
      assert property (@(posedge clk) disable iff (!reset_n)
        age_pending[j] && !age_write[j] |-> buffer_write[j])
      else $error("%m: T%0d aging row %0d held back with the port free", j + 1, age_rows[j]);

      age_row_waits_once :
      assert property (@(posedge clk) disable iff (!reset_n)
        age_lost[j] && age_pending[j] |-> age_write[j])
      else $error("%m: T%0d aging row %0d lost the port twice in a row", j + 1, age_rows[j]);

      buffer_write_whole_row :
      assert property (@(posedge clk) disable iff (!reset_n) buffer_write[j] |-> &mask)
      else $error("%m: T%0d buffered write to row %0d with mask %h", j + 1, row, mask);
    end
  endgenerate

  // Unit state behind the counters
  // The proof of the sweeps needs these ties to close its induction in two
  // steps, so they are checked here too.
  if (STATE_SEEN) begin : g_state
    init_row_followed :
    assert property (@(posedge clk) disable iff (!reset_n)
      init_busy |-> init_count == {1'b0, init_row} && init_before == (init_count != '0) && !init_done)
    else $error("%m: initialization sweep at row %0d after %0d cycles", init_row, init_count);

    init_count_final :
    assert property (@(posedge clk) disable iff (!reset_n)
      !init_busy |-> init_count == 10'(HC_ITP_SWEEP_ROWS) && init_done == !init_before)
    else $error("%m: initialization sweep over after %0d cycles", init_count);

    init_no_t4_packet :
    assert property (@(posedge clk) disable iff (!reset_n) init_busy |-> packet_t4 == '0)
    else $error("%m: t4 packet %b during the initialization sweep", packet_t4);

    for (genvar t = 0; t < TABLES; t++) begin : g_table
      age_pointer_followed :
      assert property (@(posedge clk) disable iff (!reset_n)
        age_busy |-> age_rows[t] == {age_done[t], age_pointer[9*t+:9]})
      else
        $error(
            "%m: T%0d aging pointer %0d done %b, %0d rows written",
            t + 1,
            age_pointer[9*t+:9],
            age_done[t],
            age_rows[t]
        );

      age_lost_gives_priority :
      assert property (@(posedge clk) disable iff (!reset_n) age_lost[t] |-> sweep_priority[t])
      else $error("%m: T%0d aging row lost the port and the sweep has no priority", t + 1);
    end
  end

  // Write buffer
  // The packets are not seen, so we keep bounds on how many are held. Every packet
  // has a write and only the oldest writes, so a cycle with buffered writes sends out
  // at most one packet, and exactly one when no aging write could have held part of
  // it back. Without a sweep the two bounds are equal.
  logic [2:0] held_min;
  logic [2:0] held_max;
  logic       blocked_before;
  logic [6:0] recent_enqueues;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      held_min <= '0;
      held_max <= '0;
      blocked_before <= 1'b0;
      recent_enqueues <= '0;
    end else begin
      automatic logic [3:0] grown_min = 4'(held_min) + 4'(pkt_enqueue);
      automatic logic [3:0] grown_max = 4'(held_max) + 4'(pkt_enqueue);
      held_min <= grown_min > 4'(write_cycle) ? 3'(grown_min - 4'(write_cycle)) : 3'd0;
      if (write_cycle && !sweep_cycle && grown_max != '0) grown_max = grown_max - 4'd1;
      held_max <= grown_max > 4'd4 ? 3'd4 : 3'(grown_max);
      blocked_before <= held_min != '0 && !write_cycle;
      recent_enqueues <= {recent_enqueues[5:0], pkt_enqueue};
    end
  end

  buffer_write_has_packet :
  assert property (@(posedge clk) disable iff (!reset_n) write_cycle |-> held_max != '0)
  else $error("%m: buffered write %b with no packet left in the buffer", buffer_write);

  buffer_goes_unless_swept :
  assert property (@(posedge clk) disable iff (!reset_n) held_min != '0 && !write_cycle |-> sweep_cycle)
  else $error("%m: %0d or more packets held and no write, with no aging write", held_min);

  buffer_loses_once :
  assert property (@(posedge clk) disable iff (!reset_n) blocked_before |-> write_cycle)
  else $error("%m: oldest packet held back by the aging sweep two cycles in a row");

  // The oldest of up to three packets ahead of a new one has begun writing by the
  // enqueue cycle, and each leaves within two cycles of its first write cycle, so a
  // packet leaves by the end of the seventh cycle after its enqueue.
  wire [2:0] recent_count = 3'($countones(recent_enqueues));

  buffer_leaves_in_time :
  assert property (@(posedge clk) disable iff (!reset_n) held_min <= recent_count)
  else
    $error(
        "%m: %0d or more packets held, only %0d enqueued in the last seven cycles",
        held_min,
        recent_count
    );

  enqueue_with_room :
  assert property (@(posedge clk) disable iff (!reset_n) pkt_enqueue |-> held_min < 3'd4)
  else $error("%m: packet enqueued into a full buffer");

  drop_when_full :
  assert property (@(posedge clk) disable iff (!reset_n) pkt_drop |-> held_max == 3'd4)
  else $error("%m: packet dropped with at most %0d packets held", held_max);

  buffer_bounds_ordered :
  assert property (@(posedge clk) disable iff (!reset_n) held_min <= held_max)
  else $error("%m: at least %0d and at most %0d packets held", held_min, held_max);

  enqueue_or_drop :
  assert property (@(posedge clk) disable iff (!reset_n) !(pkt_enqueue && pkt_drop))
  else $error("%m: packet enqueued and dropped in one cycle");

  // Buffer state behind the bounds
  // The buffer proof needs these to close its induction in two steps, so they
  // are checked here too. The packet p places behind the head must have been
  // enqueued within the last 7 - 2p cycles, or 6 - 2p while one of the head's
  // tables has the sweep's priority.
  if (STATE_SEEN) begin : g_buffer_state
    wire [TABLES-1:0] head_pending = buffer_pending[TABLES*buffer_head+:TABLES];
    wire              head_slow = (head_pending & sweep_priority) != '0;

    buffer_count_in_range :
    assert property (@(posedge clk) disable iff (!reset_n)
      buffer_count <= 3'd4 && buffer_tail == buffer_head + buffer_count[1:0])
    else
      $error(
          "%m: buffer head %0d tail %0d holds %0d packets", buffer_head, buffer_tail, buffer_count
      );

    buffer_empty_in_init :
    assert property (@(posedge clk) disable iff (!reset_n)
      init_busy |-> buffer_count == '0 && packet_t4 == '0)
    else $error("%m: %0d packets held during the initialization sweep", buffer_count);

    buffer_count_bounded :
    assert property (@(posedge clk) disable iff (!reset_n)
      held_min <= buffer_count && buffer_count <= held_max)
    else
      $error(
          "%m: buffer holds %0d packets, bounds are %0d and %0d", buffer_count, held_min, held_max
      );

    buffer_blocked_head :
    assert property (@(posedge clk) disable iff (!reset_n)
      blocked_before |-> buffer_count != '0 && !head_slow)
    else $error("%m: head blocked in the cycle before and still has the sweep's priority");

    for (genvar s = 0; s < 4; s++) begin : g_slot
      buffer_slot_pending :
      assert property (@(posedge clk) disable iff (!reset_n)
        (3'(2'(s - buffer_head)) < buffer_count) == (buffer_pending[TABLES*s+:TABLES] != '0))
      else
        $error(
            "%m: slot %0d pending %b with head %0d and %0d packets",
            s,
            buffer_pending[TABLES*s+:TABLES],
            buffer_head,
            buffer_count
        );
    end

    for (genvar p = 0; p < 4; p++) begin : g_place
      wire [6:0] window = 7'((8'd1 << (7 - 2 * p - int'(head_slow))) - 8'd1);
      wire [2:0] enqueued = 3'($countones(recent_enqueues & window));

      buffer_place_in_time :
      assert property (@(posedge clk) disable iff (!reset_n)
        p < buffer_count |-> enqueued >= buffer_count - 3'(p))
      else
        $error(
            "%m: %0d packets held, place %0d has only %0d enqueues in its window",
            buffer_count,
            p,
            enqueued
        );
    end
  end

  // Sweep meetings, for the testbench report
  always_ff @(posedge clk) begin
    if (COUNTS && reset_n) begin
      for (int t = 0; t < TABLES; t++) begin
        if (age_pending[t] && buffer_write[t]) hc_chk_pkg::itp_sweep_meetings++;
      end
    end
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
