// Per-thread return stacks
//
// Every thread has 16 return addresses in flops, a pointer to the top entry and
// a copy of the top entry in a register of its own. The BTB takes a return's
// target from that copy, picked by the registered s1 thread, so the stack puts
// only one more input on the target mux of the s1 to s0 loop. The s1 block
// pushes on a taken call and pops on a taken return. A flush being processed,
// or a TAGE override in s3, restores the checkpointed pointer and top instead
// and then applies the flushed branch or the final block's call or return.
module hc_ras #(
    parameter integer PTR_W = 4
) (
    input wire clk,
    input wire rst_n,

    // s1 block
    input wire        valid_s1,
    input wire [ 1:0] tid_s1,
    input wire [47:5] pc_s1,
    input wire [ 3:0] end_offset_s1,
    input wire [ 5:0] slot_type_s1,
    input wire [ 1:0] slot_rvc_s1,
    input wire [ 1:0] slot_taken_s1,

    // pre-block state of the s1 thread, for the target and the checkpoint
    output wire [PTR_W-1:0] ras_ptr_s1,
    output wire [47:1] ras_top_s1,

    // flush repair
    input wire             repair_valid,
    input wire [      1:0] repair_tid,
    input wire [      1:0] repair_kind,
    input wire [      3:0] repair_offset,
    input wire [      2:0] repair_type,
    input wire             repair_rvc,
    input wire             repair_taken,
    input wire [     47:5] repair_start_pc,
    input wire [PTR_W-1:0] repair_ras_ptr,
    input wire [     47:1] repair_ras_top,

    // TAGE override, with the final block and its checkpoint
    input wire             ovr_valid_s3,
    input wire [      1:0] ovr_tid_s3,
    input wire [     47:5] ovr_pc_s3,
    input wire [      3:0] ovr_end_offset_s3,
    input wire [      5:0] ovr_slot_type_s3,
    input wire [      1:0] ovr_slot_rvc_s3,
    input wire [      1:0] ovr_slot_taken_s3,
    input wire [PTR_W-1:0] ovr_ras_ptr_s3,
    input wire [     47:1] ovr_ras_top_s3
);

  `include "hc_params.vh"

  localparam integer PcWidth = HC_VADDR_W - 1;
  localparam integer WindowWidth = HC_VADDR_W - HC_WINDOW_LSB;
  localparam integer Depth = 1 << PTR_W;
  localparam [PTR_W-1:0] PtrOne = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam integer StackEntries = HC_THREADS * Depth;

  wire [    PTR_W-1:0] ptr             [  0:HC_THREADS-1];
  wire [  PcWidth-1:0] top             [  0:HC_THREADS-1];
  wire [  PcWidth-1:0] entry_value     [0:StackEntries-1];

  wire [HC_TYPE_W-1:0] taken_type_s1;
  wire                 taken_rvc_s1;
  wire                 push_s1;
  wire                 pop_s1;
  wire [          4:0] call_low_s1;
  wire [         47:5] next_window_s1;
  wire [         47:1] call_return_s1;
  wire [    PTR_W-1:0] push_ptr_s1;
  wire [    PTR_W-1:0] pop_ptr_s1;
  wire [         47:1] below_s1;

  wire                 repair_restart;
  wire                 repair_branch;
  wire                 repair_push;
  wire [         47:1] repair_return;
  wire [    PTR_W-1:0] repair_push_ptr;
  wire [    PTR_W-1:0] repair_pop_ptr;
  wire [         47:1] repair_below;
  wire [    PTR_W-1:0] repair_ptr_next;
  wire [         47:1] repair_top_next;

  wire                 ovr_push;
  wire [         47:1] ovr_return;
  wire [    PTR_W-1:0] ovr_push_ptr;
  wire [    PTR_W-1:0] ovr_pop_ptr;
  wire [         47:1] ovr_below;
  wire [    PTR_W-1:0] ovr_ptr_next;
  wire [         47:1] ovr_top_next;

  // s1 operation
  // Calls and returns are always taken, so the taken slot is the block's last.
  assign taken_type_s1 = slot_taken_s1[0] ? slot_type_s1[2:0] : slot_type_s1[5:3];
  assign taken_rvc_s1 = slot_taken_s1[0] ? slot_rvc_s1[0] : slot_rvc_s1[1];
  assign push_s1 = valid_s1 && (|slot_taken_s1)
                && ((taken_type_s1 == HC_TYPE_CALL) || (taken_type_s1 == HC_TYPE_INDCALL));
  assign pop_s1 = valid_s1 && (|slot_taken_s1) && (taken_type_s1 == HC_TYPE_RET);

  // Return address of the s1 call
  // The window increment depends on flops only, so the late slot fields meet
  // just a 5-bit add and a select.
  assign call_low_s1 = {1'b0, end_offset_s1} + (taken_rvc_s1 ? 5'd1 : 5'd2);
  assign next_window_s1 = pc_s1 + {{(WindowWidth - 1) {1'b0}}, 1'b1};
  assign call_return_s1 = {call_low_s1[4] ? next_window_s1 : pc_s1, call_low_s1[3:0]};

  // s1 thread state
  assign ras_ptr_s1 = ptr[tid_s1];
  assign ras_top_s1 = top[tid_s1];
  assign push_ptr_s1 = ras_ptr_s1 + PtrOne;
  assign pop_ptr_s1 = ras_ptr_s1 - PtrOne;
  assign below_s1 = entry_value[{tid_s1, pop_ptr_s1}];

  // Repair restore
  // A flush carries one branch. It goes into both slot fields with only slot 0
  // marked taken, which turns the restore's slot select into plain wires.
  assign repair_restart = (repair_kind == HC_FLUSH_RESTART);
  assign repair_branch = (repair_kind == HC_FLUSH_MISPREDICT) && repair_taken;
  assign repair_below = entry_value[{repair_tid, repair_pop_ptr}];

  hc_ras_restore #(
      .PTR_W(PTR_W)
  ) u_repair_restore (
      .slot_type     ({2{repair_type}}),
      .slot_rvc      ({2{repair_rvc}}),
      .slot_taken    ({1'b0, repair_branch}),
      .window_pc     (repair_start_pc),
      .end_offset    (repair_offset),
      .ras_ptr       (repair_ras_ptr),
      .ras_top       (repair_ras_top),
      .below         (repair_below),
      .push          (repair_push),
      .return_address(repair_return),
      .push_ptr      (repair_push_ptr),
      .pop_ptr       (repair_pop_ptr),
      .ptr_next      (repair_ptr_next),
      .top_next      (repair_top_next)
  );

  // Override restore
  // The final block comes from s3 flops, so this path is short. Its stack
  // operation is the s1 one, applied on top of the restored pointer.
  assign ovr_below = entry_value[{ovr_tid_s3, ovr_pop_ptr}];

  hc_ras_restore #(
      .PTR_W(PTR_W)
  ) u_ovr_restore (
      .slot_type     (ovr_slot_type_s3),
      .slot_rvc      (ovr_slot_rvc_s3),
      .slot_taken    (ovr_slot_taken_s3),
      .window_pc     (ovr_pc_s3),
      .end_offset    (ovr_end_offset_s3),
      .ras_ptr       (ovr_ras_ptr_s3),
      .ras_top       (ovr_ras_top_s3),
      .below         (ovr_below),
      .push          (ovr_push),
      .return_address(ovr_return),
      .push_ptr      (ovr_push_ptr),
      .pop_ptr       (ovr_pop_ptr),
      .ptr_next      (ovr_ptr_next),
      .top_next      (ovr_top_next)
  );

  // Thread state
  genvar t;
  genvar e;
  generate
    for (t = 0; t < HC_THREADS; t = t + 1) begin : g_thread
      reg  [  PTR_W-1:0] ptr_reg;
      reg  [PcWidth-1:0] top_reg;

      wire               repair_hit = repair_valid && (repair_tid == t);
      wire               clear = repair_hit && repair_restart;
      wire               ovr_hit = ovr_valid_s3 && (ovr_tid_s3 == t) && !repair_hit;
      wire               s1_hit = (tid_s1 == t) && !repair_hit && !ovr_hit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ptr_reg <= {PTR_W{1'b0}};
          top_reg <= {PcWidth{1'b0}};
        end else if (clear) begin
          ptr_reg <= {PTR_W{1'b0}};
          top_reg <= {PcWidth{1'b0}};
        end else if (repair_hit) begin
          ptr_reg <= repair_ptr_next;
          top_reg <= repair_top_next;
        end else if (ovr_hit) begin
          ptr_reg <= ovr_ptr_next;
          top_reg <= ovr_top_next;
        end else if (s1_hit && push_s1) begin
          ptr_reg <= push_ptr_s1;
          top_reg <= call_return_s1;
        end else if (s1_hit && pop_s1) begin
          ptr_reg <= pop_ptr_s1;
          top_reg <= below_s1;
        end
      end

      assign ptr[t] = ptr_reg;
      assign top[t] = top_reg;

      // Entries
      // A restore that pushes writes two entries, the checkpointed top at the
      // restored pointer and the return address just above it.
      for (e = 0; e < Depth; e = e + 1) begin : g_entry
        reg  [PcWidth-1:0] value;

        wire               top_write = repair_hit && (repair_ras_ptr == e);
        wire               return_write = repair_hit && repair_push && (repair_push_ptr == e);
        wire               ovr_top_write = ovr_hit && (ovr_ras_ptr_s3 == e);
        wire               ovr_return_write = ovr_hit && ovr_push && (ovr_push_ptr == e);
        wire               call_write = s1_hit && push_s1 && (push_ptr_s1 == e);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            value <= {PcWidth{1'b0}};
          end else if (clear) begin
            value <= {PcWidth{1'b0}};
          end else if (return_write) begin
            value <= repair_return;
          end else if (top_write) begin
            value <= repair_ras_top;
          end else if (ovr_return_write) begin
            value <= ovr_return;
          end else if (ovr_top_write) begin
            value <= ovr_ras_top_s3;
          end else if (call_write) begin
            value <= call_return_s1;
          end
        end

        assign entry_value[Depth*t+e] = value;
      end
    end
  endgenerate

endmodule
