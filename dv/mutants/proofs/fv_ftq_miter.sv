// hc_ftq against a mutated copy, compared the way their consumers read them
module fv_ftq_miter (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    input logic         alloc_valid_s3,
    input logic [  1:0] alloc_tid_s3,
    input logic [116:0] alloc_payload_s3,
    input logic [143:0] alloc_ckpt_s3,
    input logic [475:0] alloc_snap_s3,
    input logic         ft_ready,
    input logic [  3:0] ft_hold,
    input logic         rs_valid,
    input logic [  1:0] rs_tid,
    input logic [  5:0] rs_handle,
    input logic [  3:0] rs_offset,
    input logic         rs_taken,
    input logic         fl_valid,
    input logic [  1:0] fl_tid,
    input logic [  1:0] fl_kind,
    input logic [  5:0] fl_handle,
    input logic [  3:0] fl_offset,
    input logic [  2:0] fl_type,
    input logic         fl_rvc,
    input logic         fl_taken,
    input logic [ 47:0] fl_pc,
    input logic         rt_valid,
    input logic [  1:0] rt_tid,
    input logic [  5:0] rt_handle,
    input logic [  4:0] rt_count
);

  // Both copies, with their outputs in one word each
  localparam int OUT_W = 940;

  logic [OUT_W-1:0] gold_out;
  logic [OUT_W-1:0] gate_out;

`define FV_FTQ_PORTS(out) \
      .clk                (clk), \
      .rst_n              (rst_n), \
      .port_enable        (port_enable), \
      .alloc_valid_s3     (alloc_valid_s3), \
      .alloc_tid_s3       (alloc_tid_s3), \
      .alloc_payload_s3   (alloc_payload_s3), \
      .alloc_ckpt_s3      (alloc_ckpt_s3), \
      .alloc_snap_s3      (alloc_snap_s3), \
      .ft_ready           (ft_ready), \
      .ft_hold            (ft_hold), \
      .rs_valid           (rs_valid), \
      .rs_tid             (rs_tid), \
      .rs_handle          (rs_handle), \
      .rs_offset          (rs_offset), \
      .rs_taken           (rs_taken), \
      .fl_valid           (fl_valid), \
      .fl_tid             (fl_tid), \
      .fl_kind            (fl_kind), \
      .fl_handle          (fl_handle), \
      .fl_offset          (fl_offset), \
      .fl_type            (fl_type), \
      .fl_rvc             (fl_rvc), \
      .fl_taken           (fl_taken), \
      .fl_pc              (fl_pc), \
      .rt_valid           (rt_valid), \
      .rt_tid             (rt_tid), \
      .rt_handle          (rt_handle), \
      .rt_count           (rt_count), \
      .alloc_handle_s3    (out[0+:6]), \
      .thread_entries     (out[6+:28]), \
      .ft_valid           (out[34]), \
      .ft_tid             (out[35+:2]), \
      .ft_handle          (out[37+:6]), \
      .ft_start_pc        (out[43+:48]), \
      .ft_end_offset      (out[91+:4]), \
      .ft_taken           (out[95]), \
      .ft_next_pc         (out[96+:48]), \
      .ft_slot_valid      (out[144+:2]), \
      .ft_slot_offset     (out[146+:8]), \
      .ft_slot_type       (out[154+:6]), \
      .ft_slot_taken      (out[160+:2]), \
      .repair_valid       (out[162]), \
      .repair_tid         (out[163+:2]), \
      .repair_kind        (out[165+:2]), \
      .repair_offset      (out[167+:4]), \
      .repair_type        (out[171+:3]), \
      .repair_rvc         (out[174]), \
      .repair_taken       (out[175]), \
      .repair_pc          (out[176+:48]), \
      .repair_ckpt        (out[224+:144]), \
      .train_valid_u2     (out[368]), \
      .train_tid_u2       (out[369+:2]), \
      .train_handle_u2    (out[371+:6]), \
      .train_count_u2     (out[377+:5]), \
      .train_snap_u2      (out[382+:476]), \
      .train_resolved_u2  (out[858+:2]), \
      .train_taken_u2     (out[860+:2]), \
      .train_cut_valid_u2 (out[862]), \
      .train_cut_offset_u2(out[863+:4]), \
      .train_cut_incl_u2  (out[867]), \
      .train_rec_valid_u2 (out[868]), \
      .train_rec_u2       (out[869+:58]), \
      .err_handle_set     (out[927]), \
      .err_order_set      (out[928]), \
      .err_count          (out[929+:2]), \
      .retire_valid_u1    (out[931]), \
      .retire_tid_u1      (out[932+:2]), \
      .retire_handle_u1   (out[934+:6])

  hc_ftq u_gold (`FV_FTQ_PORTS(gold_out));
  hc_ftq_mutant u_gate (`FV_FTQ_PORTS(gate_out));

  // Output views
  // The fetch unit reads the ft_ fields only under ft_valid, the history,
  // return-stack and arbiter repair only under repair_valid, and the training
  // unit the packet only under train_valid_u2. The indirect-target predictor
  // reads the retire thread and handle only under retire_valid_u1.
  wire [OUT_W-1:0] always_read = {{(OUT_W - 34) {1'b0}}, 34'h3_ffff_ffff} |
                                 ({{(OUT_W - 5) {1'b0}}, 5'h1f} << 927) |
                                 ({{(OUT_W - 1) {1'b0}}, 1'b1} << 34) |
                                 ({{(OUT_W - 1) {1'b0}}, 1'b1} << 162) |
                                 ({{(OUT_W - 1) {1'b0}}, 1'b1} << 368);
  wire [OUT_W-1:0] fetch_read = gold_out[34] ? ({{(OUT_W - 127) {1'b0}}, {127{1'b1}}} << 35) : '0;
  wire [OUT_W-1:0] repair_read = gold_out[162] ? ({{(OUT_W - 205) {1'b0}}, {205{1'b1}}} << 163) : '0;
  wire [OUT_W-1:0] train_read = gold_out[368] ? ({{(OUT_W - 558) {1'b0}}, {558{1'b1}}} << 369) : '0;
  wire [OUT_W-1:0] retire_read = gold_out[931] ? ({{(OUT_W - 8) {1'b0}}, 8'hff} << 932) : '0;
  wire [OUT_W-1:0] read_mask = always_read | fetch_read | repair_read | train_read | retire_read;

  // Same power-up
  // Registers without a reset and the RAMs start equal in both copies, since only
  // the mutated line differs between them. The reset is a free input from then on.
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

`define FV_SAME(path) (u_gold.path == u_gate.path)
`define FV_SAME_IF(path, qualifier) (!(u_gold.qualifier) || `FV_SAME(path))

  wire reset_free_same = `FV_SAME(rs_offset_u1) && `FV_SAME(rs_taken_u1) && `FV_SAME(fl_offset_u1) &&
       `FV_SAME(fl_type_u1) && `FV_SAME(fl_rvc_u1) && `FV_SAME(fl_taken_u1) && `FV_SAME(fl_pc_u1) &&
       `FV_SAME(rt_count_u1) && `FV_SAME(train_count_q) && `FV_SAME(train_taken_q) &&
       `FV_SAME(train_cut_offset_q) && `FV_SAME(train_cut_incl_q) && `FV_SAME(rec_forward_data_u2);

  // Register invariant
  // Every register agrees, except that a u1 handle counts only under its valid,
  // the training registers only under train_valid_q, and an entry's taken and
  // record bits only while the entry is allocated.
  wire top_same = `FV_SAME(rs_valid_u1) && `FV_SAME(rs_tid_u1) && `FV_SAME(rs_handle_u1) &&
       `FV_SAME(rs_offset_u1) && `FV_SAME(rs_taken_u1) && `FV_SAME(fl_valid_u1) && `FV_SAME(fl_tid_u1) &&
       `FV_SAME(fl_kind_u1) && `FV_SAME_IF(fl_handle_u1, fl_valid_u1) && `FV_SAME(fl_offset_u1) &&
       `FV_SAME(fl_type_u1) && `FV_SAME(fl_rvc_u1) && `FV_SAME(fl_taken_u1) && `FV_SAME(fl_pc_u1) &&
       `FV_SAME(rt_valid_u1) && `FV_SAME(rt_tid_u1) && `FV_SAME_IF(rt_handle_u1, rt_valid_u1) &&
       `FV_SAME(rt_count_u1) && `FV_SAME(free_q) && `FV_SAME(train_valid_q) && `FV_SAME(train_count_q) &&
       `FV_SAME(rec_forward_data_u2) && `FV_SAME_IF(train_tid_q, train_valid_q) &&
       `FV_SAME_IF(train_handle_q, train_valid_q) && `FV_SAME_IF(train_resolved_q, train_valid_q) &&
       `FV_SAME_IF(train_taken_q, train_valid_q) && `FV_SAME_IF(train_cut_valid_q, train_valid_q) &&
       `FV_SAME_IF(train_cut_offset_q, train_valid_q) && `FV_SAME_IF(train_cut_incl_q, train_valid_q) &&
       `FV_SAME_IF(train_rec_valid_q, train_valid_q) && `FV_SAME_IF(rec_forward_u2, train_valid_q) &&
       `FV_SAME(u_fetch.pres_valid_f1) && `FV_SAME(u_fetch.pres_tid_f1) &&
       `FV_SAME(u_fetch.pres_handle_f1) && `FV_SAME(u_fetch.last_tid_q);

  wire [3:0] thread_same;
  wire [3:0] thread_reset_free_same;
  wire [63:0] entry_same;

  genvar t;
  genvar k;
  genvar e;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire [31:0] ring_same;

      for (k = 0; k < 32; k = k + 1) begin : g_position
        assign ring_same[k] = `FV_SAME(g_thread[t].ring_q[k]);
      end

      assign thread_same[t] = `FV_SAME(g_thread[t].head_q) && `FV_SAME(g_thread[t].fetch_q) &&
          `FV_SAME(g_thread[t].tail_q) && `FV_SAME(g_thread[t].count_q) && &ring_same;
      assign thread_reset_free_same[t] = &ring_same;
    end

    for (e = 0; e < 64; e = e + 1) begin : g_entry
      assign entry_same[e] = `FV_SAME(g_entry[e].tid_q) && `FV_SAME(g_entry[e].fetched_q) &&
          `FV_SAME(g_entry[e].pos_q) && `FV_SAME(g_entry[e].slot_valid_q) &&
          `FV_SAME(g_entry[e].slot_offset_q) && `FV_SAME(g_entry[e].resolved_q) &&
          `FV_SAME(g_entry[e].cut_valid_q) && `FV_SAME(g_entry[e].cut_offset_q) &&
          `FV_SAME(g_entry[e].cut_incl_q) &&
          (u_gold.free_q[e] || (`FV_SAME(g_entry[e].taken_q) && `FV_SAME(g_entry[e].rec_valid_q)));
    end
  endgenerate

  // RAM pins, under their enables
`define FV_RAM_SAME(ram) \
      (`FV_SAME(ram.rd_en) && `FV_SAME(ram.wr_en) && `FV_SAME_IF(ram.rd_addr, ram.rd_en) && \
       `FV_SAME_IF(ram.wr_addr, ram.wr_en) && `FV_SAME_IF(ram.wr_data, ram.wr_en))

  wire ram_same = `FV_RAM_SAME(u_payload_ram) && `FV_RAM_SAME(u_ckpt_ram) && `FV_RAM_SAME(u_snap_ram) &&
       `FV_RAM_SAME(u_rec_ram);

  always_comb begin
    if (first) begin
      assume (!rst_n);
      assume (reset_free_same && &thread_reset_free_same);
    end else begin
      assert (top_same);
      assert (&thread_same);
      assert (&entry_same);
      assert (ram_same);
      assert ((gold_out & read_mask) == (gate_out & read_mask));
    end
  end

endmodule
