// Window energy N x S2 - S1^2 over three stages, left-justified with its leading-zero count
module pst_norm_energy
  import pst_pkg::SUM_W, pst_pkg::SQUARE_SUM_W, pst_pkg::ENERGY_W;
#(
    parameter int unsigned WINDOW_SIZE = pst_pkg::WINDOW_SIZE
) (
    input  logic                           clk,
    input  logic        [             2:0] norm_energy_enable,
    input  logic signed [       SUM_W-1:0] norm_energy_sum,
    input  logic        [SQUARE_SUM_W-1:0] norm_energy_square_sum,
    output logic        [    ENERGY_W-1:0] energy_norm_mantissa_s3,
    output logic        [             5:0] energy_norm_shift_s3,
    output logic                           energy_norm_zero_s3
);

  localparam int unsigned HIGH_W = SUM_W - 16;

  logic        [        15:0] sum_low;
  logic signed [  HIGH_W-1:0] sum_high;
  logic        [        31:0] square_low_low_s1;
  logic signed [ HIGH_W+16:0] square_low_high_s1;
  logic signed [2*HIGH_W-1:0] square_high_high_s1;
  logic        [ENERGY_W-1:0] square_sum_scaled_s1;
  logic        [ENERGY_W-1:0] energy_s2;
  logic        [ENERGY_W-1:0] mantissa;
  logic        [         5:0] shift;

  assign sum_low  = norm_energy_sum[15:0];
  assign sum_high = norm_energy_sum[SUM_W-1:16];

  // Square split into 16-bit partial products
  always_ff @(posedge clk) begin
    if (norm_energy_enable[0]) begin
      square_low_low_s1    <= 32'(sum_low) * 32'(sum_low);
      square_low_high_s1   <= (HIGH_W + 17)'($signed({1'b0, sum_low})) * (HIGH_W + 17)'(sum_high);
      square_high_high_s1  <= (2 * HIGH_W)'(sum_high) * (2 * HIGH_W)'(sum_high);
      square_sum_scaled_s1 <= ENERGY_W'(norm_energy_square_sum) * ENERGY_W'(WINDOW_SIZE);
    end
  end

  // Sum of the partial products, modulo 2^36 because the energy is never negative
  always_ff @(posedge clk) begin
    if (norm_energy_enable[1]) begin
      energy_s2 <= square_sum_scaled_s1 - ENERGY_W'({square_high_high_s1, square_low_low_s1})
                   - (ENERGY_W'(square_low_high_s1) << 17);
    end
  end

  pst_norm_normalize #(
      .WIDTH  (ENERGY_W),
      .COUNT_W(6)
  ) u_normalize (
      .lane_normalize_value(energy_s2),
      .normalize_lane_value(mantissa),
      .normalize_lane_count(shift)
  );

  always_ff @(posedge clk) begin
    if (norm_energy_enable[2]) begin
      energy_norm_mantissa_s3 <= mantissa;
      energy_norm_shift_s3    <= shift;
      energy_norm_zero_s3     <= energy_s2 == '0;
    end
  end

endmodule
