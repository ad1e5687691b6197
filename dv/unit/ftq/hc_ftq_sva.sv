// Queue invariants of hc_ftq, bound into the design
module hc_ftq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         port_enable,
    input logic         alloc_valid_s3,
    input logic [  1:0] alloc_tid_s3,
    input logic [  5:0] alloc_handle_s3,
    input logic         alloc_fire_s3,
    input logic [ 63:0] free_q,
    input logic [127:0] entry_tid,
    input logic [319:0] entry_pos,
    input logic [ 63:0] entry_discard_u1,
    input logic [ 23:0] thread_head,
    input logic [ 23:0] thread_tail,
    input logic [ 27:0] thread_entries,
    input logic         ft_valid,
    input logic [  3:0] ft_hold,
    input logic [  1:0] ft_tid,
    input logic [  5:0] ft_handle,
    input logic         fl_ok_u1,
    input logic         fl_cut_u1,
    input logic [  1:0] fl_tid_u1,
    input logic [  5:0] fl_handle_u1,
    input logic [  5:0] fl_handle,
    input logic         rt_ok_u1,
    input logic [  1:0] rt_tid_u1,
    input logic [  5:0] rt_handle_u1,
    input logic         fetch_read_f0,
    input logic [  5:0] fetch_handle_f0,
    input logic         ckpt_read,
    input logic         snap_read_u1,
    input logic         rec_read_u1
);

  // Ring contents and fetch positions
  logic [5:0] ring     [4] [32];
  logic [5:0] fetch_ptr[4];

  for (genvar t = 0; t < 4; t++) begin : g_thread_view
    assign fetch_ptr[t] = g_thread[t].fetch_q;
    for (genvar p = 0; p < 32; p++) begin : g_pos
      assign ring[t][p] = g_thread[t].ring_q[p];
    end
  end

  function automatic logic [5:0] head_of(input logic [1:0] t);
    return thread_head[6*t+:6];
  endfunction

  function automatic logic [5:0] used_of(input logic [1:0] t);
    return thread_tail[6*t+:6] - thread_head[6*t+:6];
  endfunction

  // Allocation
  a_alloc_has_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_s3 |-> free_q[alloc_handle_s3]);

  a_alloc_thread_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_s3 |-> used_of(
      alloc_tid_s3
  ) < 6'd32);

  a_alloc_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid_s3 && fl_ok_u1 |-> alloc_tid_s3 != fl_tid_u1);

  // Free bitmap against the rings
  for (genvar e = 0; e < 64; e++) begin : g_entry_check
    wire [1:0] tid = entry_tid[2*e+:2];
    wire [4:0] pos = entry_pos[5*e+:5];
    wire [4:0] age = pos - head_of(tid) [4:0];

    a_held_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n) !free_q[e] |-> {1'b0, age} < used_of(
        tid
    ) && ring[tid][pos] == 6'(e));
  end

  for (genvar t = 0; t < 4; t++) begin : g_thread_check
    logic [6:0] held;

    always_comb begin
      held = '0;
      for (int e = 0; e < 64; e++) held += 7'(!free_q[e] && entry_tid[2*e+:2] == 2'(t));
    end

    a_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n) held == {1'b0, used_of(
        2'(t)
    )} && thread_entries[7*t+:7] == held);

    a_thread_max :
    assert property (@(posedge clk) disable iff (!rst_n) held <= 7'd32);

    a_fetch_between :
    assert property (@(posedge clk) disable iff (!rst_n)
        6'(fetch_ptr[t] - thread_head[6*t+:6]) <= used_of(
        2'(t)
    ));
  end

  // Fetch port
  a_hold_respected :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid |-> !ft_hold[ft_tid] && port_enable);

  a_presents_fetch_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_valid |-> fetch_ptr[ft_tid] != thread_tail[6*ft_tid+:6] &&
                   ring[ft_tid][fetch_ptr[ft_tid][4:0]] == ft_handle);

  // Each entry trains once and never after a discard
  logic [63:0] trained;
  logic [63:0] discarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trained   <= '0;
      discarded <= '0;
    end else begin
      for (int e = 0; e < 64; e++) begin
        if (alloc_fire_s3 && alloc_handle_s3 == 6'(e)) begin
          trained[e]   <= 1'b0;
          discarded[e] <= 1'b0;
        end else begin
          if (rt_ok_u1 && rt_handle_u1 == 6'(e)) trained[e] <= 1'b1;
          if (entry_discard_u1[e]) discarded[e] <= 1'b1;
        end
      end
    end
  end

  a_train_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_ok_u1 |-> !trained[rt_handle_u1] && !discarded[rt_handle_u1] && !entry_discard_u1[rt_handle_u1]);

  a_train_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rt_ok_u1 |-> ring[rt_tid_u1][head_of(
      rt_tid_u1
  ) [4:0]] == rt_handle_u1);

  // No RAM sees a read and a write of one address in a cycle
  a_payload_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_read_f0 && alloc_fire_s3 |-> fetch_handle_f0 != alloc_handle_s3);

  a_ckpt_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_read && alloc_fire_s3 |-> fl_handle != alloc_handle_s3);

  a_snap_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_read_u1 && alloc_fire_s3 |-> rt_handle_u1 != alloc_handle_s3);

  a_rec_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_read_u1 && fl_cut_u1 |-> rt_handle_u1 != fl_handle_u1);

endmodule

bind hc_ftq hc_ftq_sva u_sva (.*);
