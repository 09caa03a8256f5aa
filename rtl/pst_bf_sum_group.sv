// First compressor levels and overflow count of one group of lanes
//
// We reduce the products of a group's lanes by two levels of 4:2 compressors per line and register
// the rows next to the group, together with the group's overflow counts. Only these rows cross the
// array into the rest of the trees. The rows are kept modulo 2^WIDTH like the rest of the tree.
module pst_bf_sum_group
  import pst_bf_pkg::*;
#(
    parameter int unsigned LANES = pst_bf_pkg::DIST_GROUP_LANES,
    parameter int unsigned WIDTH = pst_bf_pkg::PIXEL_SUM_W,
    parameter int unsigned CHUNK_BITS = 32,
    localparam int unsigned ROWS = (LANES / 4 > 2) ? LANES / 4 : 2,
    localparam int unsigned CHUNKS = (LANES * GROUP_LINES + CHUNK_BITS - 1) / CHUNK_BITS,
    localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_BITS + 1)
) (
    input  logic                                                     clk,
    input  logic                                                     sum_group_enable,
    input  logic [      LANES-1:0][  GROUP_LINES-1:0][PRODUCT_W-1:0] sum_group_product,
    input  logic [      LANES-1:0][  GROUP_LINES-1:0]                sum_group_overflow,
    output logic [GROUP_LINES-1:0][         ROWS-1:0][    WIDTH-1:0] group_sum_rows,
    output logic [     CHUNKS-1:0][CHUNK_COUNT_W-1:0]                group_sum_overflow_count
);

  localparam int unsigned LEVELS = 2;
  localparam int unsigned FIRST_ROWS = LANES < 2 ? 2 : LANES;

  function automatic int unsigned rows_after(int unsigned rows);
    if (rows <= 2) begin
      return rows;
    end
    return 2 * (rows / 4) + ((rows % 4 == 3) ? 2 : rows % 4);
  endfunction

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows = FIRST_ROWS;
    for (int unsigned step = 0; step < level; step++) begin
      rows = rows_after(rows);
    end
    return rows;
  endfunction

  function automatic logic [1:0][WIDTH-1:0] compress_3to2(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b,
                                                          logic [WIDTH-1:0] c);
    logic [WIDTH-1:0] carry;
    carry = (a & b) | (a & c) | (b & c);
    return {carry << 1, a ^ b ^ c};
  endfunction

  function automatic logic [1:0][WIDTH-1:0] compress_4to2(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b,
                                                          logic [WIDTH-1:0] c, logic [WIDTH-1:0] d);
    logic [1:0][WIDTH-1:0] first;
    first = compress_3to2(a, b, c);
    return compress_3to2(first[0], first[1], d);
  endfunction

  if (rows_at(LEVELS) != ROWS) begin : g_rows_check
    $error("pst_bf_sum_group: %0d lanes give %0d rows, not %0d", LANES, rows_at(LEVELS), ROWS);
  end

  // Compressor levels per line
  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    logic [FIRST_ROWS-1:0][WIDTH-1:0] product_rows;

    always_comb begin
      product_rows = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        product_rows[lane] = WIDTH'(signed'(sum_group_product[lane][line]));
      end
    end

    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      localparam int unsigned IN_ROWS = rows_at(level);
      localparam int unsigned OUT_ROWS = rows_at(level + 1);
      localparam int unsigned QUADS = IN_ROWS > 2 ? IN_ROWS / 4 : 0;
      localparam int unsigned REST = IN_ROWS - 4 * QUADS;

      logic [ IN_ROWS-1:0][WIDTH-1:0] rows_in;
      logic [OUT_ROWS-1:0][WIDTH-1:0] rows_out;

      if (level == 0) begin : g_first
        assign rows_in = product_rows;
      end else begin : g_chain
        assign rows_in = g_level[level-1].rows_out;
      end

      for (genvar quad = 0; quad < QUADS; quad++) begin : g_quad
        assign rows_out[2*quad+:2] = compress_4to2(
            rows_in[4*quad], rows_in[4*quad+1], rows_in[4*quad+2], rows_in[4*quad+3]
        );
      end

      if (REST == 3) begin : g_rest_three
        assign rows_out[2*QUADS+:2] = compress_3to2(
            rows_in[4*QUADS], rows_in[4*QUADS+1], rows_in[4*QUADS+2]
        );
      end else if (REST != 0) begin : g_rest_pass
        assign rows_out[2*QUADS+:REST] = rows_in[4*QUADS+:REST];
      end
    end

    always_ff @(posedge clk) begin
      if (sum_group_enable) begin
        group_sum_rows[line] <= g_level[LEVELS-1].rows_out;
      end
    end
  end

  // Overflow counts, one per chunk of overflow bits
  logic [CHUNKS*CHUNK_BITS-1:0]                    overflow_bits;
  logic [           CHUNKS-1:0][CHUNK_COUNT_W-1:0] overflow_chunk;

  assign overflow_bits = (CHUNKS * CHUNK_BITS)'(sum_group_overflow);

  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      overflow_chunk[chunk] = '0;
      for (int bit_index = 0; bit_index < CHUNK_BITS; bit_index++) begin
        overflow_chunk[chunk] += CHUNK_COUNT_W'(overflow_bits[chunk*CHUNK_BITS+bit_index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_group_enable) begin
      group_sum_overflow_count <= overflow_chunk;
    end
  end

endmodule
