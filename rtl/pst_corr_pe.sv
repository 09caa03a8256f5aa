// Correlator processing element: two-stage 12 x 12 signed multiply and the Sks accumulator
//
// The accumulator is kept as two halves, and the carry out of the low half is registered and
// added into the high half with the next product. The sum is the high half plus that carry over
// the low half at all times, so the output is exact in every cycle and the loop is a half-width
// add.
module pst_corr_pe
  import pst_pkg::SAMPLE_W, pst_pkg::PRODUCT_W, pst_pkg::SKS_W;
(
    input logic clk,

    input logic signed [SAMPLE_W-1:0] corr_pe_kern_sample,
    input logic        [SAMPLE_W-1:0] corr_pe_seg_sample,
    input logic                       corr_pe_valid_s0,
    input logic                       corr_pe_valid_s1,
    input logic                       corr_pe_valid_s2,
    input logic                       corr_pe_restart_s2,

    output logic signed [SKS_W-1:0] pe_corr_sum
);

  localparam int unsigned PART_W = SAMPLE_W / 3;
  localparam int unsigned PARTIAL_W = SAMPLE_W + PART_W;
  localparam int unsigned LOW_W = SKS_W / 2;
  localparam int unsigned HIGH_W = SKS_W - LOW_W;

  logic signed [PART_W-1:0] seg_high;
  logic signed [PART_W:0] seg_mid;
  logic signed [PART_W:0] seg_low;
  logic signed [PARTIAL_W-1:0] high_s1;
  logic signed [PARTIAL_W-1:0] mid_s1;
  logic signed [PARTIAL_W-1:0] low_s1;
  logic signed [PRODUCT_W-1:0] product_s2;
  logic signed [SKS_W-1:0] product_wide;
  logic [LOW_W-1:0] low_base;
  logic [HIGH_W-1:0] high_base;
  logic high_carry;
  logic [LOW_W-1:0] sum_low_q;
  logic [HIGH_W-1:0] sum_high_q;
  logic carry_q;

  // Partial products over the signed high and the unsigned middle and low thirds of the segment
  // sample. Each third times a kernel sample fits PARTIAL_W signed bits.
  assign seg_high = corr_pe_seg_sample[SAMPLE_W-1:2*PART_W];
  assign seg_mid  = {1'b0, corr_pe_seg_sample[2*PART_W-1:PART_W]};
  assign seg_low  = {1'b0, corr_pe_seg_sample[PART_W-1:0]};

  always_ff @(posedge clk) begin
    if (corr_pe_valid_s0) begin
      high_s1 <= corr_pe_kern_sample * seg_high;
      mid_s1  <= corr_pe_kern_sample * seg_mid;
      low_s1  <= corr_pe_kern_sample * seg_low;
    end
  end

  always_ff @(posedge clk) begin
    if (corr_pe_valid_s1) begin
      product_s2 <= {high_s1, {2 * PART_W{1'b0}}} + (PRODUCT_W'(mid_s1) <<< PART_W)
          + PRODUCT_W'(low_s1);
    end
  end

  // Accumulator
  assign product_wide = SKS_W'(product_s2);
  assign low_base     = corr_pe_restart_s2 ? '0 : sum_low_q;
  assign high_base    = corr_pe_restart_s2 ? '0 : sum_high_q;
  assign high_carry   = !corr_pe_restart_s2 && carry_q;

  always_ff @(posedge clk) begin
    if (corr_pe_valid_s2) begin
      {carry_q, sum_low_q} <= {1'b0, low_base} + {1'b0, product_wide[LOW_W-1:0]};
      sum_high_q <= high_base + product_wide[SKS_W-1:LOW_W] + HIGH_W'(high_carry);
    end
  end

  assign pe_corr_sum = {sum_high_q + HIGH_W'(carry_q), sum_low_q};

endmodule
