// Write buffer, write port and sweep checks for hc_upd
module hc_upd_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] wbuf_count,
    input logic        pkt_enqueue,
    input logic        pkt_drop,
    input logic        btb_valid_u3,
    input logic        bim_valid_u3,
    input logic [ 9:0] btb_set_u3,
    input logic [ 1:0] btb_way_u3,
    input logic [12:0] bim_idx_u3,
    input logic        btb_rd_en_s0,
    input logic [ 9:0] btb_rd_row_s0,
    input logic        bim_rd_en_s0,
    input logic [ 8:0] bim_rd_row_s0,
    input logic [ 3:0] btb_wr_en,
    input logic [ 9:0] btb_wr_row,
    input logic        bim_wr_en,
    input logic [ 8:0] bim_wr_row,
    input logic        sweep_busy
);

  // Packet order as seen at the enqueue port
  typedef struct packed {
    logic       btb;
    logic [1:0] way;
    logic [9:0] row;
    logic       bim;
    logic [8:0] bim_row;
  } pending_t;

  pending_t order                                           [$];
  pending_t oldest;
  int       depth;
  int       sweep_cycles;

  wire      btb_write = !sweep_busy && btb_wr_en != 4'b0000;
  wire      bim_write = !sweep_busy && bim_wr_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order.delete();
      oldest <= '0;
      depth <= 0;
      sweep_cycles <= 0;
    end else begin
      if (order.size() > 0) begin
        if (btb_write) order[0].btb = 1'b0;
        if (bim_write) order[0].bim = 1'b0;
        if (!order[0].btb && !order[0].bim) void'(order.pop_front());
      end
      if (pkt_enqueue)
        order.push_back({btb_valid_u3, btb_way_u3, btb_set_u3, bim_valid_u3, bim_idx_u3[12:4]});
      oldest <= order.size() > 0 ? order[0] : '0;
      depth  <= order.size();
      if (sweep_busy) sweep_cycles <= sweep_cycles + 1;
    end
  end

  // Buffer never over four
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_count <= 3'd4);
  a_depth_limit :
  assert property (@(posedge clk) disable iff (!rst_n) depth <= 4);
  a_count_depth :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_count == depth[2:0]);
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_drop |-> wbuf_count == 3'd4);
  a_enqueue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_enqueue |-> wbuf_count < 3'd4);
  a_packet_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(pkt_enqueue && pkt_drop));

  // Only the oldest packet writes
  a_btb_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    btb_write |-> depth > 0 && oldest.btb && btb_wr_en == (4'b0001 << oldest.way) && btb_wr_row == oldest.row);
  a_bim_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    bim_write |-> depth > 0 && oldest.bim && bim_wr_row == oldest.bim_row);

  // No write to a row read in the same cycle
  a_btb_row_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    btb_write && btb_rd_en_s0 |-> btb_wr_row != btb_rd_row_s0);
  a_bim_row_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    bim_write && bim_rd_en_s0 |-> bim_wr_row != bim_rd_row_s0);

  // Sweep length exactly 1,024
  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(sweep_busy) |-> sweep_cycles == 1024);
  a_sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> sweep_cycles < 1024);
  a_sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) !$rose(sweep_busy));
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> btb_wr_en == 4'b1111);

endmodule

bind hc_upd hc_upd_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .wbuf_count   (wbuf_count),
    .pkt_enqueue  (pkt_enqueue),
    .pkt_drop     (pkt_drop),
    .btb_valid_u3 (btb_valid_u3),
    .bim_valid_u3 (bim_valid_u3),
    .btb_set_u3   (btb_set_u3),
    .btb_way_u3   (btb_way_u3),
    .bim_idx_u3   (bim_idx_u3),
    .btb_rd_en_s0 (btb_rd_en_s0),
    .btb_rd_row_s0(btb_rd_row_s0),
    .bim_rd_en_s0 (bim_rd_en_s0),
    .bim_rd_row_s0(bim_rd_row_s0),
    .btb_wr_en    (btb_wr_en),
    .btb_wr_row   (btb_wr_row),
    .bim_wr_en    (bim_wr_en),
    .bim_wr_row   (bim_wr_row),
    .sweep_busy   (sweep_busy)
);
