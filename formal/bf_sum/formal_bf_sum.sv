// Proof harness of pst_bf_sum: fixed latency from the lanes' products to the accumulator write
//
// The harness drives any token stream that keeps the sum unit's token rules and any products. A
// token meets the products that arrive ARRAY_LATENCY cycles after it. Its accumulator write is
// requested WRITE_DELAY cycles after those products, and in the cycle after the request the
// compound sum must be the value the accumulator gave plus the sum of exactly those products.
module formal_bf_sum
  import pst_bf_pkg::ARRAY_LATENCY;
  import pst_bf_pkg::COMPOUND_W;
  import pst_bf_pkg::COUNT_W;
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::LINES_W;
  import pst_bf_pkg::PIXEL_SUM_W;
  import pst_bf_pkg::PRODUCT_W;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_out_t;
  import pst_bf_pkg::bf_sum_token_t;
#(
    parameter int unsigned ELEMENTS = 4,
    parameter int unsigned BAND_SAMPLES = 16,
    parameter int unsigned MAX_LINES = 8,
    parameter int unsigned WRITE_DELAY = 4,
    parameter int unsigned OUTPUT_DELAY = 7
) (
    input logic                                                  clk,
    input bf_job_t                                               any_job,
    input logic                                                  any_start,
    input bf_sum_token_t                                         any_token,
    input logic          [ELEMENTS-1:0][GROUP_LINES-1:0][PRODUCT_W-1:0] any_product,
    input logic          [ELEMENTS-1:0][GROUP_LINES-1:0]                any_overflow
);

  localparam int unsigned GROUPS = (MAX_LINES + GROUP_LINES - 1) / GROUP_LINES;
  localparam int unsigned WRITE_STAGE = ARRAY_LATENCY + WRITE_DELAY;
  localparam int unsigned OUTPUT_STAGE = WRITE_STAGE + OUTPUT_DELAY - WRITE_DELAY;
  localparam int unsigned HISTORY = OUTPUT_STAGE + 1;

  logic                     rst_n;
  logic                     csr_unit_start;
  bf_sum_token_t            seq_sum_token;
  bf_out_t                  sum_wdma_out;
  logic                     sum_seq_idle;
  logic [COUNT_W-1:0]       sum_csr_overflow_count;
  logic [COUNT_W-1:0]       sum_csr_saturated_count;

  pst_bf_sum #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .MAX_LINES   (MAX_LINES)
  ) u_sum (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_unit_job           (any_job),
      .csr_unit_start         (csr_unit_start),
      .seq_sum_token          (seq_sum_token),
      .lane_sum_product       (any_product),
      .lane_sum_overflow      (any_overflow),
      .sum_wdma_out           (sum_wdma_out),
      .sum_seq_idle           (sum_seq_idle),
      .sum_csr_overflow_count (sum_csr_overflow_count),
      .sum_csr_saturated_count(sum_csr_saturated_count)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Token rules of the sequencer
  assign csr_unit_start = !init_q && any_start;
  assign seq_sum_token  = any_token;

  always_comb begin
    if (init_q || csr_unit_start) begin
      assume (!any_token.valid);
    end
    if (any_token.valid) begin
      assume (!(any_token.acc_write && any_token.acc_output));
      assume (any_token.line_mask != '0);
      assume (any_token.first_line == LINES_W'(GROUP_LINES * any_token.group));
      assume (32'(any_token.depth) < BAND_SAMPLES && 32'(any_token.group) < GROUPS);
    end
  end

  // Token and product history, dropped at a job start as the unit drops its tokens
  typedef logic [GROUP_LINES-1:0][PIXEL_SUM_W-1:0] line_sums_t;

  logic          [HISTORY-1:0]                 history_valid_q;
  bf_sum_token_t [HISTORY-1:0]                 history_q;
  line_sums_t                                  product_sum;
  line_sums_t    [WRITE_DELAY:0]               product_sum_q;

  always_comb begin
    for (int line = 0; line < GROUP_LINES; line++) begin
      product_sum[line] = '0;
      for (int element = 0; element < ELEMENTS; element++) begin
        product_sum[line] += PIXEL_SUM_W'($signed(any_product[element][line]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init_q || csr_unit_start) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[HISTORY-2:0], any_token.valid};
    end
    history_q     <= {history_q[HISTORY-2:0], any_token};
    product_sum_q <= {product_sum_q[WRITE_DELAY-1:0], product_sum};
  end

  // history_q[n] holds the token of n + 1 cycles before
  function automatic logic token_at(input int unsigned stage);
    return history_valid_q[stage-1];
  endfunction

  // Accumulator value of the cycle before
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] acc_value_q;

  always_ff @(posedge clk) acc_value_q <= u_sum.acc_value;

  // Properties
  bf_sum_token_t write_token;
  bf_sum_token_t sum_token;
  bf_sum_token_t output_token;
  logic          write_due;
  logic          sum_due;
  logic          output_due;

  assign write_token  = history_q[WRITE_STAGE-1];
  assign sum_token    = history_q[WRITE_STAGE];
  assign output_token = history_q[OUTPUT_STAGE-1];
  assign write_due    = token_at(WRITE_STAGE) && write_token.acc_write;
  assign sum_due      = token_at(WRITE_STAGE + 1) && (sum_token.acc_write || sum_token.acc_output);
  assign output_due   = token_at(OUTPUT_STAGE) && output_token.acc_output;

  always_comb begin
    if (rst_n) begin
      // the write request of a token, with its pixel
      assert (u_sum.u_acc.sum_acc_write_valid == (write_due ? write_token.line_mask : '0));
      if (write_due) begin
        assert (u_sum.u_acc.sum_acc_write_group == write_token.group
                && u_sum.u_acc.sum_acc_write_depth == write_token.depth);
      end
      // its data: the value read plus the products of its own depth
      if (sum_due) begin
        for (int line = 0; line < GROUP_LINES; line++) begin
          assert (u_sum.sum_q[line] == acc_value_q[line]
                  + COMPOUND_W'($signed(product_sum_q[WRITE_DELAY][line])));
        end
      end
      // the output of the last angle
      assert (sum_wdma_out.valid == output_due);
    end
  end

endmodule
