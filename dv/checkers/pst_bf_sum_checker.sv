// Assertions for pst_bf_sum: token rules, fixed latency, idle, counts and angle spacing
// Reset is sampled by the clocked assertions as well as used by the history flops
/* verilator lint_off SYNCASYNCNET */
module pst_bf_sum_checker #(
    parameter int unsigned LATENCY = 17,
    parameter int unsigned READ_STAGE = 12,
    parameter int unsigned WRITE_STAGE = 15,
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned MAX_LINES = pst_bf_pkg::MAX_LINES,
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                csr_unit_start,
    input pst_bf_pkg::bf_sum_token_t                           seq_sum_token,
    input pst_bf_pkg::bf_out_t                                 sum_wdma_out,
    input logic                                                sum_seq_idle,
    input logic                      [pst_bf_pkg::COUNT_W-1:0] sum_csr_overflow_count,
    input logic                      [pst_bf_pkg::COUNT_W-1:0] sum_csr_saturated_count,
    input logic [ELEMENTS-1:0][pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::PRODUCT_W-1:0]
        lane_sum_product,
    input logic [pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::COMPOUND_W-1:0] acc_value,
    input logic [pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::COMPOUND_W-1:0] sum_value,
    input logic [pst_bf_pkg::GROUP_LINES-1:0] acc_write_valid,
    input logic [pst_bf_pkg::GROUP_W-1:0] acc_write_group,
    input logic [pst_bf_pkg::DEPTH_W-1:0] acc_write_depth
);

  import pst_bf_pkg::*;

  localparam int unsigned GROUPS = (MAX_LINES + GROUP_LINES - 1) / GROUP_LINES;
  // A held write lands one cycle late, so a later read must start after that
  localparam int unsigned WRITE_READ_DISTANCE = WRITE_STAGE + 1 - READ_STAGE;

  if (ANGLE_MIN_CYCLES <= WRITE_READ_DISTANCE) begin : g_spacing_too_short
    $error(
        "pst_bf_sum_checker: ANGLE_MIN_CYCLES %0d does not cover the write distance %0d",
        ANGLE_MIN_CYCLES,
        WRITE_READ_DISTANCE
    );
  end

  bf_sum_token_t history_q    [LATENCY+1];
  logic          angle_seen_q;
  int unsigned   angle_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= LATENCY; stage++) begin
        history_q[stage] <= '0;
      end
      angle_seen_q <= 1'b0;
      angle_age_q  <= 0;
    end else begin
      history_q[0] <= seq_sum_token;
      for (int stage = 1; stage <= LATENCY; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
      if (csr_unit_start) begin
        angle_seen_q <= 1'b0;
      end else if (seq_sum_token.valid && seq_sum_token.group == '0 && seq_sum_token.depth == '0) begin
        angle_seen_q <= 1'b1;
        angle_age_q  <= 1;
      end else if (angle_age_q < ANGLE_MIN_CYCLES) begin
        angle_age_q <= angle_age_q + 1;
      end
    end
  end

  logic in_flight;

  always_comb begin
    in_flight = 1'b0;
    for (int stage = 0; stage < LATENCY; stage++) begin
      in_flight |= history_q[stage].valid;
    end
  end

  // Token rules
  a_token_one_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sum_token.valid |-> !(seq_sum_token.acc_write && seq_sum_token.acc_output));

  a_token_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sum_token.valid |-> seq_sum_token.line_mask != '0
      && seq_sum_token.first_line == LINES_W'(GROUP_LINES * seq_sum_token.group));

  a_token_in_band :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sum_token.valid |-> int'(seq_sum_token.depth) < BAND_SAMPLES
      && int'(seq_sum_token.group) < GROUPS);

  a_no_token_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_unit_start |-> !seq_sum_token.valid && sum_seq_idle);

  // A pixel is read only after the previous angle has written it
  a_angle_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sum_token.valid && seq_sum_token.acc_read && seq_sum_token.group == '0
      && seq_sum_token.depth == '0 |-> angle_seen_q && angle_age_q >= ANGLE_MIN_CYCLES);

  // Fixed latency, fields passed through
  a_output_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_wdma_out.valid == (history_q[LATENCY-1].valid && history_q[LATENCY-1].acc_output));

  a_output_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_wdma_out.valid |->
      sum_wdma_out.line_mask == history_q[LATENCY-1].line_mask
      && sum_wdma_out.depth == history_q[LATENCY-1].depth
      && sum_wdma_out.first_line == history_q[LATENCY-1].first_line
      && sum_wdma_out.band == history_q[LATENCY-1].band
      && sum_wdma_out.group_last == history_q[LATENCY-1].group_last);

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    a_masked_sample_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      sum_wdma_out.valid && !sum_wdma_out.line_mask[line] |-> sum_wdma_out.sample[line] == '0);
  end

  // Products to the accumulator write
  // A token meets its products ARRAY_LATENCY cycles after it, the write of their sum is requested
  // PRODUCT_WRITE_DELAY cycles later and its data follow one cycle after the request. A job start
  // drops the tokens in flight, so the valid history here is cleared with it.
  localparam int unsigned PRODUCT_WRITE_DELAY = 4;
  localparam int unsigned WRITE_REQUEST_STAGE = ARRAY_LATENCY + PRODUCT_WRITE_DELAY;

  logic [WRITE_REQUEST_STAGE:0] kept_valid_q;
  logic [GROUP_LINES-1:0][PIXEL_SUM_W-1:0] product_sum;
  logic [GROUP_LINES-1:0][PIXEL_SUM_W-1:0] product_sum_q[PRODUCT_WRITE_DELAY+1];
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] acc_value_q;
  bf_sum_token_t write_token;
  bf_sum_token_t sum_token;
  logic write_due;
  logic sum_due;

  always_comb begin
    for (int line = 0; line < GROUP_LINES; line++) begin
      product_sum[line] = '0;
      for (int element = 0; element < ELEMENTS; element++) begin
        product_sum[line] += PIXEL_SUM_W'($signed(lane_sum_product[element][line]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid_q <= '0;
    end else if (csr_unit_start) begin
      kept_valid_q <= '0;
    end else begin
      kept_valid_q <= {kept_valid_q[WRITE_REQUEST_STAGE-1:0], seq_sum_token.valid};
    end
  end

  always_ff @(posedge clk) begin
    product_sum_q[0] <= product_sum;
    for (int stage = 1; stage <= PRODUCT_WRITE_DELAY; stage++) begin
      product_sum_q[stage] <= product_sum_q[stage-1];
    end
    acc_value_q <= acc_value;
  end

  assign write_token = history_q[WRITE_REQUEST_STAGE-1];
  assign sum_token   = history_q[WRITE_REQUEST_STAGE];
  assign write_due   = kept_valid_q[WRITE_REQUEST_STAGE-1] && write_token.acc_write;
  assign sum_due     = kept_valid_q[WRITE_REQUEST_STAGE]
                    && (sum_token.acc_write || sum_token.acc_output);

  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_write_valid == (write_due ? write_token.line_mask : '0)
      && (!write_due || (acc_write_group == write_token.group
                         && acc_write_depth == write_token.depth)));

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_sum_line
    a_write_products :
    assert property (@(posedge clk) disable iff (!rst_n)
      sum_due |-> sum_value[line] == acc_value_q[line]
        + COMPOUND_W'($signed(product_sum_q[PRODUCT_WRITE_DELAY][line])));
  end

  // Idle and counts
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sum_seq_idle == !in_flight);

  a_overflow_count_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
    !csr_unit_start |=> sum_csr_overflow_count >= $past(
      sum_csr_overflow_count
  ));

  a_saturated_count_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
    !csr_unit_start |=> sum_csr_saturated_count >= $past(
      sum_csr_saturated_count
  ));

  a_counts_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_unit_start |=> sum_csr_overflow_count == '0 && sum_csr_saturated_count == '0);

  a_counts_stable_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sum_seq_idle && !csr_unit_start |=> $stable(
      sum_csr_overflow_count
  ) && $stable(
      sum_csr_saturated_count
  ));

endmodule

// Accumulator contents: every read returns what the previous angle wrote to that pixel
module pst_bf_sum_acc_checker #(
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned MAX_LINES = pst_bf_pkg::MAX_LINES
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic                                                           sum_acc_clear,
    input logic [pst_bf_pkg::GROUP_LINES-1:0]                             sum_acc_read_valid,
    input logic [    pst_bf_pkg::GROUP_W-1:0]                             sum_acc_read_group,
    input logic [    pst_bf_pkg::DEPTH_W-1:0]                             sum_acc_read_depth,
    input logic [pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::COMPOUND_W-1:0] acc_sum_value,
    input logic [pst_bf_pkg::GROUP_LINES-1:0]                             sum_acc_write_valid,
    input logic [    pst_bf_pkg::GROUP_W-1:0]                             sum_acc_write_group,
    input logic [    pst_bf_pkg::DEPTH_W-1:0]                             sum_acc_write_depth,
    input logic [pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::COMPOUND_W-1:0] sum_acc_write_data
);

  import pst_bf_pkg::*;

  localparam int unsigned GROUPS = (MAX_LINES + GROUP_LINES - 1) / GROUP_LINES;
  localparam int unsigned PIXELS = GROUPS * BAND_SAMPLES;
  // Request to value, and the cycles a write needs before a read of its pixel
  localparam int unsigned READ_LATENCY = 3;
  localparam longint unsigned WRITE_TO_READ = 2;

  logic            [ COMPOUND_W-1:0] shadow_q      [ GROUP_LINES] [     PIXELS];
  logic                              written_q     [ GROUP_LINES] [     PIXELS];
  longint unsigned                   write_cycle_q [ GROUP_LINES] [     PIXELS];
  longint unsigned                   cycle_q;
  logic            [GROUP_LINES-1:0] write_valid_q;
  int unsigned                       write_pixel_q;
  logic            [GROUP_LINES-1:0] expect_valid_q[READ_LATENCY];
  logic            [ COMPOUND_W-1:0] expect_value_q[READ_LATENCY] [GROUP_LINES];
  logic            [GROUP_LINES-1:0] read_ready;
  int unsigned                       read_pixel;

  assign read_pixel = int'(sum_acc_read_group) * BAND_SAMPLES + int'(sum_acc_read_depth);

  // The RAM access is the cycle after the request, so a write request two cycles before a read
  // request of its pixel is the closest that still works
  always_comb begin
    for (int line = 0; line < GROUP_LINES; line++) begin
      read_ready[line] = written_q[line][read_pixel]
          && write_cycle_q[line][read_pixel] + WRITE_TO_READ <= cycle_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q       <= 0;
      write_valid_q <= '0;
      for (int line = 0; line < GROUP_LINES; line++) begin
        for (int pixel = 0; pixel < PIXELS; pixel++) begin
          written_q[line][pixel] <= 1'b0;
        end
      end
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        expect_valid_q[stage] <= '0;
      end
    end else begin
      cycle_q       <= cycle_q + 1;
      write_valid_q <= sum_acc_clear ? '0 : sum_acc_write_valid;
      write_pixel_q <= int'(sum_acc_write_group) * BAND_SAMPLES + int'(sum_acc_write_depth);
      if (sum_acc_clear) begin
        for (int line = 0; line < GROUP_LINES; line++) begin
          for (int pixel = 0; pixel < PIXELS; pixel++) begin
            written_q[line][pixel] <= 1'b0;
          end
        end
      end else begin
        for (int line = 0; line < GROUP_LINES; line++) begin
          if (write_valid_q[line]) begin
            shadow_q[line][write_pixel_q]      <= sum_acc_write_data[line];
            written_q[line][write_pixel_q]     <= 1'b1;
            write_cycle_q[line][write_pixel_q] <= cycle_q;
          end
        end
      end
      expect_valid_q[0] <= sum_acc_clear ? '0 : sum_acc_read_valid;
      for (int line = 0; line < GROUP_LINES; line++) begin
        expect_value_q[0][line] <= shadow_q[line][read_pixel];
      end
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        expect_valid_q[stage] <= expect_valid_q[stage-1];
        expect_value_q[stage] <= expect_value_q[stage-1];
      end
    end
  end

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      sum_acc_read_valid[line] && !sum_acc_clear |-> read_ready[line]);

    a_read_value :
    assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q[READ_LATENCY-1][line] |->
        acc_sum_value[line] == expect_value_q[READ_LATENCY-1][line]);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
