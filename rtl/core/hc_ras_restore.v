// Return-stack pointer and top after a restore from a block checkpoint
module hc_ras_restore #(
    parameter integer PTR_W = 4
) (
    input wire [ 5:0] slot_type,
    input wire [ 1:0] slot_rvc,
    input wire [ 1:0] slot_taken,
    input wire [47:5] window_pc,
    input wire [ 3:0] end_offset,

    // checkpoint, and the entry just below its pointer
    input wire [PTR_W-1:0] ras_ptr,
    input wire [47:1] ras_top,
    input wire [47:1] below,

    output wire             push,
    output wire [     47:1] return_address,
    output wire [PTR_W-1:0] push_ptr,
    output wire [PTR_W-1:0] pop_ptr,
    output wire [PTR_W-1:0] ptr_next,
    output wire [     47:1] top_next
);

  `include "hc_params.vh"

  localparam integer WindowWidth = HC_VADDR_W - HC_WINDOW_LSB;
  localparam [PTR_W-1:0] PtrOne = {{(PTR_W - 1) {1'b0}}, 1'b1};

  wire                 taken;
  wire [HC_TYPE_W-1:0] taken_type;
  wire                 taken_rvc;
  wire                 pop;
  wire [          4:0] return_low;

  // Taken branch
  // Calls and returns are always taken, so the taken slot is the block's last.
  assign taken = |slot_taken;
  assign taken_type = slot_taken[0] ? slot_type[2:0] : slot_type[5:3];
  assign taken_rvc = slot_taken[0] ? slot_rvc[0] : slot_rvc[1];
  assign push = taken && ((taken_type == HC_TYPE_CALL) || (taken_type == HC_TYPE_INDCALL));
  assign pop = taken && (taken_type == HC_TYPE_RET);

  // Return address
  assign return_low = {1'b0, end_offset} + (taken_rvc ? 5'd1 : 5'd2);
  assign return_address = {
    window_pc + {{(WindowWidth - 1) {1'b0}}, return_low[4]}, return_low[3:0]
  };

  // Pointer and top
  assign push_ptr = ras_ptr + PtrOne;
  assign pop_ptr = ras_ptr - PtrOne;
  assign ptr_next = push ? push_ptr : pop ? pop_ptr : ras_ptr;
  assign top_next = push ? return_address : pop ? below : ras_top;

endmodule
