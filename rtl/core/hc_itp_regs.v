// APB register block of the indirect-target predictor
//
// A zero-wait-state APB4 completer with the control bits, the aging period,
// STATUS and seventeen 64-bit event counters, built like the BPU's own
// register block. Reads are combinational in the access phase, and writes
// and counter steps land on the closing edge. A read of a counter's low word
// latches its high word for the following high read.
module hc_itp_regs (
    input wire clk,
    input wire rst_n,
    input wire port_enable, // itp_ready

    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    output wire       ctrl_en,
    output wire       ctrl_age_en,
    output wire [4:0] age_period,

    input wire init_busy,
    input wire age_busy,

    // training events, in t3 and t4
    input wire       stat_valid_t3,
    input wire [1:0] stat_tid_t3,
    input wire       stat_ind_t3,
    input wire       stat_misp_t3,
    input wire       stat_no_record_t3,
    input wire       stat_alloc_t3,
    input wire       stat_alloc_fail_t3,
    input wire       pkt_drop_t4,

    // allocation events, in i3
    input wire       used_valid,
    input wire [1:0] used_tid,
    input wire       override_valid
);

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  // Counter set: three per thread, then the block totals
  localparam integer THREAD_COUNTERS = 3;
  localparam integer OVERRIDES_INDEX = HC_THREADS * THREAD_COUNTERS;
  localparam integer ALLOCS_INDEX = OVERRIDES_INDEX + 1;
  localparam integer ALLOC_FAIL_INDEX = OVERRIDES_INDEX + 2;
  localparam integer DROPPED_INDEX = OVERRIDES_INDEX + 3;
  localparam integer NO_RECORD_INDEX = OVERRIDES_INDEX + 4;
  localparam integer COUNTERS = OVERRIDES_INDEX + 5;
  localparam integer COUNT_W = 64;
  localparam integer WORD_W = 32;
  localparam integer CTRL_W = 2;
  localparam integer AGE_PERIOD_W = 5;
  localparam [11:0] HIGH_WORD = 12'h004;

  // Called only to set each counter's OFFSET localparam, so it never runs in simulation
  /* verilator coverage_off */
  function [11:0] counter_offset;
    input integer number;
    integer step;
    reg [11:0] thread_base;
    begin
      thread_base = HC_ITP_REG_THREAD_BASE;
      for (step = 0; step < number / THREAD_COUNTERS; step = step + 1) begin
        thread_base = thread_base + HC_ITP_REG_THREAD_STEP;
      end
      case (number)
        OVERRIDES_INDEX:  counter_offset = HC_ITP_REG_OVERRIDES;
        ALLOCS_INDEX:     counter_offset = HC_ITP_REG_ALLOCS;
        ALLOC_FAIL_INDEX: counter_offset = HC_ITP_REG_ALLOC_FAIL;
        DROPPED_INDEX:    counter_offset = HC_ITP_REG_DROPPED;
        NO_RECORD_INDEX:  counter_offset = HC_ITP_REG_NO_RECORD;
        default: begin
          case (number % THREAD_COUNTERS)
            0:       counter_offset = thread_base + HC_ITP_REG_IND;
            1:       counter_offset = thread_base + HC_ITP_REG_MISP;
            default: counter_offset = thread_base + HC_ITP_REG_USED;
          endcase
        end
      endcase
    end
  endfunction
  /* verilator coverage_on */

  function automatic [WORD_W-1:0] merge_bytes;
    input [WORD_W-1:0] old_word;
    input [WORD_W-1:0] new_word;
    input [3:0] strobe;
    integer byte_index;
    begin
      merge_bytes = old_word;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) begin
          merge_bytes[byte_index*8+:8] = new_word[byte_index*8+:8];
        end
      end
    end
  endfunction

  // APB phases
  wire access = apb_psel && apb_penable;
  wire sel_id = (apb_paddr == HC_ITP_REG_ID);
  wire sel_ctrl = (apb_paddr == HC_ITP_REG_CTRL);
  wire sel_age = (apb_paddr == HC_ITP_REG_AGE_PERIOD);
  wire sel_status = (apb_paddr == HC_ITP_REG_STATUS);
  wire [COUNTERS-1:0] sel_low;
  wire [COUNTERS-1:0] sel_high;
  wire defined = sel_id || sel_ctrl || sel_age || sel_status || (|sel_low) || (|sel_high);
  wire error = !defined || (apb_pwrite && (sel_id || sel_status));
  wire write_done = access && port_enable && apb_pwrite && !error;
  wire read_done = access && port_enable && !apb_pwrite && !error;
  wire strobe_low = apb_pstrb[0];

  // Control registers
  reg [CTRL_W-1:0] ctrl_q;
  reg [AGE_PERIOD_W-1:0] age_period_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q       <= HC_ITP_CTRL_RESET;
      age_period_q <= HC_ITP_AGE_PERIOD_RESET;
    end else begin
      if (write_done && sel_ctrl && strobe_low) begin
        ctrl_q <= apb_pwdata[CTRL_W-1:0];
      end
      if (write_done && sel_age && strobe_low) begin
        age_period_q <= apb_pwdata[AGE_PERIOD_W-1:0];
      end
    end
  end

  assign ctrl_en     = ctrl_q[HC_ITP_CTRL_EN];
  assign ctrl_age_en = ctrl_q[HC_ITP_CTRL_AGE_EN];
  assign age_period  = age_period_q;

  // Counter increments
  wire [COUNTERS-1:0] increment;
  genvar thread;
  genvar counter;

  for (thread = 0; thread < HC_THREADS; thread = thread + 1) begin : g_thread
    localparam [HC_TID_W-1:0] TID = thread;
    localparam integer FIRST = thread * THREAD_COUNTERS;
    wire train_hit = stat_valid_t3 && (stat_tid_t3 == TID);

    assign increment[FIRST]   = train_hit && stat_ind_t3;
    assign increment[FIRST+1] = train_hit && stat_misp_t3;
    assign increment[FIRST+2] = used_valid && (used_tid == TID);
  end

  assign increment[OVERRIDES_INDEX]  = override_valid;
  assign increment[ALLOCS_INDEX]     = stat_valid_t3 && stat_alloc_t3;
  assign increment[ALLOC_FAIL_INDEX] = stat_valid_t3 && stat_alloc_fail_t3;
  assign increment[DROPPED_INDEX]    = pkt_drop_t4;
  assign increment[NO_RECORD_INDEX]  = stat_valid_t3 && stat_no_record_t3;

  // Counters
  wire [COUNTERS*WORD_W-1:0] counter_high;
  wire [COUNTERS*WORD_W-1:0] counter_read;
  reg [COUNTERS-1:0] latch_owner_q;
  reg [WORD_W-1:0] latch_q;

  for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
    localparam [11:0] OFFSET = counter_offset(counter);
    reg [COUNT_W-1:0] count_q;
    wire write_low = write_done && sel_low[counter];
    wire write_high = write_done && sel_high[counter];
    wire [COUNT_W-1:0] step = {{(COUNT_W - 1) {1'b0}}, increment[counter]};
    wire [WORD_W-1:0] high_view = latch_owner_q[counter] ? latch_q : count_q[COUNT_W-1:WORD_W];

    assign sel_low[counter]  = (apb_paddr == OFFSET);
    assign sel_high[counter] = (apb_paddr == OFFSET + HIGH_WORD);

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= {COUNT_W{1'b0}};
      end else if (write_low) begin
        count_q[WORD_W-1:0] <= merge_bytes(count_q[WORD_W-1:0], apb_pwdata, apb_pstrb);
      end else if (write_high) begin
        count_q[COUNT_W-1:WORD_W] <= merge_bytes(count_q[COUNT_W-1:WORD_W], apb_pwdata, apb_pstrb);
      end else begin
        count_q <= count_q + step;
      end
    end

    assign counter_high[counter*WORD_W+:WORD_W] = sel_low[counter] ? count_q[COUNT_W-1:WORD_W] : {WORD_W{1'b0}};
    assign counter_read[counter*WORD_W+:WORD_W] = sel_low[counter] ? count_q[WORD_W-1:0] :
                                                  sel_high[counter] ? high_view : {WORD_W{1'b0}};
  end

  // High-word latch
  reg [WORD_W-1:0] latch_next;

  always @(*) begin : latch_mux
    integer index;
    latch_next = {WORD_W{1'b0}};
    for (index = 0; index < COUNTERS; index = index + 1) begin
      latch_next = latch_next | counter_high[index*WORD_W+:WORD_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_owner_q <= {COUNTERS{1'b0}};
      latch_q       <= {WORD_W{1'b0}};
    end else if (read_done && (|sel_low)) begin
      latch_owner_q <= sel_low;
      latch_q       <= latch_next;
    end
  end

  // Read data
  reg [WORD_W-1:0] read_value;

  always @(*) begin : read_mux
    integer index;
    read_value = {WORD_W{1'b0}};
    for (index = 0; index < COUNTERS; index = index + 1) begin
      read_value = read_value | counter_read[index*WORD_W+:WORD_W];
    end
    if (sel_id) begin
      read_value = HC_ITP_ID_VALUE;
    end
    if (sel_ctrl) begin
      read_value[CTRL_W-1:0] = ctrl_q;
    end
    if (sel_age) begin
      read_value[AGE_PERIOD_W-1:0] = age_period_q;
    end
    if (sel_status) begin
      read_value[HC_ITP_STATUS_SWEEP] = init_busy;
      read_value[HC_ITP_STATUS_AGE]   = age_busy;
    end
  end

  assign apb_prdata  = (access && !apb_pwrite && !error) ? read_value : {WORD_W{1'b0}};
  assign apb_pready  = port_enable;
  assign apb_pslverr = access && port_enable && error;

endmodule
