// Window energy N x S2 - S1^2 over five stages, left-justified with its leading-zero count
//
// The sums are registered first. The square and N x S2 then go into one carry-save tree, whose two
// rows are summed in the next two stages. The leading zeros are counted as the sum comes out, and
// the last stage shifts.
module pst_norm_energy
  import pst_pkg::SUM_W, pst_pkg::SQUARE_SUM_W, pst_pkg::ENERGY_W;
#(
    parameter int unsigned WINDOW_SIZE = pst_pkg::WINDOW_SIZE
) (
    input  logic                           clk,
    input  logic        [             4:0] norm_energy_enable,
    input  logic signed [       SUM_W-1:0] norm_energy_sum,
    input  logic        [SQUARE_SUM_W-1:0] norm_energy_square_sum,
    output logic        [    ENERGY_W-1:0] energy_norm_mantissa_s5,
    output logic        [             5:0] energy_norm_shift_s5,
    output logic                           energy_norm_zero_s5
);

  localparam int unsigned SCALE_ROWS = $countones(WINDOW_SIZE);

  // Position of the set bit of some rank in a constant
  function automatic int unsigned size_bit(input int unsigned value, input int unsigned rank);
    int unsigned seen;
    seen = 0;
    for (int unsigned position = 0; position < 32; position++) begin
      if (value[position]) begin
        if (seen == rank) return position;
        seen++;
      end
    end
    return 0;
  endfunction

  logic signed [       SUM_W-1:0]               sum_s1;
  logic signed [       SUM_W-1:0]               sum_inverted_s1;
  logic        [SQUARE_SUM_W-1:0]               square_sum_s1;
  logic        [    SCALE_ROWS:0][ENERGY_W-1:0] addend;
  logic        [             1:0][ENERGY_W-1:0] square_row;
  logic        [             1:0][ENERGY_W-1:0] energy_row_s2;
  logic        [    ENERGY_W-1:0]               energy;
  logic        [             5:0]               count;
  logic        [    ENERGY_W-1:0]               energy_s4;
  logic        [             5:0]               count_s4;
  logic                                         zero_s4;

  // Stage 1: sums
  // S1 is kept a second time, inverted, for the multiplicand, so that each copy drives fewer rows.
  always_ff @(posedge clk) begin
    if (norm_energy_enable[0]) begin
      sum_s1          <= norm_energy_sum;
      sum_inverted_s1 <= ~norm_energy_sum;
      square_sum_s1   <= norm_energy_square_sum;
    end
  end

  // Stage 2: (~S1) x S1 + S1 + N x S2, with ~S1 x S1 = -S1^2 - S1
  assign addend[0] = ENERGY_W'(sum_s1);

  for (genvar row = 0; row < SCALE_ROWS; row++) begin : g_scale
    assign addend[row+1] = ENERGY_W'(square_sum_s1) << size_bit(WINDOW_SIZE, row);
  end

  pst_product #(
      .WIDTH            (ENERGY_W),
      .MULTIPLIER_W     (SUM_W),
      .MULTIPLIER_SIGNED(1'b1),
      .MULTIPLICAND_W   (SUM_W),
      .ADDENDS          (SCALE_ROWS + 1)
  ) u_product (
      .product_multiplicand(ENERGY_W'(sum_inverted_s1)),
      .product_multiplier  (sum_s1),
      .product_addend      (addend),
      .product_rows        (square_row)
  );

  always_ff @(posedge clk) begin
    if (norm_energy_enable[1]) begin
      energy_row_s2 <= square_row;
    end
  end

  // Stages 3 and 4: the sum, modulo 2^36 because the energy is never negative
  pst_norm_sum #(
      .WIDTH(ENERGY_W)
  ) u_sum (
      .clk            (clk),
      .norm_sum_enable(norm_energy_enable[2]),
      .norm_sum_rows  (energy_row_s2),
      .sum_norm_value (energy)
  );

  pst_norm_normalize #(
      .WIDTH  (ENERGY_W),
      .COUNT_W(6)
  ) u_normalize (
      .lane_normalize_value(energy),
      .normalize_lane_count(count)
  );

  always_ff @(posedge clk) begin
    if (norm_energy_enable[3]) begin
      energy_s4 <= energy;
      count_s4  <= count;
      zero_s4   <= energy == '0;
    end
  end

  // Stage 5: left-justified
  always_ff @(posedge clk) begin
    if (norm_energy_enable[4]) begin
      energy_norm_mantissa_s5 <= energy_s4 << count_s4;
      energy_norm_shift_s5    <= count_s4;
      energy_norm_zero_s5     <= zero_s4;
    end
  end

endmodule
