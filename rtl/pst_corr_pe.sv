// Correlator processing element: two-stage 12 x 12 signed multiply and the Sks accumulator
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

  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned PARTIAL_W = SAMPLE_W + HALF_W;

  logic signed [HALF_W-1:0] seg_high;
  logic signed [HALF_W:0] seg_low;
  logic signed [PARTIAL_W-1:0] high_s1;
  logic signed [PARTIAL_W-1:0] low_s1;
  logic signed [PRODUCT_W-1:0] product_s2;
  logic signed [SKS_W-1:0] sum_base;
  logic signed [SKS_W-1:0] sum_q;

  // Partial products over the signed high and unsigned low half of the segment sample
  assign seg_high = corr_pe_seg_sample[SAMPLE_W-1:HALF_W];
  assign seg_low  = {1'b0, corr_pe_seg_sample[HALF_W-1:0]};

  always_ff @(posedge clk) begin
    if (corr_pe_valid_s0) begin
      high_s1 <= corr_pe_kern_sample * seg_high;
      low_s1  <= corr_pe_kern_sample * seg_low;
    end
  end

  always_ff @(posedge clk) begin
    if (corr_pe_valid_s1) begin
      product_s2 <= {high_s1, {HALF_W{1'b0}}} + PRODUCT_W'(low_s1);
    end
  end

  // Accumulator
  assign sum_base = corr_pe_restart_s2 ? '0 : sum_q;

  always_ff @(posedge clk) begin
    if (corr_pe_valid_s2) begin
      sum_q <= sum_base + SKS_W'(product_s2);
    end
  end

  assign pe_corr_sum = sum_q;

endmodule
