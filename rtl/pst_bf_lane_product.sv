// Lane product and addends reduced to two carry-save rows, all modulo 2^WIDTH
//
// Each bit of the unsigned multiplier selects a copy of the multiplicand, which the caller extends
// to WIDTH bits, and the addends join those rows. Levels of 3:2 adders take the rows down to two
// with no carry running along a row, and the caller registers them and adds them in its next
// stage.
module pst_bf_lane_product #(
    parameter int unsigned WIDTH = 24,
    parameter int unsigned MULTIPLIER_W = 12,
    parameter int unsigned ADDENDS = 0,
    localparam int unsigned ADDEND_PORTS = (ADDENDS > 0) ? ADDENDS : 1
) (
    input  logic [       WIDTH-1:0]            product_multiplicand,
    input  logic [MULTIPLIER_W-1:0]            product_multiplier,
    // Not read when there is no addend
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDEND_PORTS-1:0][WIDTH-1:0] product_addend,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [             1:0][WIDTH-1:0] product_rows
);

  localparam int unsigned ROWS = MULTIPLIER_W + ADDENDS;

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

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned LEVEL_ROWS = rows_after(ROWS, level);

    logic [WIDTH-1:0] row[LEVEL_ROWS];

    if (level == 0) begin : g_partial
      for (genvar index = 0; index < MULTIPLIER_W; index++) begin : g_row
        assign row[index] = product_multiplier[index] ? product_multiplicand << index : '0;
      end

      for (genvar index = 0; index < ADDENDS; index++) begin : g_addend
        assign row[MULTIPLIER_W+index] = product_addend[index];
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
