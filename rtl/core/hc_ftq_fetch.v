// FTQ fetch side: round-robin thread choice and the presented block
// The parameters keep the names of the include constants that they replace.
module hc_ftq_fetch #(
    parameter integer HC_THREADS   = 4,
    parameter integer HC_TID_W     = 2,
    parameter integer HC_FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire port_enable,

    // per thread: block at the fetch position and the one after it
    input wire [             HC_THREADS-1:0] now_valid,
    input wire [HC_THREADS*HC_FTQ_IDX_W-1:0] now_handle,
    input wire [             HC_THREADS-1:0] after_valid,
    input wire [HC_THREADS*HC_FTQ_IDX_W-1:0] after_handle,

    // threads with a flush applied this cycle
    input wire [HC_THREADS-1:0] flush_hit,

    input wire                  ft_ready,
    input wire [HC_THREADS-1:0] ft_hold,

    // payload read for the next cycle's block
    output wire                    read_valid_f0,
    output wire [HC_FTQ_IDX_W-1:0] read_handle_f0,

    output wire                    ft_valid,
    output wire                    ft_xfer,
    output wire [    HC_TID_W-1:0] ft_tid,
    output wire [HC_FTQ_IDX_W-1:0] ft_handle
);

  reg                    pres_valid_f1;
  reg [    HC_TID_W-1:0] pres_tid_f1;
  reg [HC_FTQ_IDX_W-1:0] pres_handle_f1;
  reg [    HC_TID_W-1:0] last_tid_q;

  // Presented block
  // A flush applied this cycle always discards the presented block of its
  // thread, because the flushed block was transferred earlier. We withdraw it
  // here to keep the discarded block off the port from the processing cycle on.
  assign ft_valid  = pres_valid_f1 & port_enable & ~ft_hold[pres_tid_f1] & ~flush_hit[pres_tid_f1];
  assign ft_xfer   = ft_valid & ft_ready;
  assign ft_tid    = pres_tid_f1;
  assign ft_handle = pres_handle_f1;

  // Candidates after this cycle's transfer
  wire [HC_THREADS-1:0] candidate_valid;
  wire [HC_THREADS*HC_FTQ_IDX_W-1:0] candidate_handle;

  genvar t;
  generate
    for (t = 0; t < HC_THREADS; t = t + 1) begin : g_candidate
      wire moved = ft_xfer & (pres_tid_f1 == t);
      assign candidate_valid[t] = moved ? after_valid[t] : now_valid[t];
      assign candidate_handle[t*HC_FTQ_IDX_W+:HC_FTQ_IDX_W] =
          moved ? after_handle[t*HC_FTQ_IDX_W+:HC_FTQ_IDX_W] :
                  now_handle[t*HC_FTQ_IDX_W+:HC_FTQ_IDX_W];
    end
  endgenerate

  wire [HC_THREADS-1:0] eligible = candidate_valid & ~ft_hold & ~flush_hit & {HC_THREADS{port_enable}};

  // Round robin after the last transferred thread
  // HC_THREADS is a power of two, so the thread number wraps by itself.
  wire [HC_TID_W-1:0] last_tid = ft_xfer ? pres_tid_f1 : last_tid_q;
  reg [HC_TID_W-1:0] pick_tid;
  reg [HC_TID_W-1:0] order;
  integer step;

  always @* begin
    pick_tid = last_tid;
    order = last_tid;
    for (step = HC_THREADS - 1; step > 0; step = step - 1) begin
      order = last_tid + step[HC_TID_W-1:0];
      if (eligible[order]) pick_tid = order;
    end
  end

  assign read_valid_f0  = |eligible;
  assign read_handle_f0 = candidate_handle[pick_tid*HC_FTQ_IDX_W+:HC_FTQ_IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pres_valid_f1  <= 1'b0;
      pres_tid_f1    <= {HC_TID_W{1'b0}};
      pres_handle_f1 <= {HC_FTQ_IDX_W{1'b0}};
      last_tid_q     <= {HC_TID_W{1'b1}};
    end else begin
      pres_valid_f1  <= read_valid_f0;
      pres_tid_f1    <= pick_tid;
      pres_handle_f1 <= read_handle_f0;
      last_tid_q     <= last_tid;
    end
  end

endmodule
