// Product and addends reduced to two carry-save rows, all modulo 2^WIDTH
//
// Each multiplier bit selects a copy of the multiplicand, which the caller extends to WIDTH bits,
// and the addends join those rows. A tree of 3:2 adders takes the rows down to two, which the
// next stage adds. A signed multiplier's top row is subtracted as its complement plus one.
// A signed multiplicand narrower than WIDTH (MULTIPLICAND_W) is not extended in each row: each
// row keeps its own width with the sign bit inverted, and one constant row makes up the
// difference, so that the sign bit does not drive every upper column of every row.
module pst_product #(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned MULTIPLIER_W = 36,
    parameter bit MULTIPLIER_SIGNED = 1'b0,
    parameter int unsigned MULTIPLICAND_W = WIDTH,
    parameter int unsigned ADDENDS = 0,
    localparam int unsigned ADDEND_PORTS = (ADDENDS > 0) ? ADDENDS : 1
) (
    // Only the low MULTIPLICAND_W bits of a narrow multiplicand are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       WIDTH-1:0]            product_multiplicand,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [MULTIPLIER_W-1:0]            product_multiplier,
    // Not read when there is no addend
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDEND_PORTS-1:0][WIDTH-1:0] product_addend,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [             1:0][WIDTH-1:0] product_rows
);

  localparam int unsigned TOP = MULTIPLIER_W - 1;
  localparam bit NARROW = MULTIPLICAND_W < WIDTH;
  localparam int unsigned PRODUCT_ROWS = MULTIPLIER_W + ((MULTIPLIER_SIGNED || NARROW) ? 1 : 0);
  localparam int unsigned ROWS = PRODUCT_ROWS + ADDENDS;

  // Rows left after some levels of 3:2 adders
  function automatic int unsigned rows_after(input int unsigned rows, input int unsigned levels);
    int unsigned left;
    left = rows;
    for (int level = 0; level < levels; level++) begin
      left = 2 * (left / 3) + left % 3;
    end
    return left;
  endfunction

  function automatic int unsigned levels_to_two(input int unsigned rows);
    int unsigned levels;
    levels = 0;
    for (int unsigned left = rows; left > 2; left = 2 * (left / 3) + left % 3) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = levels_to_two(ROWS);

  // Sum of the corrections of the narrow rows: -2^(MULTIPLICAND_W-1) for each row at its place,
  // and +2^(MULTIPLICAND_W-1) - 1 less for a subtracted top row
  function automatic logic [WIDTH-1:0] narrow_constant();
    logic [WIDTH-1:0] total;
    total = '0;
    for (int unsigned index = 0; index < MULTIPLIER_W; index++) begin
      total = total - (WIDTH'(1) << (MULTIPLICAND_W - 1 + index));
      if (MULTIPLIER_SIGNED && index == TOP) begin
        total = total + (WIDTH'(1) << index);
      end
    end
    return total;
  endfunction

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned LEVEL_ROWS = rows_after(ROWS, level);

    logic [WIDTH-1:0] row[LEVEL_ROWS];

    if (level == 0 && NARROW) begin : g_narrow
      for (genvar index = 0; index < MULTIPLIER_W; index++) begin : g_row
        logic [MULTIPLICAND_W-1:0] partial;

        assign partial = product_multiplier[index] ? product_multiplicand[MULTIPLICAND_W-1:0] : '0;

        if (MULTIPLIER_SIGNED && index == TOP) begin : g_negative
          assign row[index] = WIDTH'({partial[MULTIPLICAND_W-1], ~partial[MULTIPLICAND_W-2:0]})
              << index;
        end else begin : g_positive
          assign row[index] = WIDTH'({~partial[MULTIPLICAND_W-1], partial[MULTIPLICAND_W-2:0]})
              << index;
        end
      end

      assign row[MULTIPLIER_W] = narrow_constant();

      for (genvar index = 0; index < ADDENDS; index++) begin : g_addend
        assign row[PRODUCT_ROWS+index] = product_addend[index];
      end
    end else if (level == 0) begin : g_partial
      for (genvar index = 0; index < MULTIPLIER_W; index++) begin : g_row
        if (MULTIPLIER_SIGNED && index == TOP) begin : g_negative
          assign row[index] = product_multiplier[index] ? ~(product_multiplicand << index) : '0;
        end else begin : g_positive
          assign row[index] = product_multiplier[index] ? product_multiplicand << index : '0;
        end
      end

      if (MULTIPLIER_SIGNED) begin : g_sign
        assign row[MULTIPLIER_W] = WIDTH'(product_multiplier[TOP]);
      end

      for (genvar index = 0; index < ADDENDS; index++) begin : g_addend
        assign row[PRODUCT_ROWS+index] = product_addend[index];
      end
    end else begin : g_reduce
      localparam int unsigned ABOVE = rows_after(ROWS, level - 1);
      localparam int unsigned GROUPS = ABOVE / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;

        assign a = g_level[level-1].row[3*group];
        assign b = g_level[level-1].row[3*group+1];
        assign c = g_level[level-1].row[3*group+2];
        assign row[2*group] = a ^ b ^ c;
        assign row[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar rest = 0; rest < ABOVE - 3 * GROUPS; rest++) begin : g_rest
        assign row[2*GROUPS+rest] = g_level[level-1].row[3*GROUPS+rest];
      end
    end
  end

  assign product_rows[0] = g_level[LEVELS].row[0];
  assign product_rows[1] = g_level[LEVELS].row[1];

endmodule
