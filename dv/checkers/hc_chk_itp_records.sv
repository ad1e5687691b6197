// Indirect-target records: each trains at most once per allocation, never before it

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_itp_records #(
    // 0 where the t3 handle and record are not seen
    parameter bit TRAIN_FIELDS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic         record_wr_en,
    input logic [  5:0] record_wr_handle,
    input logic         record_wr_valid,
    input logic [273:0] record_wr_data,

    input logic       read_valid_t1,
    input logic [1:0] read_tid_t1,
    input logic [5:0] read_handle_t1,

    input logic         train_valid_t3,
    input logic         train_rec_valid_t3,
    input logic [  1:0] train_tid_t3,
    input logic [  5:0] train_handle_t3,
    input logic [273:0] train_record_t3
);

  // Armed handles
  // An allocation arms its handle with the lookup's valid bit, and the t1 read of a
  // training disarms it. When both meet on one handle the allocation wins.
  logic [63:0] armed;
  logic [273:0] stored[64];

  wire met_t1 = read_valid_t1 && record_wr_en && record_wr_handle == read_handle_t1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= '0;
    end else begin
      if (read_valid_t1) armed[read_handle_t1] <= 1'b0;
      if (record_wr_en) armed[record_wr_handle] <= record_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (record_wr_en) stored[record_wr_handle] <= record_wr_data;
  end

  // Trainings from t1 to t3
  logic [1:0]        stage_valid;
  logic [1:0][  1:0] stage_tid;
  logic [1:0][  5:0] stage_handle;
  logic [1:0]        stage_armed;
  logic [1:0]        stage_met;
  logic [1:0]        stage_met_valid;
  logic [1:0][273:0] stage_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[0], read_valid_t1};
    end
  end

  always_ff @(posedge clk) begin
    stage_tid       <= {stage_tid[0], read_tid_t1};
    stage_handle    <= {stage_handle[0], read_handle_t1};
    stage_armed     <= {stage_armed[0], armed[read_handle_t1]};
    stage_met       <= {stage_met[0], met_t1};
    stage_met_valid <= {stage_met_valid[0], record_wr_valid};
    stage_record    <= {stage_record[0], stored[read_handle_t1]};
  end

  wire       expect_valid = stage_valid[1];
  wire [5:0] expect_handle = stage_handle[1];
  wire       expect_armed = stage_armed[1];
  wire       expect_met = stage_met[1];

  train_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) train_valid_t3 == expect_valid)
  else
    $error(
        "%m: t3 training valid %b, a retire was %0sread two cycles earlier",
        train_valid_t3,
        expect_valid ? "" : "not "
    );

  generate
    if (TRAIN_FIELDS) begin : g_fields
      train_names_read :
      assert property (@(posedge clk) disable iff (!rst_n)
        train_valid_t3 |-> train_handle_t3 == expect_handle && train_tid_t3 == stage_tid[1])
      else
        $error(
            "%m: t3 training of handle %0d thread %0d, the t1 read was handle %0d thread %0d",
            train_handle_t3,
            train_tid_t3,
            expect_handle,
            stage_tid[1]
        );

      train_record_as_written :
      assert property (@(posedge clk) disable iff (!rst_n)
        train_valid_t3 && train_rec_valid_t3 && !expect_met |-> train_record_t3 == stage_record[1])
      else
        $error("%m: handle %0d trains with a record other than the one allocated", expect_handle);
    end
  endgenerate

  record_trains_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid_t3 && train_rec_valid_t3 |-> expect_armed || expect_met && stage_met_valid[1])
  else
    $error(
        "%m: handle %0d trains with a valid record and no allocation since reset or its last training",
        expect_handle
    );

  met_finds_no_record :
  assert property (@(posedge clk) disable iff (!rst_n) train_valid_t3 && expect_met |-> !train_rec_valid_t3)
  else $error("%m: handle %0d trains with a record, though its read met an allocation", expect_handle);

  record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid_t3 && !expect_met && expect_armed |-> train_rec_valid_t3)
  else
    $error(
        "%m: handle %0d allocated with a valid lookup trains with an invalid record", expect_handle
    );

  // Valid-record trainings, counted at the unit binding only
  always_ff @(posedge clk) begin
    if (TRAIN_FIELDS && rst_n && train_valid_t3 && train_rec_valid_t3)
      hc_chk_pkg::itp_record_trainings++;
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
