// Fetch-target order, grant rules and FTQ credit at the top level

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_fetch (
    input logic clk,
    input logic rst_n,
    input logic bpu_ready,

    input logic        ft_valid,
    input logic        ft_ready,
    input logic [ 3:0] ft_hold,
    input logic [ 1:0] ft_tid,
    input logic [ 5:0] ft_handle,
    input logic [47:0] ft_start_pc,
    input logic [ 3:0] ft_end_offset,
    input logic        ft_taken,
    input logic [47:0] ft_next_pc,
    input logic [ 1:0] ft_slot_valid,
    input logic [ 7:0] ft_slot_offset,
    input logic [ 5:0] ft_slot_type,
    input logic [ 1:0] ft_slot_taken,

    input logic       rs_valid,
    input logic [1:0] rs_tid,
    input logic [5:0] rs_handle,
    input logic       fl_valid,
    input logic [1:0] fl_tid,
    input logic [1:0] fl_kind,
    input logic [5:0] fl_handle,
    input logic       rt_valid,
    input logic [1:0] rt_tid,
    input logic [5:0] rt_handle,

    input logic       mon_grant_valid,
    input logic [1:0] mon_grant_tid,
    input logic       mon_alloc_valid,
    input logic [1:0] mon_alloc_tid,
    input logic [5:0] mon_alloc_handle,
    input logic       mon_sweep_busy,
    input logic       mon_override_valid,
    input logic [1:0] mon_override_tid,
    input logic       mon_grant_stall
);

  // Each checker reads only a few of the shared parameters
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Not every checker reads every part of the shadow
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0]      busy;
  logic [63:0][1:0] owner;
  logic [63:0]      fetched;
  logic [63:0]      discarded;
  logic [63:0][7:0] position;
  logic [ 3:0][7:0] head_position;
  logic [ 3:0]      next_fetch_valid;
  logic [ 3:0][5:0] next_fetch_handle;
  logic             lowest_free_valid;
  logic [ 5:0]      lowest_free;
  logic             proc_flush;
  logic [ 1:0]      proc_flush_tid;
  logic             proc_flush_ok;
  logic             proc_retire_ok;
  logic [ 1:0]      proc_retire_tid;
  logic [ 5:0]      proc_retire_handle;
  logic [63:0]      discard_now;
  logic             expect_err_handle;
  logic             expect_err_order;
  logic [ 1:0]      expect_err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hc_chk_ftq_shadow u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_enable       (bpu_ready),
      .alloc_valid       (mon_alloc_valid),
      .alloc_tid         (mon_alloc_tid),
      .alloc_handle      (mon_alloc_handle),
      .ft_valid          (ft_valid),
      .ft_ready          (ft_ready),
      .ft_tid            (ft_tid),
      .ft_handle         (ft_handle),
      .rs_valid          (rs_valid),
      .rs_tid            (rs_tid),
      .rs_handle         (rs_handle),
      .fl_valid          (fl_valid),
      .fl_tid            (fl_tid),
      .fl_kind           (fl_kind),
      .fl_handle         (fl_handle),
      .rt_valid          (rt_valid),
      .rt_tid            (rt_tid),
      .rt_handle         (rt_handle),
      .busy              (busy),
      .owner             (owner),
      .fetched           (fetched),
      .discarded         (discarded),
      .position          (position),
      .head_position     (head_position),
      .next_fetch_valid  (next_fetch_valid),
      .next_fetch_handle (next_fetch_handle),
      .lowest_free_valid (lowest_free_valid),
      .lowest_free       (lowest_free),
      .proc_flush        (proc_flush),
      .proc_flush_tid    (proc_flush_tid),
      .proc_flush_ok     (proc_flush_ok),
      .proc_retire_ok    (proc_retire_ok),
      .proc_retire_tid   (proc_retire_tid),
      .proc_retire_handle(proc_retire_handle),
      .discard_now       (discard_now),
      .expect_err_handle (expect_err_handle),
      .expect_err_order  (expect_err_order),
      .expect_err_count  (expect_err_count)
  );

  // Fetch-target port
  ft_idle_until_ready :
  assert property (@(posedge clk) !bpu_ready |-> !ft_valid)
  else $error("%m: ft_valid high while bpu_ready is low");

  ft_hold_respected :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid |-> !ft_hold[ft_tid])
  else $error("%m: thread %0d presented while its ft_hold bit is set", ft_tid);

  ft_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) bpu_ready |-> !$isunknown(ft_valid))
  else $error("%m: ft_valid is unknown");

  ft_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid |-> !$isunknown(
      {
        ft_tid,
        ft_handle,
        ft_start_pc,
        ft_end_offset,
        ft_taken,
        ft_next_pc,
        ft_slot_valid,
        ft_slot_offset,
        ft_slot_type,
        ft_slot_taken
      }
  ))
  else $error("%m: fetch-target payload has unknown bits");

  ft_program_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_valid |-> next_fetch_valid[ft_tid] && ft_handle == next_fetch_handle[ft_tid])
  else $error("%m: thread %0d presented handle %0d out of allocation order", ft_tid, ft_handle);

  ft_transfer_once :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid && ft_ready |-> !fetched[ft_handle])
  else $error("%m: handle %0d transferred twice", ft_handle);

  // The registered shadow still holds a block in its flush's processing cycle,
  // so this fires from the cycle after that, as the interface allows.
  ft_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid |-> !discarded[ft_handle])
  else $error("%m: handle %0d presented after its flush discarded it", ft_handle);

  // Credit counted from allocations and visible frees
  logic [3:0][6:0] held;
  logic [8:0]      held_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int t = 0; t < 4; t++) begin
        logic [6:0] freed;
        freed = '0;
        for (int e = 0; e < 64; e++) begin
          freed = freed + 7'(discard_now[e] && owner[e] == 2'(t));
        end
        if (proc_retire_ok && proc_retire_tid == 2'(t)) freed = freed + 7'd1;
        held[t] <= held[t] + 7'(mon_alloc_valid && mon_alloc_tid == 2'(t)) - freed;
      end
    end
  end

  always_comb begin
    held_total = '0;
    for (int t = 0; t < 4; t++) held_total = held_total + 9'(held[t]);
  end

  credit_thread_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    held[0] <= 7'(HC_FTQ_THREAD_MAX) && held[1] <= 7'(HC_FTQ_THREAD_MAX) &&
    held[2] <= 7'(HC_FTQ_THREAD_MAX) && held[3] <= 7'(HC_FTQ_THREAD_MAX))
  else
    $error(
        "%m: a thread holds more than %0d FTQ entries (%0d %0d %0d %0d)",
        HC_FTQ_THREAD_MAX,
        held[0],
        held[1],
        held[2],
        held[3]
    );

  credit_pool_cap :
  assert property (@(posedge clk) disable iff (!rst_n) held_total <= 9'(HC_FTQ_ENTRIES))
  else $error("%m: %0d FTQ entries held, more than the queue has", held_total);

  alloc_takes_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_alloc_valid |-> lowest_free_valid && mon_alloc_handle == lowest_free)
  else
    $error("%m: allocation of handle %0d, lowest free entry is %0d", mon_alloc_handle, lowest_free);

  // Grant credit, with every thread's blocks in s1 to s3
  logic [2:0]      stage_valid;
  logic [2:0][1:0] stage_tid;
  logic [3:0][6:0] usage;
  logic [3:0][6:0] usage_floor;
  logic [8:0]      reserve_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_tid   <= '0;
    end else begin
      // A repair kills the thread's blocks in s1 to s3, an override those in s1 and s2
      stage_valid[0] <= mon_grant_valid;
      stage_tid[0]   <= mon_grant_tid;
      for (int s = 1; s < 3; s++) begin
        stage_valid[s] <= stage_valid[s-1] && !(proc_flush_ok && stage_tid[s-1] == proc_flush_tid) &&
                          !(mon_override_valid && stage_tid[s-1] == mon_override_tid);
        stage_tid[s]   <= stage_tid[s-1];
      end
    end
  end

  always_comb begin
    reserve_sum = '0;
    for (int t = 0; t < 4; t++) begin
      usage[t] = held[t];
      for (int s = 0; s < 3; s++) usage[t] = usage[t] + 7'(stage_valid[s] && stage_tid[s] == 2'(t));
      usage_floor[t] = usage[t] < 7'(HC_FTQ_RESERVED) ? 7'(HC_FTQ_RESERVED) : usage[t];
      if (!(mon_grant_valid && mon_grant_tid == 2'(t)))
        reserve_sum = reserve_sum + 9'(usage_floor[t]);
    end
    if (mon_grant_valid) begin
      reserve_sum = reserve_sum + ((usage[mon_grant_tid] + 7'd1 < 7'(HC_FTQ_RESERVED)) ?
          9'(HC_FTQ_RESERVED) : 9'(usage[mon_grant_tid]) + 9'd1);
    end
  end

  grant_thread_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_grant_valid |-> usage[mon_grant_tid] < 7'(HC_FTQ_THREAD_MAX))
  else
    $error("%m: thread %0d granted with %0d blocks counted", mon_grant_tid, usage[mon_grant_tid]);

  grant_pool_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_grant_valid |-> reserve_sum <= 9'(HC_FTQ_ENTRIES))
  else $error("%m: thread %0d granted into reserved entries (sum %0d)", mon_grant_tid, reserve_sum);

  grant_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_grant_valid && proc_flush_ok |-> mon_grant_tid != proc_flush_tid)
  else $error("%m: thread %0d granted in its flush processing cycle", mon_grant_tid);

  grant_not_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) mon_grant_stall |-> !mon_grant_valid)
  else $error("%m: thread %0d granted in an empty grant cycle", mon_grant_tid);

  // Every block in s3 that no kill removed is allocated, and nothing else is
  wire s3_alive = stage_valid[2] && !(proc_flush_ok && stage_tid[2] == proc_flush_tid);

  alloc_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_alloc_valid == s3_alive && (!mon_alloc_valid || mon_alloc_tid == stage_tid[2]))
  else
    $error(
        "%m: allocation %b of thread %0d, the block granted three cycles ago is %0s (thread %0d)",
        mon_alloc_valid,
        mon_alloc_tid,
        s3_alive ? "alive" : "killed or absent",
        stage_tid[2]
    );

  override_allocates :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_override_valid |-> s3_alive && stage_tid[2] == mon_override_tid)
  else $error("%m: override of thread %0d without its block in s3", mon_override_tid);

  grant_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) mon_sweep_busy |-> !mon_grant_valid)
  else $error("%m: grant during the initialization sweep");

endmodule

/* verilator lint_on SYNCASYNCNET */
