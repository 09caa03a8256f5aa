// Window energy N x S2 - S1^2 over six stages, left-justified with its leading-zero count
//
// The sums are registered first. The square and N x S2 go into two carry-save trees, split at
// multiplier bit 7, whose four rows are reduced to two in the next stage and summed in the two
// after that. The leading zeros are counted as the sum comes out, and the last stage shifts into
// as many copies of the mantissa as the unit has readers.
module pst_norm_energy
  import pst_pkg::SUM_W, pst_pkg::SQUARE_SUM_W, pst_pkg::ENERGY_W;
#(
    parameter int unsigned WINDOW_SIZE = pst_pkg::WINDOW_SIZE,
    parameter int unsigned COPIES = 1
) (
    input  logic                                        clk,
    input  logic        [             5:0]              norm_energy_enable,
    input  logic signed [       SUM_W-1:0]              norm_energy_sum,
    input  logic        [SQUARE_SUM_W-1:0]              norm_energy_square_sum,
    output logic        [      COPIES-1:0][ENERGY_W-1:0] energy_norm_mantissa_s6,
    output logic        [             5:0]              energy_norm_shift_s6,
    output logic                                        energy_norm_zero_s6
);

  localparam int unsigned SCALE_ROWS = $countones(WINDOW_SIZE);
  localparam int unsigned LOW_W = 7;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned HIGH_ROW_W = ENERGY_W - LOW_W;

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

  // The lane holds its own register of Ss for the numerator, and synthesis would join it with
  // these, so they are kept. Each copy then drives only the rows of its own tree.
  (* keep *)
  logic signed [       SUM_W-1:0]                 sum_s1;
  (* keep *)
  logic signed [       SUM_W-1:0]                 sum_inverted_s1;
  (* keep *)
  logic        [SQUARE_SUM_W-1:0]                 square_sum_s1;
  logic        [    SCALE_ROWS:0][  ENERGY_W-1:0] addend;
  logic        [             1:0][  ENERGY_W-1:0] low_row;
  logic        [             1:0][HIGH_ROW_W-1:0] high_row;
  logic        [             1:0][  ENERGY_W-1:0] low_row_s2;
  logic        [             1:0][HIGH_ROW_W-1:0] high_row_s2;
  logic        [             3:0][  ENERGY_W-1:0] part_row;
  logic        [    ENERGY_W-1:0]                 first_sum;
  logic        [    ENERGY_W-1:0]                 first_carry;
  logic        [             1:0][  ENERGY_W-1:0] energy_row;
  logic        [             1:0][  ENERGY_W-1:0] energy_row_s3;
  logic        [    ENERGY_W-1:0]                 energy;
  logic        [             5:0]                 count;
  logic        [    ENERGY_W-1:0]                 energy_s5;
  logic        [             5:0]                 count_s5;
  logic                                           zero_s5;

  // Stage 1: sums
  // S1 is kept a second time, inverted, for the multiplicand, so that each copy drives fewer rows.
  always_ff @(posedge clk) begin
    if (norm_energy_enable[0]) begin
      sum_s1          <= norm_energy_sum;
      sum_inverted_s1 <= ~norm_energy_sum;
      square_sum_s1   <= norm_energy_square_sum;
    end
  end

  // Stage 2: (~S1) x S1 + S1 + N x S2, with ~S1 x S1 = -S1^2 - S1, in two trees
  // The low tree takes multiplier bits 6:0 and the addends, the high tree the signed bits 18:7.
  // Each tree has 13 rows, so both are five levels of 3:2 adders deep.
  assign addend[0] = ENERGY_W'(sum_s1);

  for (genvar row = 0; row < SCALE_ROWS; row++) begin : g_scale
    assign addend[row+1] = ENERGY_W'(square_sum_s1) << size_bit(WINDOW_SIZE, row);
  end

  pst_product #(
      .WIDTH         (ENERGY_W),
      .MULTIPLIER_W  (LOW_W),
      .MULTIPLICAND_W(SUM_W),
      .ADDENDS       (SCALE_ROWS + 1)
  ) u_low_product (
      .product_multiplicand(ENERGY_W'(sum_inverted_s1)),
      .product_multiplier  (sum_s1[LOW_W-1:0]),
      .product_addend      (addend),
      .product_rows        (low_row)
  );

  pst_product #(
      .WIDTH            (HIGH_ROW_W),
      .MULTIPLIER_W     (HIGH_W),
      .MULTIPLIER_SIGNED(1'b1),
      .MULTIPLICAND_W   (SUM_W)
  ) u_high_product (
      .product_multiplicand(HIGH_ROW_W'(sum_inverted_s1)),
      .product_multiplier  (sum_s1[SUM_W-1:LOW_W]),
      .product_addend      ('0),
      .product_rows        (high_row)
  );

  always_ff @(posedge clk) begin
    if (norm_energy_enable[1]) begin
      low_row_s2  <= low_row;
      high_row_s2 <= high_row;
    end
  end

  // Stage 3: four rows to two, the high rows moved up to their place
  assign part_row[0] = low_row_s2[0];
  assign part_row[1] = low_row_s2[1];
  assign part_row[2] = {high_row_s2[0], LOW_W'(0)};
  assign part_row[3] = {high_row_s2[1], LOW_W'(0)};

  // Two levels of 3:2 adders
  assign first_sum = part_row[0] ^ part_row[1] ^ part_row[2];
  assign first_carry = ENERGY_W'({(part_row[0] & part_row[1]) | (part_row[0] & part_row[2])
      | (part_row[1] & part_row[2]), 1'b0});
  assign energy_row[0] = first_sum ^ first_carry ^ part_row[3];
  assign energy_row[1] = ENERGY_W'({(first_sum & first_carry) | (first_sum & part_row[3])
      | (first_carry & part_row[3]), 1'b0});

  always_ff @(posedge clk) begin
    if (norm_energy_enable[2]) begin
      energy_row_s3 <= energy_row;
    end
  end

  // Stages 4 and 5: the sum, modulo 2^36 because the energy is never negative
  pst_norm_sum #(
      .WIDTH(ENERGY_W)
  ) u_sum (
      .clk            (clk),
      .norm_sum_enable(norm_energy_enable[3]),
      .norm_sum_rows  (energy_row_s3),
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
    if (norm_energy_enable[4]) begin
      energy_s5 <= energy;
      count_s5  <= count;
      zero_s5   <= energy == '0;
    end
  end

  // Stage 6: left-justified
  // Each reader has its own copy of the mantissa, because every bit of it reaches a row of the
  // reader's energy product.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    logic [ENERGY_W-1:0] mantissa_s6;

    always_ff @(posedge clk) begin
      if (norm_energy_enable[5]) begin
        mantissa_s6 <= energy_s5 << count_s5;
      end
    end

    assign energy_norm_mantissa_s6[copy] = mantissa_s6;
  end

  always_ff @(posedge clk) begin
    if (norm_energy_enable[5]) begin
      energy_norm_shift_s6 <= count_s5;
      energy_norm_zero_s6  <= zero_s5;
    end
  end

endmodule
