// hc_ftq with every port field gated by its qualifier, as the consumers read it
module hc_ftq_masked (
    input wire clk,
    input wire rst_n,
    input wire port_enable,

    input  wire         alloc_valid_s3,
    input  wire [  1:0] alloc_tid_s3,
    input  wire [116:0] alloc_payload_s3,
    input  wire [143:0] alloc_ckpt_s3,
    input  wire [138:0] alloc_snap_s3,
    output wire [  5:0] alloc_handle_s3,

    output wire [4*7-1:0] thread_entries,

    input  wire        ft_ready,
    input  wire [ 3:0] ft_hold,

    input wire        rs_valid,
    input wire [ 1:0] rs_tid,
    input wire [ 5:0] rs_handle,
    input wire [ 3:0] rs_offset,
    input wire        rs_taken,
    input wire        fl_valid,
    input wire [ 1:0] fl_tid,
    input wire [ 1:0] fl_kind,
    input wire [ 5:0] fl_handle,
    input wire [ 3:0] fl_offset,
    input wire [ 2:0] fl_type,
    input wire        fl_rvc,
    input wire        fl_taken,
    input wire [47:0] fl_pc,
    input wire        rt_valid,
    input wire [ 1:0] rt_tid,
    input wire [ 5:0] rt_handle,
    input wire [ 4:0] rt_count,

    // One word per consumer, with its qualifier inverted in the top bit.
    // eqy cuts a design at every output net, so a qualifier driven straight
    // out of its register would be split from the fields that it gates.
    output wire [127:0] fetch_view,
    output wire [205:0] repair_view,
    output wire [221:0] train_view,

    output wire       err_handle_set,
    output wire       err_order_set,
    output wire [1:0] err_count
);

  wire         raw_ft_valid;
  wire [  1:0] raw_ft_tid;
  wire [  5:0] raw_ft_handle;
  wire [ 47:0] raw_ft_start_pc;
  wire [  3:0] raw_ft_end_offset;
  wire         raw_ft_taken;
  wire [ 47:0] raw_ft_next_pc;
  wire [  1:0] raw_ft_slot_valid;
  wire [  7:0] raw_ft_slot_offset;
  wire [  5:0] raw_ft_slot_type;
  wire [  1:0] raw_ft_slot_taken;
  wire         raw_repair_valid;
  wire [  1:0] raw_repair_tid;
  wire [  1:0] raw_repair_kind;
  wire [  3:0] raw_repair_offset;
  wire [  2:0] raw_repair_type;
  wire         raw_repair_rvc;
  wire         raw_repair_taken;
  wire [ 47:0] raw_repair_pc;
  wire [143:0] raw_repair_ckpt;
  wire         raw_train_valid;
  wire [  1:0] raw_train_tid;
  wire [  5:0] raw_train_handle;
  wire [  4:0] raw_train_count;
  wire [138:0] raw_train_snap;
  wire [  1:0] raw_train_resolved;
  wire [  1:0] raw_train_taken;
  wire         raw_train_cut_valid;
  wire [  3:0] raw_train_cut_offset;
  wire         raw_train_cut_incl;
  wire         raw_train_rec_valid;
  wire [ 57:0] raw_train_rec;

  hc_ftq u_ftq (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_enable        (port_enable),
      .alloc_valid_s3     (alloc_valid_s3),
      .alloc_tid_s3       (alloc_tid_s3),
      .alloc_payload_s3   (alloc_payload_s3),
      .alloc_ckpt_s3      (alloc_ckpt_s3),
      .alloc_snap_s3      (alloc_snap_s3),
      .alloc_handle_s3    (alloc_handle_s3),
      .thread_entries     (thread_entries),
      .ft_valid           (raw_ft_valid),
      .ft_ready           (ft_ready),
      .ft_hold            (ft_hold),
      .ft_tid             (raw_ft_tid),
      .ft_handle          (raw_ft_handle),
      .ft_start_pc        (raw_ft_start_pc),
      .ft_end_offset      (raw_ft_end_offset),
      .ft_taken           (raw_ft_taken),
      .ft_next_pc         (raw_ft_next_pc),
      .ft_slot_valid      (raw_ft_slot_valid),
      .ft_slot_offset     (raw_ft_slot_offset),
      .ft_slot_type       (raw_ft_slot_type),
      .ft_slot_taken      (raw_ft_slot_taken),
      .rs_valid           (rs_valid),
      .rs_tid             (rs_tid),
      .rs_handle          (rs_handle),
      .rs_offset          (rs_offset),
      .rs_taken           (rs_taken),
      .fl_valid           (fl_valid),
      .fl_tid             (fl_tid),
      .fl_kind            (fl_kind),
      .fl_handle          (fl_handle),
      .fl_offset          (fl_offset),
      .fl_type            (fl_type),
      .fl_rvc             (fl_rvc),
      .fl_taken           (fl_taken),
      .fl_pc              (fl_pc),
      .rt_valid           (rt_valid),
      .rt_tid             (rt_tid),
      .rt_handle          (rt_handle),
      .rt_count           (rt_count),
      .repair_valid       (raw_repair_valid),
      .repair_tid         (raw_repair_tid),
      .repair_kind        (raw_repair_kind),
      .repair_offset      (raw_repair_offset),
      .repair_type        (raw_repair_type),
      .repair_rvc         (raw_repair_rvc),
      .repair_taken       (raw_repair_taken),
      .repair_pc          (raw_repair_pc),
      .repair_ckpt        (raw_repair_ckpt),
      .train_valid_u2     (raw_train_valid),
      .train_tid_u2       (raw_train_tid),
      .train_handle_u2    (raw_train_handle),
      .train_count_u2     (raw_train_count),
      .train_snap_u2      (raw_train_snap),
      .train_resolved_u2  (raw_train_resolved),
      .train_taken_u2     (raw_train_taken),
      .train_cut_valid_u2 (raw_train_cut_valid),
      .train_cut_offset_u2(raw_train_cut_offset),
      .train_cut_incl_u2  (raw_train_cut_incl),
      .train_rec_valid_u2 (raw_train_rec_valid),
      .train_rec_u2       (raw_train_rec),
      .err_handle_set     (err_handle_set),
      .err_order_set      (err_order_set),
      .err_count          (err_count)
  );

  // Fetch port
  wire         ft_valid = raw_ft_valid;
  wire [126:0] ft_fields = {
    raw_ft_tid,
    raw_ft_handle,
    raw_ft_start_pc,
    raw_ft_end_offset,
    raw_ft_taken,
    raw_ft_next_pc,
    raw_ft_slot_valid,
    raw_ft_slot_offset,
    raw_ft_slot_type,
    raw_ft_slot_taken
  };

  assign fetch_view = {~ft_valid, ft_valid ? ft_fields : 127'd0};

  // Repair
  wire         repair_valid = raw_repair_valid;
  wire [204:0] repair_fields = {
    raw_repair_tid,
    raw_repair_kind,
    raw_repair_offset,
    raw_repair_type,
    raw_repair_rvc,
    raw_repair_taken,
    raw_repair_pc,
    raw_repair_ckpt
  };

  assign repair_view = {~repair_valid, repair_valid ? repair_fields : 205'd0};

  // Training packet
  // hc_upd reads a slot's taken bit only for a resolved slot, the cut offset
  // and inclusive flag only under the cut valid bit, and the record only
  // under its valid bit.
  wire         train_valid = raw_train_valid;
  wire         train_cut = raw_train_cut_valid;
  wire         train_rec = raw_train_rec_valid;
  wire [220:0] train_fields = {
    raw_train_tid,
    raw_train_handle,
    raw_train_count,
    raw_train_snap,
    raw_train_resolved,
    raw_train_taken & raw_train_resolved,
    train_cut,
    train_cut ? {raw_train_cut_offset, raw_train_cut_incl} : 5'd0,
    train_rec,
    train_rec ? raw_train_rec : 58'd0
  };

  assign train_view = {~train_valid, train_valid ? train_fields : 221'd0};

endmodule
