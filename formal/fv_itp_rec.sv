// Indirect-target records train at most once per allocation and never before it
module fv_itp_rec (
    input logic clk,

    input logic         al_valid,
    input logic [  1:0] al_tid,
    input logic [  5:0] al_handle,
    input logic         al_ind,
    input logic [ 47:1] al_target,
    input logic         lookup_valid_i3,
    input logic [225:0] lookup_meta_i3,

    input logic       rt_valid_t1,
    input logic [1:0] rt_tid_t1,
    input logic [5:0] rt_handle_t1
);

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  logic         train_valid_t3;
  logic [  1:0] train_tid_t3;
  logic [  5:0] train_handle_t3;
  logic         train_rec_valid_t3;
  logic [273:0] train_record_t3;

  hc_itp_rec u_rec (
      .clk               (clk),
      .rst_n             (rst_n),
      .al_valid          (al_valid),
      .al_tid            (al_tid),
      .al_handle         (al_handle),
      .al_ind            (al_ind),
      .al_target         (al_target),
      .lookup_valid_i3   (lookup_valid_i3),
      .lookup_meta_i3    (lookup_meta_i3),
      .rt_valid_t1       (rt_valid_t1),
      .rt_tid_t1         (rt_tid_t1),
      .rt_handle_t1      (rt_handle_t1),
      .train_valid_t3    (train_valid_t3),
      .train_tid_t3      (train_tid_t3),
      .train_handle_t3   (train_handle_t3),
      .train_rec_valid_t3(train_rec_valid_t3),
      .train_record_t3   (train_record_t3)
  );

  // Armed handles
  // An allocation arms its handle with the lookup's valid bit and the t1 read
  // disarms it. When both meet on one handle the allocation wins.
  logic [63:0] armed;
  wire         met = rt_valid_t1 && al_valid && al_handle == rt_handle_t1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
    end else begin
      if (rt_valid_t1) armed[rt_handle_t1] <= 1'b0;
      if (al_valid) armed[al_handle] <= lookup_valid_i3;
    end
  end

  // Reads from t1 to t3
  logic [1:0]      stage_valid;
  logic [1:0][1:0] stage_tid;
  logic [1:0][5:0] stage_handle;
  logic [1:0]      stage_armed;
  logic [1:0]      stage_met;
  logic [1:0]      stage_met_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[0], rt_valid_t1};
    stage_tid       <= {stage_tid[0], rt_tid_t1};
    stage_handle    <= {stage_handle[0], rt_handle_t1};
    stage_armed     <= {stage_armed[0], armed[rt_handle_t1]};
    stage_met       <= {stage_met[0], met};
    stage_met_valid <= {stage_met_valid[0], lookup_valid_i3};
  end

  always_comb begin
    if (rst_n) begin
      assert (train_valid_t3 == stage_valid[1]);
      if (train_valid_t3)
        assert (train_handle_t3 == stage_handle[1] && train_tid_t3 == stage_tid[1]);
      if (train_valid_t3 && train_rec_valid_t3)
        assert (stage_armed[1] || stage_met[1] && stage_met_valid[1]);
      if (train_valid_t3 && !stage_met[1] && stage_armed[1]) assert (train_rec_valid_t3);
    end
  end

  // A handle that trains again after its next allocation
  logic [63:0] trained;

  always_ff @(posedge clk) begin
    if (!rst_n) trained <= '0;
    else if (train_valid_t3 && train_rec_valid_t3) trained[train_handle_t3] <= 1'b1;
  end

  always_comb begin
    if (rst_n) cover (train_valid_t3 && train_rec_valid_t3 && trained[train_handle_t3]);
  end

endmodule
