// Per-thread global and path history, with the folded histories of the tagged tables
//
// Each thread has a 1,024-bit circular buffer in flops, a head pointer, a
// 16-bit path history and 21 folds, which the s1 block advances incrementally
// with the bits that leave each window. An override in s3 restores the block's
// pre-block state from our own s2 and s3 copies and applies the final bits. A
// repair rebuilds the buffer from the checkpoint, and in the next cycle we
// refold the thread from the buffer.

`include "hc_widths.vh"

module hc_ghr (
    input wire clk,
    input wire rst_n,

    // s1 push
    input wire       valid_s1,
    input wire [1:0] tid_s1,
    input wire [1:0] push_count_s1,
    input wire [1:0] push_bits_s1,
    input wire       path_shift_s1,
    input wire [1:0] path_bits_s1,

    // pre-block state of the s1 thread, for the checkpoint
    output wire [ 9:0] head_s1,
    output wire [15:0] path_s1,

    // pre-block folds of the s1 thread, for the tagged hashes
    output wire [`HC_FOLDS_W-1:0] fold_s1,

    // override in s3
    input wire        ovr_valid_s3,
    input wire [ 1:0] ovr_tid_s3,
    input wire [ 9:0] ovr_head_s3,
    input wire [15:0] ovr_path_s3,
    input wire [ 1:0] ovr_push_count_s3,
    input wire [ 1:0] ovr_push_bits_s3,
    input wire        ovr_path_shift_s3,
    input wire [ 1:0] ovr_path_bits_s3,

    // flush repair
    input wire        repair_valid,
    input wire [ 1:0] repair_tid,
    input wire [ 1:0] repair_kind,
    input wire [ 3:0] repair_offset,
    input wire [ 2:0] repair_type,
    input wire        repair_taken,
    input wire [ 9:0] repair_head,
    input wire [15:0] repair_path,
    input wire [ 1:0] repair_window_bits,
    input wire [ 1:0] repair_slot_valid,
    input wire [ 7:0] repair_slot_offset,
    input wire [ 5:0] repair_slot_type,
    input wire [ 1:0] repair_slot_taken
);

  `include "hc_params.vh"

  // Smaller sizes are for proofs. HIST_BITS must be a power of two and the
  // lengths must rise, each between 4 and HIST_BITS - 4, because an override
  // relies on the window below the restored head being untouched by the two
  // blocks behind.
  parameter integer HIST_BITS = HC_GHR_BITS;
  parameter integer LEN_1 = HC_HIST_LEN_1;
  parameter integer LEN_2 = HC_HIST_LEN_2;
  parameter integer LEN_3 = HC_HIST_LEN_3;
  parameter integer LEN_4 = HC_HIST_LEN_4;
  parameter integer LEN_5 = HC_HIST_LEN_5;
  parameter integer LEN_6 = HC_HIST_LEN_6;
  parameter integer LEN_7 = HC_HIST_LEN_7;

  localparam integer INDEX_W = $clog2(HIST_BITS);
  localparam [INDEX_W-1:0] INDEX_ONE = 1;
  localparam [INDEX_W-1:0] INDEX_TWO = 2;
  localparam integer IDX_FOLDS_W = HC_TAGE_TABLES * HC_FOLD_IDX_W;
  localparam integer TAG1_FOLDS_W = HC_TAGE_TABLES * HC_FOLD_TAG1_W;
  localparam integer TAG2_FOLDS_W = HC_TAGE_TABLES * HC_FOLD_TAG2_W;

  wire [HC_GHR_PTR_W-1:0] head              [0:HC_THREADS-1];
  wire [   HC_PATH_W-1:0] path              [0:HC_THREADS-1];
  wire [   HIST_BITS-1:0] buffer            [0:HC_THREADS-1];
  wire [  HC_FOLDS_W-1:0] folds             [0:HC_THREADS-1];

  wire                    repair_restart;
  wire                    repair_mispredict;
  wire                    replay_slot_0;
  wire                    replay_slot_1;
  wire                    repair_flush_bit;
  reg  [             1:0] repair_count;
  reg  [             2:0] repair_bits;
  wire [   HC_PATH_W-1:0] repair_path_next;

  // Repair pushes
  // Checkpointed conditional slots below the flush offset go first, in
  // offset order, then the outcome of a conditional mispredict.
  assign repair_restart = (repair_kind == HC_FLUSH_RESTART);
  assign repair_mispredict = (repair_kind == HC_FLUSH_MISPREDICT);
  assign replay_slot_0 = repair_slot_valid[0] && (repair_slot_type[2:0] == HC_TYPE_COND)
                      && (repair_slot_offset[3:0] < repair_offset);
  assign replay_slot_1 = repair_slot_valid[1] && (repair_slot_type[5:3] == HC_TYPE_COND)
                      && (repair_slot_offset[7:4] < repair_offset);
  assign repair_flush_bit = repair_mispredict && (repair_type == HC_TYPE_COND);

  always @(*) begin
    case ({
      repair_flush_bit, replay_slot_1, replay_slot_0
    })
      3'b001: begin
        repair_count = 2'd1;
        repair_bits  = {2'b00, repair_slot_taken[0]};
      end
      // Slot 1 of a block sits behind a not-taken conditional slot 0 at a lower offset,
      // so it never counts without slot 0, here or in 3'b110.
      /* verilator coverage_off */
      3'b010: begin
        repair_count = 2'd1;
        repair_bits  = {2'b00, repair_slot_taken[1]};
      end
      /* verilator coverage_on */
      3'b011: begin
        repair_count = 2'd2;
        repair_bits  = {1'b0, repair_slot_taken[1], repair_slot_taken[0]};
      end
      3'b100: begin
        repair_count = 2'd1;
        repair_bits  = {2'b00, repair_taken};
      end
      3'b101: begin
        repair_count = 2'd2;
        repair_bits  = {1'b0, repair_taken, repair_slot_taken[0]};
      end
      // Slot 1 without slot 0, unreachable as above
      /* verilator coverage_off */
      3'b110: begin
        repair_count = 2'd2;
        repair_bits  = {1'b0, repair_taken, repair_slot_taken[1]};
      end
      /* verilator coverage_on */
      3'b111: begin
        repair_count = 2'd3;
        repair_bits  = {repair_taken, repair_slot_taken[1], repair_slot_taken[0]};
      end
      default: begin
        repair_count = 2'd0;
        repair_bits  = 3'b000;
      end
    endcase
  end

  assign repair_path_next = (repair_mispredict && repair_taken) ?
                            {repair_path[HC_PATH_W-3:0], repair_offset[1:0] ^ repair_window_bits} :
                            repair_path;


  // s1 thread view
  wire [HIST_BITS-1:0] buffer_s1 = buffer[tid_s1];
  wire [  INDEX_W-1:0] head_index_s1 = head[tid_s1][INDEX_W-1:0];
  wire [HC_OUTGOING_W-1:0] outgoing_s1;
  wire [   HC_FOLDS_W-1:0] push_folds;

  assign head_s1 = head[tid_s1];
  assign path_s1 = path[tid_s1];
  assign fold_s1 = folds[tid_s1];

  // Outgoing bits of the s1 block
  // Bit 2*(i-1)+k leaves table i on push k. Both reads sit below the head
  // before the push, so the block's own bits never feed them.
  genvar i;
  genvar k;
  generate
    for (i = 1; i <= HC_TAGE_TABLES; i = i + 1) begin : g_outgoing
      localparam integer LENGTH = (i == 1) ? LEN_1 : (i == 2) ? LEN_2 : (i == 3) ? LEN_3 :
                                  (i == 4) ? LEN_4 : (i == 5) ? LEN_5 : (i == 6) ? LEN_6 : LEN_7;
      for (k = 0; k < 2; k = k + 1) begin : g_push
        localparam integer DISTANCE = (HIST_BITS - LENGTH + k) % HIST_BITS;
        wire [INDEX_W-1:0] read_index = head_index_s1 + DISTANCE[INDEX_W-1:0];
        assign outgoing_s1[2*(i-1)+k] = buffer_s1[read_index];
      end
    end
  endgenerate

  hc_ghr_fold_push #(
      .LEN_1(LEN_1),
      .LEN_2(LEN_2),
      .LEN_3(LEN_3),
      .LEN_4(LEN_4),
      .LEN_5(LEN_5),
      .LEN_6(LEN_6),
      .LEN_7(LEN_7)
  ) u_push_s1 (
      .folds     (fold_s1),
      .outgoing  (outgoing_s1),
      .push_count(push_count_s1),
      .push_bits (push_bits_s1),
      .folds_next(push_folds)
  );

  // s2 and s3 copies
  // Plain data flops. Only a live overridden block reads the s3 copy, and it
  // wrote that copy itself two cycles earlier.
  reg [   HC_FOLDS_W-1:0] fold_s2;
  reg [   HC_FOLDS_W-1:0] fold_s3;
  reg [HC_OUTGOING_W-1:0] outgoing_s2;
  reg [HC_OUTGOING_W-1:0] outgoing_s3;
  wire [   HC_FOLDS_W-1:0] ovr_folds;

  always @(posedge clk) begin
    fold_s2     <= fold_s1;
    outgoing_s2 <= outgoing_s1;
    fold_s3     <= fold_s2;
    outgoing_s3 <= outgoing_s2;
  end

  hc_ghr_fold_push #(
      .LEN_1(LEN_1),
      .LEN_2(LEN_2),
      .LEN_3(LEN_3),
      .LEN_4(LEN_4),
      .LEN_5(LEN_5),
      .LEN_6(LEN_6),
      .LEN_7(LEN_7)
  ) u_push_s3 (
      .folds     (fold_s3),
      .outgoing  (outgoing_s3),
      .push_count(ovr_push_count_s3),
      .push_bits (ovr_push_bits_s3),
      .folds_next(ovr_folds)
  );

  wire [HC_PATH_W-1:0] ovr_path_next = ovr_path_shift_s3 ?
                                       {ovr_path_s3[HC_PATH_W-3:0], ovr_path_bits_s3} :
                                       ovr_path_s3;

  // Refold after a repair
  // We take the newest-first view of the repaired buffer in the repair cycle
  // and register it, and the XOR trees run in the next cycle. With the thread
  // mux, the rotate and the trees in one cycle the path had no margin at the
  // slow corner. A restart needs no refold, its folds are cleared already.
  reg refold_valid;
  reg [1:0] refold_tid;
  reg [HIST_BITS-1:0] rotated;
  reg [LEN_7-1:0] recent_next;
  reg [LEN_7-1:0] recent;
  wire [HC_FOLDS_W-1:0] refold_folds;

  wire [HIST_BITS-1:0] buffer_repair = buffer[repair_tid];
  wire [INDEX_W-1:0] head_repair = repair_head[INDEX_W-1:0];

  // Old bits below the restored head, newest first: the bit-reversed buffer
  // rotated left by the head
  integer b;
  integer stage;
  always @(*) begin
    for (b = 0; b < HIST_BITS; b = b + 1) rotated[b] = buffer_repair[HIST_BITS-1-b];
    for (stage = 0; stage < INDEX_W; stage = stage + 1) begin
      if (head_repair[stage])
        rotated = (rotated << (1 << stage)) | (rotated >> (HIST_BITS - (1 << stage)));
    end
  end

  // Repair bits in front, the last pushed at bit 0
  always @(*) begin
    case (repair_count)
      2'd1: recent_next = {rotated[LEN_7-2:0], repair_bits[0]};
      2'd2: recent_next = {rotated[LEN_7-3:0], repair_bits[0], repair_bits[1]};
      2'd3: recent_next = {rotated[LEN_7-4:0], repair_bits[0], repair_bits[1], repair_bits[2]};
      default: recent_next = rotated[LEN_7-1:0];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refold_valid <= 1'b0;
      refold_tid   <= 2'd0;
    end else begin
      refold_valid <= repair_valid && !repair_restart;
      refold_tid   <= repair_tid;
    end
  end

  always @(posedge clk) begin
    if (repair_valid) recent <= recent_next;
  end

  generate
    for (i = 1; i <= HC_TAGE_TABLES; i = i + 1) begin : g_refold
      localparam integer LENGTH = (i == 1) ? LEN_1 : (i == 2) ? LEN_2 : (i == 3) ? LEN_3 :
                                  (i == 4) ? LEN_4 : (i == 5) ? LEN_5 : (i == 6) ? LEN_6 : LEN_7;

      hc_ghr_fold_tree #(
          .WIDTH (HC_FOLD_IDX_W),
          .LENGTH(LENGTH)
      ) u_idx (
          .recent(recent[LENGTH-1:0]),
          .fold  (refold_folds[HC_FOLD_IDX_LSB+(i-1)*HC_FOLD_IDX_W+:HC_FOLD_IDX_W])
      );

      hc_ghr_fold_tree #(
          .WIDTH (HC_FOLD_TAG1_W),
          .LENGTH(LENGTH)
      ) u_tag1 (
          .recent(recent[LENGTH-1:0]),
          .fold  (refold_folds[HC_FOLD_TAG1_LSB+(i-1)*HC_FOLD_TAG1_W+:HC_FOLD_TAG1_W])
      );

      hc_ghr_fold_tree #(
          .WIDTH (HC_FOLD_TAG2_W),
          .LENGTH(LENGTH)
      ) u_tag2 (
          .recent(recent[LENGTH-1:0]),
          .fold  (refold_folds[HC_FOLD_TAG2_LSB+(i-1)*HC_FOLD_TAG2_W+:HC_FOLD_TAG2_W])
      );
    end
  endgenerate

  // Thread state
  genvar t;
  generate
    for (t = 0; t < HC_THREADS; t = t + 1) begin : g_thread
      reg [HIST_BITS-1:0] history;
      reg [HC_GHR_PTR_W-1:0] head_reg;
      reg [HC_PATH_W-1:0] path_reg;
      reg [IDX_FOLDS_W-1:0] fold_idx;
      reg [TAG1_FOLDS_W-1:0] fold_tag1;
      reg [TAG2_FOLDS_W-1:0] fold_tag2;

      wire repair_hit = repair_valid && (repair_tid == t);
      wire ovr_hit = ovr_valid_s3 && (ovr_tid_s3 == t) && !repair_hit;
      wire push_hit = valid_s1 && (tid_s1 == t) && !repair_hit && !ovr_hit;
      wire refold_hit = refold_valid && (refold_tid == t);
      wire clear = repair_hit && repair_restart;

      // Buffer writes
      wire [INDEX_W-1:0] write_index_0 = repair_hit ? repair_head[INDEX_W-1:0] :
                                         ovr_hit ? ovr_head_s3[INDEX_W-1:0] : head_reg[INDEX_W-1:0];
      wire [INDEX_W-1:0] write_index_1 = write_index_0 + INDEX_ONE;
      wire [INDEX_W-1:0] write_index_2 = write_index_0 + INDEX_TWO;
      wire [1:0] write_count = repair_hit ? repair_count :
                               ovr_hit ? ovr_push_count_s3 :
                               push_hit ? push_count_s1 : 2'd0;
      wire [2:0] write_bits = repair_hit ? repair_bits :
                              ovr_hit ? {1'b0, ovr_push_bits_s3} : {1'b0, push_bits_s1};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          history <= {HIST_BITS{1'b0}};
        end else if (clear) begin
          history <= {HIST_BITS{1'b0}};
        end else begin
          if (write_count >= 2'd1) history[write_index_0] <= write_bits[0];
          if (write_count >= 2'd2) history[write_index_1] <= write_bits[1];
          if (write_count == 2'd3) history[write_index_2] <= write_bits[2];
        end
      end

      // Head and path
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_reg <= {HC_GHR_PTR_W{1'b0}};
          path_reg <= {HC_PATH_W{1'b0}};
        end else if (clear) begin
          head_reg <= {HC_GHR_PTR_W{1'b0}};
          path_reg <= {HC_PATH_W{1'b0}};
        end else if (repair_hit) begin
          head_reg <= repair_head + {8'd0, repair_count};
          path_reg <= repair_path_next;
        end else if (ovr_hit) begin
          head_reg <= ovr_head_s3 + {8'd0, ovr_push_count_s3};
          path_reg <= ovr_path_next;
        end else if (push_hit) begin
          head_reg <= head_reg + {8'd0, push_count_s1};
          if (path_shift_s1) path_reg <= {path_reg[HC_PATH_W-3:0], path_bits_s1};
        end
      end

      // Folds
      // A repair leaves the folds alone and the refold of the next cycle
      // replaces them. The thread has no s1 block and no live s3 block in
      // that cycle, so the refold never competes with a push.
      wire [HC_FOLDS_W-1:0] folds_next = refold_hit ? refold_folds :
                                         ovr_hit ? ovr_folds : push_folds;
      wire fold_load = refold_hit || ovr_hit || push_hit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fold_idx  <= {IDX_FOLDS_W{1'b0}};
          fold_tag1 <= {TAG1_FOLDS_W{1'b0}};
          fold_tag2 <= {TAG2_FOLDS_W{1'b0}};
        end else if (clear) begin
          fold_idx  <= {IDX_FOLDS_W{1'b0}};
          fold_tag1 <= {TAG1_FOLDS_W{1'b0}};
          fold_tag2 <= {TAG2_FOLDS_W{1'b0}};
        end else if (!repair_hit && fold_load) begin
          fold_idx  <= folds_next[HC_FOLD_IDX_LSB+:IDX_FOLDS_W];
          fold_tag1 <= folds_next[HC_FOLD_TAG1_LSB+:TAG1_FOLDS_W];
          fold_tag2 <= folds_next[HC_FOLD_TAG2_LSB+:TAG2_FOLDS_W];
        end
      end

      assign head[t]   = head_reg;
      assign path[t]   = path_reg;
      assign buffer[t] = history;
      assign folds[t]  = {fold_tag2, fold_tag1, fold_idx};
    end
  endgenerate

endmodule
