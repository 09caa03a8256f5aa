// NCC lane: exact num and Es, then num / sqrt(Ek x Es) as a Q2.20 lane value
//
// We left-justify Ek and Es before multiplying them, which leaves their 72-bit product at most one
// bit away from the even normalization. A table seed and one Newton step give the inverse square
// root, which then scales the left-justified numerator. Products wider than 16 x 16 are split into
// partial products that the next stage sums, and a candidate leaves 16 cycles after it entered.
module pst_norm_lane
  import pst_pkg::SKS_W, pst_pkg::SUM_W, pst_pkg::SQUARE_SUM_W, pst_pkg::NUM_W, pst_pkg::ENERGY_W,
      pst_pkg::LANE_W, pst_pkg::LANE_FRAC, pst_pkg::RSQRT_W, pst_pkg::RSQRT_INDEX_W;
#(
    parameter int unsigned WINDOW_SIZE = pst_pkg::WINDOW_SIZE
) (
    input  logic                           clk,
    input  logic        [            15:0] norm_lane_enable,
    input  logic signed [       SKS_W-1:0] norm_lane_sks,
    input  logic signed [       SUM_W-1:0] norm_lane_ss,
    input  logic        [SQUARE_SUM_W-1:0] norm_lane_sss,
    input  logic signed [       SUM_W-1:0] norm_lane_sk,
    input  logic        [    ENERGY_W-1:0] norm_lane_ek_mantissa_s3,
    input  logic        [             5:0] norm_lane_ek_shift_s3,
    input  logic                           norm_lane_ek_zero_s3,
    output logic signed [      LANE_W-1:0] lane_norm_value_s16,
    output logic                           lane_norm_es_zero_s16
);

  localparam int unsigned HIGH_W = SUM_W - 16;
  localparam int unsigned ENERGY_TOP_W = ENERGY_W - 32;
  localparam int unsigned MAGNITUDE_W = NUM_W - 1;
  localparam int unsigned ENERGY_PRODUCT_W = 2 * ENERGY_W;
  localparam int unsigned SPLIT = 39;
  localparam int unsigned SEED_W = RSQRT_W - 1;
  localparam int unsigned TRIPLE_W = RSQRT_W + 2;
  localparam int unsigned RECIPROCAL_W = 33;
  localparam int unsigned SCALE_W = 24;
  localparam int unsigned QUOTIENT_W = LANE_W;
  localparam logic [RSQRT_INDEX_W-1:0] TABLE_BASE = RSQRT_INDEX_W'(1) << (RSQRT_INDEX_W - 2);
  localparam logic [QUOTIENT_W-1:0] QUOTIENT_LIMIT = QUOTIENT_W'(1) << (LANE_FRAC + 1);

  typedef struct packed {
    logic [ENERGY_PRODUCT_W-1:0] total;
    logic [ENERGY_PRODUCT_W-1:0] carry;
  } csa_t;

  // Carry-save adder on 72-bit rows
  function automatic csa_t csa(input logic [ENERGY_PRODUCT_W-1:0] a,
                               input logic [ENERGY_PRODUCT_W-1:0] b,
                               input logic [ENERGY_PRODUCT_W-1:0] c);
    csa_t result;
    result.total = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Ride-along fields, indexed by stage
  logic                       negative_s         [3:15];
  logic                       zero_s             [4:15];
  logic                       es_zero_s          [4:15];
  logic        [ SCALE_W-1:0] numerator_s        [4:13];
  logic        [         5:0] numerator_shift_s  [ 4:6];
  logic        [         6:0] energy_shift_s     [ 4:6];
  logic        [        31:0] scaled_s           [ 6:9];
  logic        [         5:0] shift_s            [7:15];
  logic        [  SEED_W-1:0] seed_low_s         [8:11];
  logic        [TRIPLE_W-1:0] seed_triple_s      [8:11];
  logic        [        31:0] scaled_seed_s      [ 8:9] [2];

  // Stage 1: partial products of Sk x Ss, and N x Sks
  logic        [        15:0] sk_low;
  logic signed [  HIGH_W-1:0] sk_high;
  logic        [        15:0] ss_low;
  logic signed [  HIGH_W-1:0] ss_high;
  logic        [        31:0] cross_low_low_s1;
  logic signed [ HIGH_W+16:0] cross_low_high_s1;
  logic signed [ HIGH_W+16:0] cross_high_low_s1;
  logic signed [2*HIGH_W-1:0] cross_high_high_s1;
  logic signed [   NUM_W-1:0] sks_scaled_s1;

  assign sk_low  = norm_lane_sk[15:0];
  assign sk_high = norm_lane_sk[SUM_W-1:16];
  assign ss_low  = norm_lane_ss[15:0];
  assign ss_high = norm_lane_ss[SUM_W-1:16];

  always_ff @(posedge clk) begin
    if (norm_lane_enable[0]) begin
      cross_low_low_s1   <= 32'(sk_low) * 32'(ss_low);
      cross_low_high_s1  <= (HIGH_W + 17)'($signed({1'b0, sk_low})) * (HIGH_W + 17)'(ss_high);
      cross_high_low_s1  <= (HIGH_W + 17)'(sk_high) * (HIGH_W + 17)'($signed({1'b0, ss_low}));
      cross_high_high_s1 <= (2 * HIGH_W)'(sk_high) * (2 * HIGH_W)'(ss_high);
      sks_scaled_s1      <= NUM_W'(norm_lane_sks) * $signed(NUM_W'(WINDOW_SIZE));
    end
  end

  // Stage 2: num
  logic signed [NUM_W-1:0] num_s2;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[1]) begin
      num_s2 <= sks_scaled_s1 - $signed({cross_high_high_s1, cross_low_low_s1}) -
          ((NUM_W'(cross_low_high_s1) + NUM_W'(cross_high_low_s1)) <<< 16);
    end
  end

  // Stages 1 to 3: Es, left-justified
  logic [ENERGY_W-1:0] es_mantissa_s3;
  logic [         5:0] es_shift_s3;
  logic                es_zero_s3;

  pst_norm_energy #(
      .WINDOW_SIZE(WINDOW_SIZE)
  ) u_energy (
      .clk                    (clk),
      .norm_energy_enable     (norm_lane_enable[2:0]),
      .norm_energy_sum        (norm_lane_ss),
      .norm_energy_square_sum (norm_lane_sss),
      .energy_norm_mantissa_s3(es_mantissa_s3),
      .energy_norm_shift_s3   (es_shift_s3),
      .energy_norm_zero_s3    (es_zero_s3)
  );

  // Stage 3: magnitude and sign of num
  logic [MAGNITUDE_W-1:0] magnitude_s3;
  logic                   negative_s3;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[2]) begin
      magnitude_s3 <= MAGNITUDE_W'(num_s2[NUM_W-1] ? -num_s2 : num_s2);
      negative_s3  <= num_s2[NUM_W-1];
    end
  end

  // Stage 4: partial products of Ek x Es, numerator left-justified
  // The bits below a24 are dropped, as the numerator step defines
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAGNITUDE_W-1:0] magnitude_justified;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            5:0] magnitude_shift;
  logic [           15:0] ek_chunk            [3];
  logic [           15:0] es_chunk            [3];
  logic [           31:0] energy_partial_s4   [3] [3];
  logic [    SCALE_W-1:0] numerator_s4;
  logic [            5:0] numerator_shift_s4;
  logic [            6:0] energy_shift_s4;
  logic                   zero_s4;
  logic                   es_zero_s4;

  pst_norm_normalize #(
      .WIDTH  (MAGNITUDE_W),
      .COUNT_W(6)
  ) u_normalize (
      .lane_normalize_value(magnitude_s3),
      .normalize_lane_value(magnitude_justified),
      .normalize_lane_count(magnitude_shift)
  );

  assign ek_chunk[0] = norm_lane_ek_mantissa_s3[15:0];
  assign ek_chunk[1] = norm_lane_ek_mantissa_s3[31:16];
  assign ek_chunk[2] = 16'(norm_lane_ek_mantissa_s3[ENERGY_W-1:32]);
  assign es_chunk[0] = es_mantissa_s3[15:0];
  assign es_chunk[1] = es_mantissa_s3[31:16];
  assign es_chunk[2] = 16'(es_mantissa_s3[ENERGY_W-1:32]);

  always_ff @(posedge clk) begin
    if (norm_lane_enable[3]) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          energy_partial_s4[i][j] <= 32'(ek_chunk[i]) * 32'(es_chunk[j]);
        end
      end
      numerator_s4       <= magnitude_justified[MAGNITUDE_W-1-:SCALE_W];
      numerator_shift_s4 <= magnitude_shift;
      energy_shift_s4    <= 7'(norm_lane_ek_shift_s3) + 7'(es_shift_s3);
      zero_s4            <= norm_lane_ek_zero_s3 || es_zero_s3 || magnitude_s3 == '0;
      es_zero_s4         <= es_zero_s3;
    end
  end

  // Stage 5: product rows reduced to two, low bits added for their carry
  logic [      ENERGY_PRODUCT_W-1:0] product_row         [5];
  csa_t                              product_level       [3];
  logic [                   SPLIT:0] product_low;
  logic [ENERGY_PRODUCT_W-SPLIT-1:0] product_sum_s5;
  logic [ENERGY_PRODUCT_W-SPLIT-1:0] product_carry_s5;
  logic                              product_carry_in_s5;

  assign product_row[0] = {
    energy_partial_s4[2][2][2*ENERGY_TOP_W-1:0], energy_partial_s4[1][1], energy_partial_s4[0][0]
  };
  assign product_row[1] = ENERGY_PRODUCT_W'({
    energy_partial_s4[1][2][ENERGY_TOP_W+15:0], energy_partial_s4[0][1], 16'b0
  });
  assign product_row[2] = ENERGY_PRODUCT_W'({
    energy_partial_s4[2][1][ENERGY_TOP_W+15:0], energy_partial_s4[1][0], 16'b0
  });
  assign product_row[3] = ENERGY_PRODUCT_W'({energy_partial_s4[0][2][ENERGY_TOP_W+15:0], 32'b0});
  assign product_row[4] = ENERGY_PRODUCT_W'({energy_partial_s4[2][0][ENERGY_TOP_W+15:0], 32'b0});

  assign product_level[0] = csa(product_row[0], product_row[1], product_row[2]);
  assign product_level[1] = csa(product_level[0].total, product_level[0].carry, product_row[3]);
  assign product_level[2] = csa(product_level[1].total, product_level[1].carry, product_row[4]);
  assign product_low = (SPLIT + 1)'(product_level[2].total[SPLIT-1:0])
                       + (SPLIT + 1)'(product_level[2].carry[SPLIT-1:0]);

  always_ff @(posedge clk) begin
    if (norm_lane_enable[4]) begin
      product_sum_s5      <= product_level[2].total[ENERGY_PRODUCT_W-1:SPLIT];
      product_carry_s5    <= product_level[2].carry[ENERGY_PRODUCT_W-1:SPLIT];
      product_carry_in_s5 <= product_low[SPLIT];
    end
  end

  // Stage 6: top of the product, moved by one bit onto the even normalization
  logic [ENERGY_PRODUCT_W-SPLIT-1:0] product_high;
  logic [                      31:0] scaled_s6;
  logic                              product_top_s6;

  assign product_high = product_sum_s5 + product_carry_s5
                        + (ENERGY_PRODUCT_W - SPLIT)'(product_carry_in_s5);

  always_ff @(posedge clk) begin
    if (norm_lane_enable[5]) begin
      if (!energy_shift_s[5][0]) begin
        scaled_s6 <= product_high[ENERGY_PRODUCT_W-SPLIT-1:1];
      end else if (product_high[ENERGY_PRODUCT_W-SPLIT-1]) begin
        scaled_s6 <= {1'b0, product_high[ENERGY_PRODUCT_W-SPLIT-1:2]};
      end else begin
        scaled_s6 <= product_high[31:0];
      end
      product_top_s6 <= product_high[ENERGY_PRODUCT_W-SPLIT-1];
    end
  end

  // Stage 7: table seed and the final shift count
  logic [RSQRT_INDEX_W-1:0] table_index;
  logic [      RSQRT_W-1:0] table_entry;
  logic [              6:0] energy_half;
  logic [      RSQRT_W-1:0] seed_s7;
  logic [              5:0] shift_s7;

  assign table_index = scaled_s6[31-:RSQRT_INDEX_W] - TABLE_BASE;
  assign energy_half = (energy_shift_s[6] + 7'(!product_top_s6)) >> 1;

  pst_rsqrt_table u_table (
      .lane_table_index(table_index),
      .table_lane_entry(table_entry)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[6]) begin
      seed_s7  <= table_entry;
      shift_s7 <= 6'(7'(numerator_shift_s[6]) - energy_half - 7'd1);
    end
  end

  // Stage 8: seed squared and u x seed, with seed = 2^16 + r
  logic [  SEED_W-1:0] seed_low;
  logic [        31:0] seed_square_s8;
  logic [        31:0] scaled_seed_s8 [2];
  logic [TRIPLE_W-1:0] seed_triple_s8;

  assign seed_low = seed_s7[SEED_W-1:0];

  always_ff @(posedge clk) begin
    if (norm_lane_enable[7]) begin
      seed_square_s8    <= 32'(seed_low) * 32'(seed_low);
      scaled_seed_s8[0] <= 32'(scaled_s[7][15:0]) * 32'(seed_low);
      scaled_seed_s8[1] <= 32'(scaled_s[7][31:16]) * 32'(seed_low);
      seed_triple_s8    <= TRIPLE_W'(seed_s7) * TRIPLE_W'(3);
    end
  end

  // Stage 9: u x r^2
  logic [31:0] scaled_square_s9[2][2];

  always_ff @(posedge clk) begin
    if (norm_lane_enable[8]) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          scaled_square_s9[i][j] <= 32'(scaled_s[8][16*i+:16]) * 32'(seed_square_s8[16*j+:16]);
        end
      end
    end
  end

  // Stage 10: u x seed^2 reduced to two rows, low 32 bits added for their carry
  logic [ENERGY_PRODUCT_W-1:0] newton_row          [6];
  csa_t                        newton_level        [4];
  // Only the carry out of the low bits is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [                32:0] newton_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    RECIPROCAL_W-1:0] newton_sum_s10;
  logic [    RECIPROCAL_W-1:0] newton_carry_s10;
  logic                        newton_carry_in_s10;

  assign newton_row[0] = ENERGY_PRODUCT_W'({scaled_s[9], scaled_square_s9[0][0]});
  assign newton_row[1] = ENERGY_PRODUCT_W'({scaled_square_s9[1][1], 32'b0});
  assign newton_row[2] = ENERGY_PRODUCT_W'({scaled_square_s9[0][1], 16'b0});
  assign newton_row[3] = ENERGY_PRODUCT_W'({scaled_square_s9[1][0], 16'b0});
  assign newton_row[4] = ENERGY_PRODUCT_W'({scaled_seed_s[9][0], 17'b0});
  assign newton_row[5] = ENERGY_PRODUCT_W'({scaled_seed_s[9][1], 33'b0});

  assign newton_level[0] = csa(newton_row[0], newton_row[1], newton_row[2]);
  assign newton_level[1] = csa(newton_row[3], newton_row[4], newton_row[5]);
  assign newton_level[2] = csa(newton_level[0].total, newton_level[0].carry, newton_level[1].total);
  assign newton_level[3] = csa(newton_level[2].total, newton_level[2].carry, newton_level[1].carry);
  assign newton_low = 33'(newton_level[3].total[31:0]) + 33'(newton_level[3].carry[31:0]);

  always_ff @(posedge clk) begin
    if (norm_lane_enable[9]) begin
      newton_sum_s10      <= newton_level[3].total[32+:RECIPROCAL_W];
      newton_carry_s10    <= newton_level[3].carry[32+:RECIPROCAL_W];
      newton_carry_in_s10 <= newton_low[32];
    end
  end

  // Stage 11: t = (u x seed^2) >> 32
  logic [RECIPROCAL_W-1:0] t_s11;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[10]) begin
      t_s11 <= newton_sum_s10 + newton_carry_s10 + RECIPROCAL_W'(newton_carry_in_s10);
    end
  end

  // Stage 12: t x r, and 3 x seed x 2^16 - t
  logic [         31:0] correction_s12     [2];
  logic [   SEED_W-1:0] correction_top_s12;
  logic [TRIPLE_W+15:0] difference_s12;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[11]) begin
      correction_s12[0]  <= 32'(t_s11[15:0]) * 32'(seed_low_s[11]);
      correction_s12[1]  <= 32'(t_s11[31:16]) * 32'(seed_low_s[11]);
      correction_top_s12 <= t_s11[32] ? seed_low_s[11] : '0;
      difference_s12     <= {seed_triple_s[11], 16'b0} - (TRIPLE_W + 16)'(t_s11);
    end
  end

  // Stage 13: y1 >> 7 = (seed x (3 x 2^32 - t)) >> 26
  // The shift by 26 drops the low bits, and the product is below 2^50
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRIPLE_W+31:0] newton_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  SCALE_W-1:0] root_s13;

  assign newton_product = {difference_s12, 16'b0}
                          - (TRIPLE_W + 32)'({correction_top_s12, correction_s12[0]})
                          - (TRIPLE_W + 32)'({correction_s12[1], 16'b0});

  always_ff @(posedge clk) begin
    if (norm_lane_enable[12]) begin
      root_s13 <= newton_product[26+:SCALE_W];
    end
  end

  // Stage 14: partial products of numerator x root
  logic [31:0] scale_partial_s14[2][2];

  always_ff @(posedge clk) begin
    if (norm_lane_enable[13]) begin
      scale_partial_s14[0][0] <= 32'(numerator_s[13][15:0]) * 32'(root_s13[15:0]);
      scale_partial_s14[0][1] <= 32'(numerator_s[13][15:0]) * 32'(root_s13[SCALE_W-1:16]);
      scale_partial_s14[1][0] <= 32'(numerator_s[13][SCALE_W-1:16]) * 32'(root_s13[15:0]);
      scale_partial_s14[1][1] <= 32'(numerator_s[13][SCALE_W-1:16]) * 32'(root_s13[SCALE_W-1:16]);
    end
  end

  // Stage 15: p, of which only bits 47:26 can survive the final shift
  // Bits below 26 cannot reach the result, because the shift s - 1 is at least 26
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ 2*SCALE_W-1:0] scale_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUOTIENT_W-1:0] scale_s15;

  assign scale_product = {
    scale_partial_s14[1][1][2*(SCALE_W-16)-1:0], scale_partial_s14[0][0]
  } + (2 * SCALE_W)'({scale_partial_s14[0][1][SCALE_W-1:0], 16'b0})
    + (2 * SCALE_W)'({scale_partial_s14[1][0][SCALE_W-1:0], 16'b0});

  always_ff @(posedge clk) begin
    if (norm_lane_enable[14]) begin
      scale_s15 <= scale_product[2*SCALE_W-1-:QUOTIENT_W];
    end
  end

  // Stage 16: round half up on the magnitude, limit to 1.0, apply the sign
  logic [QUOTIENT_W-1:0] quotient;
  logic [QUOTIENT_W-1:0] quotient_limited;
  logic signed [QUOTIENT_W:0] quotient_signed;
  // The rounded value lies in [-2^20, 2^20], so the top bit only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [QUOTIENT_W:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign quotient = scale_s15 >> shift_s[15];

  // The limit never engages, because one Newton step does not overshoot 1/sqrt and the
  // truncations add less than 2^-29. It stays because the lane value is defined with it.
  assign quotient_limited = quotient > QUOTIENT_LIMIT ? QUOTIENT_LIMIT : quotient;

  // For a negative num we halve ~q + 1 = -q, which is exactly -((q + 1) >> 1), and both signs
  // share one incrementer.
  assign quotient_signed = negative_s[15] ? ~{1'b0, quotient_limited} : {1'b0, quotient_limited};
  assign rounded = (quotient_signed + $signed((QUOTIENT_W + 1)'(1))) >>> 1;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[15]) begin
      lane_norm_value_s16   <= zero_s[15] ? '0 : LANE_W'(rounded);
      lane_norm_es_zero_s16 <= es_zero_s[15];
    end
  end

  // Ride-along registers
  assign negative_s[3]        = negative_s3;
  assign zero_s[4]            = zero_s4;
  assign es_zero_s[4]         = es_zero_s4;
  assign numerator_s[4]       = numerator_s4;
  assign numerator_shift_s[4] = numerator_shift_s4;
  assign energy_shift_s[4]    = energy_shift_s4;
  assign scaled_s[6]          = scaled_s6;
  assign shift_s[7]           = shift_s7;
  assign seed_triple_s[8]     = seed_triple_s8;
  assign scaled_seed_s[8]     = scaled_seed_s8;

  for (genvar stage = 4; stage <= 15; stage++) begin : g_sign
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        negative_s[stage] <= negative_s[stage-1];
      end
    end
  end

  for (genvar stage = 5; stage <= 15; stage++) begin : g_flags
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        zero_s[stage]    <= zero_s[stage-1];
        es_zero_s[stage] <= es_zero_s[stage-1];
      end
    end
  end

  for (genvar stage = 8; stage <= 15; stage++) begin : g_shift
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        shift_s[stage] <= shift_s[stage-1];
      end
    end
  end

  for (genvar stage = 5; stage <= 13; stage++) begin : g_numerator
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        numerator_s[stage] <= numerator_s[stage-1];
      end
    end
  end

  for (genvar stage = 5; stage <= 6; stage++) begin : g_shifts
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        numerator_shift_s[stage] <= numerator_shift_s[stage-1];
        energy_shift_s[stage]    <= energy_shift_s[stage-1];
      end
    end
  end

  for (genvar stage = 7; stage <= 9; stage++) begin : g_scaled
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        scaled_s[stage] <= scaled_s[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_lane_enable[7]) begin
      seed_low_s[8] <= seed_low;
    end
  end

  for (genvar stage = 9; stage <= 11; stage++) begin : g_seed
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        seed_low_s[stage]    <= seed_low_s[stage-1];
        seed_triple_s[stage] <= seed_triple_s[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_lane_enable[8]) begin
      scaled_seed_s[9] <= scaled_seed_s[8];
    end
  end

endmodule
