// Fast prediction from the two slots of one BTB way
//
// We put the in-window slots of the entry in offset order, give each its
// direction, and end the block at the first taken one. A return takes the
// thread's stack top as its target while the stacks are enabled. The BTB runs
// one copy per way next to the tag compare and picks the hitting way's result
// last, which keeps the way mux out of the slot logic on the s1 to s0 loop.

`include "hc_widths.vh"

module hc_btb_slots (
    input wire [`HC_BTB_SLOTS_W-1:0] slots,
    input wire [                3:0] start_offset,
    input wire [                1:0] bim_direction,
    input wire [               47:1] next_window_pc,
    input wire [              47:21] region_same,
    input wire [              47:21] region_next,
    input wire [              47:21] region_prev,
    input wire                       return_enable,
    input wire [               47:1] return_target,

    output wire [ 3:0] end_offset,
    output wire        taken,
    output wire [47:1] next_pc,
    output wire [ 5:0] slot_type,
    output wire [ 1:0] slot_rvc,
    output wire [ 1:0] slot_taken,
    output wire [ 1:0] push_count,
    output wire [ 1:0] push_bits,

    // window slots before the block is cut, for the final prediction
    output wire [1:0] window_valid,
    output wire [7:0] window_offset,
    output wire [5:0] window_type,
    output wire [1:0] window_rvc,
    output wire [1:0] window_phys,
    output wire [`HC_WIN_TARGET_W-1:0] window_target
);

  `include "hc_params.vh"

  localparam [3:0] LastOffset = 4'd15;

  wire [HC_SLOTS-1:0] in_window;
  wire [HC_SLOTS-1:0] direction;
  wire [         3:0] offset       [0:HC_SLOTS-1];
  wire [         2:0] branch_type  [0:HC_SLOTS-1];
  wire [HC_SLOTS-1:0] rvc;
  wire [HC_SLOTS-1:0] slot_valid;
  wire [        47:1] target       [0:HC_SLOTS-1];

  wire                use_0;
  wire                use_1;
  wire                swap;
  wire                first_phys;
  wire                second_phys;
  wire                first_valid;
  wire                second_valid;
  wire                first_taken;
  wire                second_taken;
  wire                first_cond;
  wire                second_cond;

  // Slot fields, direction and target
  genvar i;
  generate
    for (i = 0; i < HC_SLOTS; i = i + 1) begin : g_slot
      wire [HC_SLOT_W-1:0] slot = slots[HC_SLOT_W*i+:HC_SLOT_W];
      wire [1:0] delta = slot[HC_SLOT_DELTA_LSB+:HC_SLOT_DELTA_W];
      wire [47:21] region = (delta == HC_DELTA_NEXT) ? region_next :
                            (delta == HC_DELTA_PREV) ? region_prev : region_same;
      wire from_stack = return_enable && (slot[HC_SLOT_TYPE_LSB+:HC_TYPE_W] == HC_TYPE_RET);

      // A far indirect slot stores no target. It points at the next window
      // until the indirect-target predictor replaces it in s3.
      wire far = (delta == HC_DELTA_FAR);

      assign offset[i] = slot[HC_SLOT_OFF_LSB+:HC_OFFSET_W];
      assign branch_type[i] = slot[HC_SLOT_TYPE_LSB+:HC_TYPE_W];
      assign rvc[i] = slot[HC_SLOT_RVC_BIT];
      assign in_window[i] = slot[HC_SLOT_VALID_BIT] && (offset[i] >= start_offset);
      assign direction[i] = (branch_type[i] == HC_TYPE_COND) ? bim_direction[i] : 1'b1;
      assign target[i] = from_stack ? return_target :
                         far ? next_window_pc :
                         {region, slot[HC_SLOT_TGT_LSB+:HC_SLOT_TGT_W]};
    end
  endgenerate

  // Offset order
  // Slot 1 is dropped when it shares its offset with slot 0.
  assign use_0 = in_window[0];
  assign use_1 = in_window[1] && !(in_window[0] && (offset[1] == offset[0]));
  assign swap = use_1 && (!use_0 || (offset[1] < offset[0]));
  assign first_phys = swap;
  assign second_phys = !swap;

  assign first_valid = use_0 || use_1;
  assign second_valid = use_0 && use_1;
  assign first_taken = first_valid && direction[first_phys];
  assign second_taken = second_valid && !first_taken && direction[second_phys];

  // Block end and next PC
  assign taken = first_taken || second_taken;
  assign end_offset = first_taken ? offset[first_phys] :
                      second_taken ? offset[second_phys] : LastOffset;
  assign next_pc = first_taken ? target[first_phys] :
                   second_taken ? target[second_phys] : next_window_pc;

  // Block slots
  // The second slot belongs to the block only when the first one falls through.
  assign slot_valid[0] = first_valid;
  assign slot_valid[1] = second_valid && !first_taken;

  assign slot_type[2:0] = slot_valid[0] ? branch_type[first_phys] : 3'd0;
  assign slot_type[5:3] = slot_valid[1] ? branch_type[second_phys] : 3'd0;
  assign slot_rvc[0] = slot_valid[0] && rvc[first_phys];
  assign slot_rvc[1] = slot_valid[1] && rvc[second_phys];
  assign slot_taken[0] = first_taken;
  assign slot_taken[1] = slot_valid[1] && second_taken;

  // History bits
  assign first_cond = slot_valid[0] && (slot_type[2:0] == HC_TYPE_COND);
  assign second_cond = slot_valid[1] && (slot_type[5:3] == HC_TYPE_COND);
  assign push_count = {1'b0, first_cond} + {1'b0, second_cond};
  assign push_bits = first_cond ? {slot_taken[1], slot_taken[0]} : {1'b0, slot_taken[1]};

  // Window slots
  // These leave the way for the s2 direction logic only, so they branch off
  // the order select and add no gate to the next-PC path.
  assign window_valid[0] = first_valid;
  assign window_valid[1] = second_valid;

  assign window_offset[3:0] = first_valid ? offset[first_phys] : 4'd0;
  assign window_offset[7:4] = second_valid ? offset[second_phys] : 4'd0;
  assign window_type[2:0] = first_valid ? branch_type[first_phys] : 3'd0;
  assign window_type[5:3] = second_valid ? branch_type[second_phys] : 3'd0;
  assign window_rvc[0] = first_valid && rvc[first_phys];
  assign window_rvc[1] = second_valid && rvc[second_phys];
  assign window_phys[0] = first_valid && first_phys;
  assign window_phys[1] = second_valid && second_phys;
  assign window_target[46:0] = first_valid ? target[first_phys] : {47{1'b0}};
  assign window_target[93:47] = second_valid ? target[second_phys] : {47{1'b0}};

endmodule
