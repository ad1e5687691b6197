// Per-thread global and path history
//
// Every thread has a 1,024-bit circular history buffer in flops, a head
// pointer and a 16-bit path history. The s1 block pushes its 0 to 2 history
// bits at the head and may shift the path. A flush being processed rebuilds
// the thread's state from the block's checkpoint instead, with up to three
// pushes, and wins over an s1 push of the same thread.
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

  wire [HC_GHR_PTR_W-1:0] head              [0:HC_THREADS-1];
  wire [   HC_PATH_W-1:0] path              [0:HC_THREADS-1];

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

  // Thread state
  genvar t;
  generate
    for (t = 0; t < HC_THREADS; t = t + 1) begin : g_thread
      // Nothing reads the buffer until the folded histories of the tagged
      // tables are built. The unit testbench checks it by hierarchical name.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [HC_GHR_BITS-1:0] history;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [HC_GHR_PTR_W-1:0] head_reg;
      reg [HC_PATH_W-1:0] path_reg;

      wire repair_hit = repair_valid && (repair_tid == t);
      wire push_hit = valid_s1 && (tid_s1 == t);
      wire clear = repair_hit && repair_restart;

      wire [HC_GHR_PTR_W-1:0] write_ptr_0 = repair_hit ? repair_head : head_reg;
      wire [HC_GHR_PTR_W-1:0] write_ptr_1 = write_ptr_0 + 10'd1;
      wire [HC_GHR_PTR_W-1:0] write_ptr_2 = write_ptr_0 + 10'd2;
      wire [1:0] write_count = repair_hit ? repair_count : push_hit ? push_count_s1 : 2'd0;
      wire [2:0] write_bits = repair_hit ? repair_bits : {1'b0, push_bits_s1};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          history <= {HC_GHR_BITS{1'b0}};
        end else if (clear) begin
          history <= {HC_GHR_BITS{1'b0}};
        end else begin
          if (write_count >= 2'd1) history[write_ptr_0] <= write_bits[0];
          if (write_count >= 2'd2) history[write_ptr_1] <= write_bits[1];
          if (write_count == 2'd3) history[write_ptr_2] <= write_bits[2];
        end
      end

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
        end else if (push_hit) begin
          head_reg <= head_reg + {8'd0, push_count_s1};
          if (path_shift_s1) path_reg <= {path_reg[HC_PATH_W-3:0], path_bits_s1};
        end
      end

      assign head[t] = head_reg;
      assign path[t] = path_reg;
    end
  endgenerate

  assign head_s1 = head[tid_s1];
  assign path_s1 = path[tid_s1];

endmodule
