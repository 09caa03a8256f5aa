// NCC lane: exact num and Es, then num / sqrt(Ek x Es) as a Q2.20 lane value
//
// We left-justify Ek and Es before multiplying them, which leaves their 72-bit product at most one
// bit away from the even normalization. A table seed and one Newton step give the inverse square
// root, which then scales the left-justified numerator. Each product is reduced to two carry-save
// rows, pst_norm_sum adds the rows in chunks in the next stage, and the chunks are joined in the
// stage after that. The wide products (num, the energies and Ek x Es) are built as two trees whose
// four rows go down to two in a stage of their own, so a candidate leaves 26 cycles after it
// entered.
module pst_norm_lane
  import pst_pkg::SKS_W, pst_pkg::SUM_W, pst_pkg::SQUARE_SUM_W, pst_pkg::NUM_W, pst_pkg::ENERGY_W,
      pst_pkg::LANE_W, pst_pkg::LANE_FRAC, pst_pkg::RSQRT_W, pst_pkg::RSQRT_INDEX_W,
      pst_pkg::RSQRT_ENTRIES, pst_pkg::NORM_LATENCY;
#(
    parameter int unsigned WINDOW_SIZE = pst_pkg::WINDOW_SIZE
) (
    input  logic                           clk,
    input  logic        [NORM_LATENCY-1:0] norm_lane_enable,
    input  logic signed [       SKS_W-1:0] norm_lane_sks,
    input  logic signed [       SUM_W-1:0] norm_lane_ss,
    input  logic        [SQUARE_SUM_W-1:0] norm_lane_sss,
    input  logic signed [       SUM_W-1:0] norm_lane_sk,
    input  logic        [    ENERGY_W-1:0] norm_lane_ek_mantissa_s6,
    input  logic        [             5:0] norm_lane_ek_shift_s6,
    input  logic                           norm_lane_ek_zero_s6,
    output logic signed [      LANE_W-1:0] lane_norm_value_s26,
    output logic                           lane_norm_es_zero_s26
);

  localparam int unsigned STAGES = 26;
  localparam int unsigned MAGNITUDE_W = NUM_W - 1;
  localparam int unsigned ENERGY_PRODUCT_W = 2 * ENERGY_W;
  localparam int unsigned SPLIT = 39;
  localparam int unsigned NUM_LOW_W = 7;
  localparam int unsigned NUM_HIGH_ROW_W = NUM_W - NUM_LOW_W;
  localparam int unsigned ENERGY_HALF = ENERGY_W / 2;
  localparam int unsigned ENERGY_HALF_ROW_W = ENERGY_W + ENERGY_HALF;
  localparam int unsigned SEED_W = RSQRT_W - 1;
  localparam int unsigned TABLE_OFFSET_W = 7;
  localparam int unsigned TABLE_GROUPS = RSQRT_ENTRIES >> TABLE_OFFSET_W;
  localparam int unsigned TABLE_PARTS = 3;
  localparam int unsigned RECIPROCAL_W = 33;
  localparam int unsigned SCALE_W = 24;
  localparam int unsigned SQUARE_W = 2 * SEED_W;
  localparam int unsigned NEWTON_W = 32 + RECIPROCAL_W;
  localparam int unsigned SEED_ROW_W = 32 + SEED_W;
  localparam int unsigned CORRECTION_W = RSQRT_W + 34;
  localparam int unsigned QUOTIENT_W = LANE_W;
  localparam int unsigned SCALE_ROWS = $countones(WINDOW_SIZE);
  localparam logic [RSQRT_INDEX_W-1:0] TABLE_BASE = RSQRT_INDEX_W'(1) << (RSQRT_INDEX_W - 2);
  localparam logic [QUOTIENT_W-1:0] QUOTIENT_LIMIT = QUOTIENT_W'(1) << (LANE_FRAC + 1);

  // The stages below are fixed, so the shared latency must match them
  if (NORM_LATENCY != STAGES) begin : g_latency_mismatch
    $error("pst_norm_lane has %0d stages, NORM_LATENCY is %0d", STAGES, NORM_LATENCY);
  end

  // Lowest entry bit of each table part, with the entry width above the last part
  function automatic int unsigned table_part_bottom(input int unsigned part);
    case (part)
      0: return 0;
      1: return 2;
      2: return 9;
      default: return RSQRT_W;
    endcase
  endfunction

  // Position of the set bit of some rank in a constant
  function automatic int unsigned window_bit(input int unsigned value, input int unsigned rank);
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

  // Ride-along fields, indexed by stage
  logic                                      negative_s       [ 7:24];
  logic                                      zero_s           [ 7:25];
  logic                                      es_zero_s        [ 6:25];
  logic        [SCALE_W-1:0]                 numerator_s      [ 8:22];
  logic        [        5:0]                 numerator_shift_s[ 7:10];
  logic        [        6:0]                 energy_shift_s   [ 7:10];
  logic        [       31:0]                 scaled_s         [10:15];
  logic        [        5:0]                 shift_s          [11:24];
  logic        [RSQRT_W-1:0]                 seed_s           [12:19];
  logic        [        1:0][SEED_ROW_W-1:0] seed_row_s       [13:15];

  // Stage 1: the drain beat's sums
  // Each bit of Ss feeds some hundred gates, so the sums are registered here before any logic.
  // The energy unit registers Ss and Sk as well, and the other lanes Sk, so these registers are
  // kept apart from those, or synthesis would join them into one with every row as its load.
  (* keep *)
  logic signed [  SKS_W-1:0]                 sks_s1;
  (* keep *)
  logic signed [  SUM_W-1:0]                 ss_s1;
  (* keep *)
  logic signed [  SUM_W-1:0]                 sk_inverted_s1;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[0]) begin
      sks_s1         <= norm_lane_sks;
      ss_s1          <= norm_lane_ss;
      sk_inverted_s1 <= ~norm_lane_sk;
    end
  end

  // Stage 2: num = (~Sk) x Ss + Ss + N x Sks in two trees, with ~Sk x Ss = -Sk x Ss - Ss
  // The low tree takes multiplier bits 6:0 and the addends, the high tree the signed bits 18:7,
  // so each has 13 rows.
  logic [SCALE_ROWS:0][        NUM_W-1:0] num_addend;
  logic [         1:0][        NUM_W-1:0] num_low_row;
  logic [         1:0][NUM_HIGH_ROW_W-1:0] num_high_row;
  logic [         1:0][        NUM_W-1:0] num_low_row_s2;
  logic [         1:0][NUM_HIGH_ROW_W-1:0] num_high_row_s2;

  assign num_addend[0] = NUM_W'(ss_s1);

  for (genvar row = 0; row < SCALE_ROWS; row++) begin : g_num_scale
    assign num_addend[row+1] = NUM_W'(sks_s1) << window_bit(WINDOW_SIZE, row);
  end

  pst_product #(
      .WIDTH         (NUM_W),
      .MULTIPLIER_W  (NUM_LOW_W),
      .MULTIPLICAND_W(SUM_W),
      .ADDENDS       (SCALE_ROWS + 1)
  ) u_num_low_product (
      .product_multiplicand(NUM_W'(sk_inverted_s1)),
      .product_multiplier  (ss_s1[NUM_LOW_W-1:0]),
      .product_addend      (num_addend),
      .product_rows        (num_low_row)
  );

  pst_product #(
      .WIDTH            (NUM_HIGH_ROW_W),
      .MULTIPLIER_W     (SUM_W - NUM_LOW_W),
      .MULTIPLIER_SIGNED(1'b1),
      .MULTIPLICAND_W   (SUM_W)
  ) u_num_high_product (
      .product_multiplicand(NUM_HIGH_ROW_W'(sk_inverted_s1)),
      .product_multiplier  (ss_s1[SUM_W-1:NUM_LOW_W]),
      .product_addend      ('0),
      .product_rows        (num_high_row)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[1]) begin
      num_low_row_s2  <= num_low_row;
      num_high_row_s2 <= num_high_row;
    end
  end

  // Stage 3: the four rows of num to two
  // Only the rows' low NUM_W bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][ENERGY_PRODUCT_W-1:0] num_wide_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][NUM_W-1:0] num_row;
  logic [1:0][NUM_W-1:0] num_row_s3;

  assign num_wide_row = compress(
      ENERGY_PRODUCT_W'(num_low_row_s2[0]),
      ENERGY_PRODUCT_W'(num_low_row_s2[1]),
      ENERGY_PRODUCT_W'({num_high_row_s2[0], NUM_LOW_W'(0)}),
      ENERGY_PRODUCT_W'({num_high_row_s2[1], NUM_LOW_W'(0)})
  );
  assign num_row[0] = num_wide_row[0][NUM_W-1:0];
  assign num_row[1] = num_wide_row[1][NUM_W-1:0];

  always_ff @(posedge clk) begin
    if (norm_lane_enable[2]) begin
      num_row_s3 <= num_row;
    end
  end

  // Stages 4 and 5: num
  logic signed [NUM_W-1:0] num;
  logic signed [NUM_W-1:0] num_s5;

  pst_norm_sum #(
      .WIDTH(NUM_W)
  ) u_num_sum (
      .clk            (clk),
      .norm_sum_enable(norm_lane_enable[3]),
      .norm_sum_rows  (num_row_s3),
      .sum_norm_value (num)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[4]) begin
      num_s5 <= num;
    end
  end

  // Stages 2 to 6: Es, left-justified
  logic [ENERGY_W-1:0] es_mantissa_s6;
  logic [         5:0] es_shift_s6;
  logic                es_zero_s6;

  pst_norm_energy #(
      .WINDOW_SIZE(WINDOW_SIZE)
  ) u_energy (
      .clk                    (clk),
      .norm_energy_enable     (norm_lane_enable[5:0]),
      .norm_energy_sum        (norm_lane_ss),
      .norm_energy_square_sum (norm_lane_sss),
      .energy_norm_mantissa_s6(es_mantissa_s6),
      .energy_norm_shift_s6   (es_shift_s6),
      .energy_norm_zero_s6    (es_zero_s6)
  );

  // Stages 6 and 7: -num, then the magnitude of num and its leading zeros
  logic        [            1:0][NUM_W-1:0] negation_row;
  // -num is read only below 2^37, as the magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      NUM_W-1:0]            negation;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [MAGNITUDE_W-1:0]            magnitude;
  logic        [            5:0]            magnitude_count;
  logic        [MAGNITUDE_W-1:0]            magnitude_s7;
  logic signed [      NUM_W-1:0]            num_s6;

  assign negation_row[0] = ~num_s5;
  assign negation_row[1] = '0;

  pst_norm_sum #(
      .WIDTH   (NUM_W),
      .CARRY_IN(1'b1)
  ) u_negation_sum (
      .clk            (clk),
      .norm_sum_enable(norm_lane_enable[5]),
      .norm_sum_rows  (negation_row),
      .sum_norm_value (negation)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[5]) begin
      num_s6 <= num_s5;
    end
  end

  assign magnitude = MAGNITUDE_W'(num_s6[NUM_W-1] ? negation : num_s6);

  pst_norm_normalize #(
      .WIDTH  (MAGNITUDE_W),
      .COUNT_W(6)
  ) u_normalize (
      .lane_normalize_value(magnitude),
      .normalize_lane_count(magnitude_count)
  );

  // Stage 7: Ek x Es in two trees, one for each half of the multiplier Es
  // Each tree has 18 rows and is exact in its 54 bits, because no carry of an unsigned tree
  // leaves its width.
  logic [1:0][ENERGY_HALF_ROW_W-1:0] energy_low_row;
  logic [1:0][ENERGY_HALF_ROW_W-1:0] energy_high_row;
  logic [1:0][ENERGY_HALF_ROW_W-1:0] energy_low_row_s7;
  logic [1:0][ENERGY_HALF_ROW_W-1:0] energy_high_row_s7;

  pst_product #(
      .WIDTH       (ENERGY_HALF_ROW_W),
      .MULTIPLIER_W(ENERGY_HALF)
  ) u_energy_low_product (
      .product_multiplicand(ENERGY_HALF_ROW_W'(norm_lane_ek_mantissa_s6)),
      .product_multiplier  (es_mantissa_s6[ENERGY_HALF-1:0]),
      .product_addend      ('0),
      .product_rows        (energy_low_row)
  );

  pst_product #(
      .WIDTH       (ENERGY_HALF_ROW_W),
      .MULTIPLIER_W(ENERGY_W - ENERGY_HALF)
  ) u_energy_high_product (
      .product_multiplicand(ENERGY_HALF_ROW_W'(norm_lane_ek_mantissa_s6)),
      .product_multiplier  (es_mantissa_s6[ENERGY_W-1:ENERGY_HALF]),
      .product_addend      ('0),
      .product_rows        (energy_high_row)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[6]) begin
      energy_low_row_s7    <= energy_low_row;
      energy_high_row_s7   <= energy_high_row;
      magnitude_s7         <= magnitude;
      numerator_shift_s[7] <= magnitude_count;
      negative_s[7]        <= num_s6[NUM_W-1];
      energy_shift_s[7]    <= 7'(norm_lane_ek_shift_s6) + 7'(es_shift_s6);
      zero_s[7]            <= norm_lane_ek_zero_s6 || es_zero_s6 || num_s6 == '0;
    end
  end

  // Stage 8: numerator left-justified, and the four rows of Ek x Es to two
  // The bits below a24 are dropped, as the numerator step defines
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAGNITUDE_W-1:0] magnitude_justified;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][ENERGY_PRODUCT_W-1:0] energy_row;
  logic [1:0][ENERGY_PRODUCT_W-1:0] energy_row_s8;

  assign magnitude_justified = magnitude_s7 << numerator_shift_s[7];

  assign energy_row = compress(
      ENERGY_PRODUCT_W'(energy_low_row_s7[0]),
      ENERGY_PRODUCT_W'(energy_low_row_s7[1]),
      {energy_high_row_s7[0], ENERGY_HALF'(0)},
      {energy_high_row_s7[1], ENERGY_HALF'(0)}
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[7]) begin
      numerator_s[8] <= magnitude_justified[MAGNITUDE_W-1-:SCALE_W];
      energy_row_s8  <= energy_row;
    end
  end

  // Stages 9 and 10: the product's chunk sums, then the joined product
  // Only the top of the product is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENERGY_PRODUCT_W-1:0] energy_product;
  /* verilator lint_on UNUSEDSIGNAL */

  pst_norm_sum #(
      .WIDTH(ENERGY_PRODUCT_W)
  ) u_energy_sum (
      .clk            (clk),
      .norm_sum_enable(norm_lane_enable[8]),
      .norm_sum_rows  (energy_row_s8),
      .sum_norm_value (energy_product)
  );

  // Stage 10: top of the product, moved by one bit onto the even normalization
  logic [ENERGY_PRODUCT_W-SPLIT-1:0] product_high;
  logic [                      31:0] scaled;
  logic [                      31:0] scaled_s10;
  logic                              product_top_s10;

  assign product_high = energy_product[ENERGY_PRODUCT_W-1:SPLIT];

  always_comb begin
    if (!energy_shift_s[9][0]) begin
      scaled = product_high[ENERGY_PRODUCT_W-SPLIT-1:1];
    end else if (product_high[ENERGY_PRODUCT_W-SPLIT-1]) begin
      scaled = {1'b0, product_high[ENERGY_PRODUCT_W-SPLIT-1:2]};
    end else begin
      scaled = product_high[31:0];
    end
  end

  always_ff @(posedge clk) begin
    if (norm_lane_enable[9]) begin
      scaled_s10      <= scaled;
      product_top_s10 <= product_high[ENERGY_PRODUCT_W-SPLIT-1];
    end
  end

  // Stages 10 to 12: table seed, in parts
  // The index is split into a one-hot group and an offset here, where there is time to spare.
  // Each part of each group's table has its own copy of the offset register, and each part its
  // own copy of the group register, so that no register drives more than one decoder. The copies
  // must be kept, or synthesis joins them again. Every group's entry is read and registered in
  // stage 11, and the group is chosen in stage 12, because the offset's fan-out and the group
  // select did not fit in one cycle.
  logic [RSQRT_INDEX_W-1:0] table_index;
  logic [ TABLE_GROUPS-1:0] table_group;
  logic [      RSQRT_W-1:0] table_entry;

  assign table_index = scaled[31-:RSQRT_INDEX_W] - TABLE_BASE;

  always_comb begin
    for (int group = 0; group < TABLE_GROUPS; group++) begin
      table_group[group] = (32'(table_index[RSQRT_INDEX_W-1:TABLE_OFFSET_W]) == group);
    end
  end

  for (genvar part = 0; part < TABLE_PARTS; part++) begin : g_table
    localparam int unsigned BOTTOM = table_part_bottom(part);
    localparam int unsigned TOP = table_part_bottom(part + 1) - 1;

    (* keep *)
    logic [  TABLE_GROUPS-1:0] group_s10;
    logic [  TABLE_GROUPS-1:0] group_s11;
    logic [  TABLE_GROUPS-1:0][TOP-BOTTOM:0] entry_s11;
    logic [TOP-BOTTOM:0] entry;

    always_ff @(posedge clk) begin
      if (norm_lane_enable[9]) begin
        group_s10 <= table_group;
      end
    end

    // One copy of the table per group, each with its own group bit set
    for (genvar group = 0; group < TABLE_GROUPS; group++) begin : g_group
      (* keep *)
      logic [TABLE_OFFSET_W-1:0] offset_s10;
      // Only this part's bits of the entry are read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [RSQRT_W-1:0] group_entry;
      /* verilator lint_on UNUSEDSIGNAL */

      always_ff @(posedge clk) begin
        if (norm_lane_enable[9]) begin
          offset_s10 <= table_index[TABLE_OFFSET_W-1:0];
        end
      end

      pst_rsqrt_table u_table (
          .lane_table_group (TABLE_GROUPS'(1) << group),
          .lane_table_offset(offset_s10),
          .table_lane_entry (group_entry)
      );

      always_ff @(posedge clk) begin
        if (norm_lane_enable[10]) begin
          entry_s11[group] <= group_entry[TOP:BOTTOM];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (norm_lane_enable[10]) begin
        group_s11 <= group_s10;
      end
    end

    always_comb begin
      entry = '0;
      for (int group = 0; group < TABLE_GROUPS; group++) begin
        entry |= group_s11[group] ? entry_s11[group] : '0;
      end
    end

    assign table_entry[TOP:BOTTOM] = entry;
  end

  // Stage 11: the final shift count
  logic [6:0] energy_half;

  assign energy_half = (energy_shift_s[10] + 7'(!product_top_s10)) >> 1;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[10]) begin
      shift_s[11] <= 6'(7'(numerator_shift_s[10]) - energy_half - 7'd1);
    end
  end

  // Stage 12: seed
  always_ff @(posedge clk) begin
    if (norm_lane_enable[11]) begin
      seed_s[12] <= table_entry;
    end
  end

  // Stage 13: r squared and u x r in carry-save rows, with seed = 2^16 + r
  logic [SEED_W-1:0]                 seed_low;
  logic [       1:0][  SQUARE_W-1:0] square_row;
  logic [       1:0][  SQUARE_W-1:0] square_row_s13;
  logic [       1:0][SEED_ROW_W-1:0] seed_row;

  assign seed_low = seed_s[12][SEED_W-1:0];

  pst_product #(
      .WIDTH       (SQUARE_W),
      .MULTIPLIER_W(SEED_W)
  ) u_square_product (
      .product_multiplicand(SQUARE_W'(seed_low)),
      .product_multiplier  (seed_low),
      .product_addend      ('0),
      .product_rows        (square_row)
  );

  pst_product #(
      .WIDTH       (SEED_ROW_W),
      .MULTIPLIER_W(SEED_W)
  ) u_seed_product (
      .product_multiplicand(SEED_ROW_W'(scaled_s[12])),
      .product_multiplier  (seed_low),
      .product_addend      ('0),
      .product_rows        (seed_row)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[12]) begin
      square_row_s13 <= square_row;
      seed_row_s[13] <= seed_row;
    end
  end

  // Stages 14 and 15: r^2
  logic [SQUARE_W-1:0] seed_square;
  logic [SQUARE_W-1:0] seed_square_s15;

  pst_norm_sum #(
      .WIDTH(SQUARE_W)
  ) u_square_sum (
      .clk            (clk),
      .norm_sum_enable(norm_lane_enable[13]),
      .norm_sum_rows  (square_row_s13),
      .sum_norm_value (seed_square)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[14]) begin
      seed_square_s15 <= seed_square;
    end
  end

  // Stages 16 and 17: u x seed^2 = u x 2^32 + u x r x 2^17 + u x r^2 in carry-save rows
  // The rows of u x r are exact, because no carry of an unsigned tree leaves its width. The
  // multiplier r^2 is taken in two halves, each reduced to two rows in stage 16, and the four rows
  // are reduced to two in stage 17, because the whole tree did not fit in one cycle.
  localparam int unsigned SQUARE_HALF = SQUARE_W / 2;

  logic [2:0][NEWTON_W-1:0] newton_addend;
  logic [1:0][NEWTON_W-1:0] newton_low_row;
  logic [1:0][NEWTON_W-1:0] newton_high_row;
  logic [3:0][NEWTON_W-1:0] newton_part_row_s16;
  // Only the rows' low NEWTON_W bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][ENERGY_PRODUCT_W-1:0] newton_wide_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][NEWTON_W-1:0] newton_row;
  logic [1:0][NEWTON_W-1:0] newton_row_s17;

  assign newton_addend[0] = NEWTON_W'({scaled_s[15], 32'b0});
  assign newton_addend[1] = NEWTON_W'({seed_row_s[15][0], 17'b0});
  assign newton_addend[2] = NEWTON_W'({seed_row_s[15][1], 17'b0});

  pst_product #(
      .WIDTH       (NEWTON_W),
      .MULTIPLIER_W(SQUARE_HALF),
      .ADDENDS     (3)
  ) u_newton_low_product (
      .product_multiplicand(NEWTON_W'(scaled_s[15])),
      .product_multiplier  (seed_square_s15[SQUARE_HALF-1:0]),
      .product_addend      (newton_addend),
      .product_rows        (newton_low_row)
  );

  pst_product #(
      .WIDTH       (NEWTON_W),
      .MULTIPLIER_W(SQUARE_W - SQUARE_HALF)
  ) u_newton_high_product (
      .product_multiplicand(NEWTON_W'({scaled_s[15], SQUARE_HALF'(0)})),
      .product_multiplier  (seed_square_s15[SQUARE_W-1:SQUARE_HALF]),
      .product_addend      ('0),
      .product_rows        (newton_high_row)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[15]) begin
      newton_part_row_s16 <= {newton_high_row, newton_low_row};
    end
  end

  assign newton_wide_row = compress(
      ENERGY_PRODUCT_W'(newton_part_row_s16[0]),
      ENERGY_PRODUCT_W'(newton_part_row_s16[1]),
      ENERGY_PRODUCT_W'(newton_part_row_s16[2]),
      ENERGY_PRODUCT_W'(newton_part_row_s16[3])
  );
  assign newton_row[0] = newton_wide_row[0][NEWTON_W-1:0];
  assign newton_row[1] = newton_wide_row[1][NEWTON_W-1:0];

  always_ff @(posedge clk) begin
    if (norm_lane_enable[16]) begin
      newton_row_s17 <= newton_row;
    end
  end

  // Stages 18 and 19: t = (u x seed^2) >> 32, kept inverted
  // Bits below 32 only give their carry to t
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    NEWTON_W-1:0] newton;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RECIPROCAL_W-1:0] t_inverted_s19;

  pst_norm_sum #(
      .WIDTH(NEWTON_W)
  ) u_newton_sum (
      .clk            (clk),
      .norm_sum_enable(norm_lane_enable[17]),
      .norm_sum_rows  (newton_row_s17),
      .sum_norm_value (newton)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[18]) begin
      t_inverted_s19 <= ~newton[NEWTON_W-1:32];
    end
  end

  // Stage 20: seed x (3 x 2^32 - t) in carry-save rows, with 3 x 2^32 - t = ~t + 2^32 + 1 for the
  // 33-bit t, so each seed bit selects a row of only 33 bits
  logic [1:0][CORRECTION_W-1:0] correction_addend;
  logic [1:0][CORRECTION_W-1:0] correction_row;
  logic [1:0][CORRECTION_W-1:0] correction_row_s20;

  assign correction_addend[0] = CORRECTION_W'(seed_s[19]);
  assign correction_addend[1] = CORRECTION_W'({seed_s[19], 32'b0});

  pst_product #(
      .WIDTH       (CORRECTION_W),
      .MULTIPLIER_W(RSQRT_W),
      .ADDENDS     (2)
  ) u_correction_product (
      .product_multiplicand(CORRECTION_W'(t_inverted_s19)),
      .product_multiplier  (seed_s[19]),
      .product_addend      (correction_addend),
      .product_rows        (correction_row)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[19]) begin
      correction_row_s20 <= correction_row;
    end
  end

  // Stages 21 and 22: y1 >> 7 = (3 x seed x 2^32 - t x seed) >> 26
  // The shift by 26 drops the low bits, and the product is below 2^50
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORRECTION_W-1:0] newton_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     SCALE_W-1:0] root_s22;

  pst_norm_sum #(
      .WIDTH(CORRECTION_W)
  ) u_correction_sum (
      .clk            (clk),
      .norm_sum_enable(norm_lane_enable[20]),
      .norm_sum_rows  (correction_row_s20),
      .sum_norm_value (newton_product)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[21]) begin
      root_s22 <= newton_product[26+:SCALE_W];
    end
  end

  // Stage 23: numerator x root in carry-save rows
  logic [1:0][2*SCALE_W-1:0] scale_row;
  logic [1:0][2*SCALE_W-1:0] scale_row_s23;

  pst_product #(
      .WIDTH       (2 * SCALE_W),
      .MULTIPLIER_W(SCALE_W)
  ) u_scale_product (
      .product_multiplicand((2 * SCALE_W)'(numerator_s[22])),
      .product_multiplier  (root_s22),
      .product_addend      ('0),
      .product_rows        (scale_row)
  );

  always_ff @(posedge clk) begin
    if (norm_lane_enable[22]) begin
      scale_row_s23 <= scale_row;
    end
  end

  // Stages 24 and 25: p, of which only bits 47:26 can survive the final shift, then the shift,
  // the limit to 1.0 and the sign
  // Bits below 26 cannot reach the result, because the shift s - 1 is at least 26
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ 2*SCALE_W-1:0] scale_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUOTIENT_W-1:0] quotient;
  logic [QUOTIENT_W-1:0] quotient_limited;
  logic signed [QUOTIENT_W:0] quotient_signed_s25;

  pst_norm_sum #(
      .WIDTH(2 * SCALE_W)
  ) u_scale_sum (
      .clk            (clk),
      .norm_sum_enable(norm_lane_enable[23]),
      .norm_sum_rows  (scale_row_s23),
      .sum_norm_value (scale_product)
  );

  assign quotient = scale_product[2*SCALE_W-1-:QUOTIENT_W] >> shift_s[24];

  // The lane value is defined with this limit to 2^20, and the top-level tests do reach it, so it
  // is no guard against an impossible case.
  assign quotient_limited = quotient > QUOTIENT_LIMIT ? QUOTIENT_LIMIT : quotient;

  // For a negative num we halve ~q + 1 = -q, which is exactly -((q + 1) >> 1), and both signs
  // share one incrementer in the next stage.
  always_ff @(posedge clk) begin
    if (norm_lane_enable[24]) begin
      quotient_signed_s25 <= negative_s[24] ? ~{1'b0, quotient_limited} : {1'b0, quotient_limited};
    end
  end

  // Stage 26: round half up on the magnitude
  // The rounded value lies in [-2^20, 2^20], so the top bit only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [QUOTIENT_W:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded = (quotient_signed_s25 + $signed((QUOTIENT_W + 1)'(1))) >>> 1;

  always_ff @(posedge clk) begin
    if (norm_lane_enable[25]) begin
      lane_norm_value_s26   <= zero_s[25] ? '0 : LANE_W'(rounded);
      lane_norm_es_zero_s26 <= es_zero_s[25];
    end
  end

  // Four carry-save rows to two, by two levels of 3:2 adders
  // The function works at the widest row, and a narrower caller keeps the low bits of the two
  // rows, which are the same as in a tree of its own width.
  function automatic logic [1:0][ENERGY_PRODUCT_W-1:0] compress(
      input logic [ENERGY_PRODUCT_W-1:0] first, input logic [ENERGY_PRODUCT_W-1:0] second,
      input logic [ENERGY_PRODUCT_W-1:0] third, input logic [ENERGY_PRODUCT_W-1:0] fourth);
    logic [ENERGY_PRODUCT_W-1:0] sum;
    logic [ENERGY_PRODUCT_W-1:0] carry;
    sum = first ^ second ^ third;
    carry = ENERGY_PRODUCT_W'({(first & second) | (first & third) | (second & third), 1'b0});
    return {ENERGY_PRODUCT_W'({(sum & carry) | (sum & fourth) | (carry & fourth), 1'b0}),
            sum ^ carry ^ fourth};
  endfunction

  // Ride-along registers
  assign es_zero_s[6] = es_zero_s6;

  for (genvar stage = 8; stage <= 25; stage++) begin : g_flags
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        zero_s[stage] <= zero_s[stage-1];
      end
    end
  end

  for (genvar stage = 8; stage <= 24; stage++) begin : g_negative
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        negative_s[stage] <= negative_s[stage-1];
      end
    end
  end

  for (genvar stage = 7; stage <= 25; stage++) begin : g_es_zero
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        es_zero_s[stage] <= es_zero_s[stage-1];
      end
    end
  end

  for (genvar stage = 9; stage <= 22; stage++) begin : g_numerator
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        numerator_s[stage] <= numerator_s[stage-1];
      end
    end
  end

  for (genvar stage = 8; stage <= 10; stage++) begin : g_shifts
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        numerator_shift_s[stage] <= numerator_shift_s[stage-1];
        energy_shift_s[stage]    <= energy_shift_s[stage-1];
      end
    end
  end

  assign scaled_s[10] = scaled_s10;

  for (genvar stage = 11; stage <= 15; stage++) begin : g_scaled
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        scaled_s[stage] <= scaled_s[stage-1];
      end
    end
  end

  for (genvar stage = 12; stage <= 24; stage++) begin : g_shift
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        shift_s[stage] <= shift_s[stage-1];
      end
    end
  end

  for (genvar stage = 13; stage <= 19; stage++) begin : g_seed
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        seed_s[stage] <= seed_s[stage-1];
      end
    end
  end

  for (genvar stage = 14; stage <= 15; stage++) begin : g_seed_row
    always_ff @(posedge clk) begin
      if (norm_lane_enable[stage-1]) begin
        seed_row_s[stage] <= seed_row_s[stage-1];
      end
    end
  end

endmodule
