// Carry-save adder tree of one line's weighted samples
//
// The products are reduced by 4:2 compressors, two levels per stage, down to a sum and a carry
// row. The one carry-propagate add of the two rows is cut into chunks that are added for both carry
// ins behind the last compressor level, and the last stage only selects them. Rows are kept modulo
// 2^WIDTH, which is exact because the pixel sum always fits in WIDTH signed bits.
module pst_bf_sum_tree #(
    parameter int unsigned INPUTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned INPUT_W = pst_bf_pkg::PRODUCT_W,
    parameter int unsigned WIDTH = pst_bf_pkg::PIXEL_SUM_W,
    parameter int unsigned STAGES = 3,
    parameter int unsigned LEVELS_PER_STAGE = 2,
    parameter int unsigned CHUNK_W = 8
) (
    input  logic                           clk,
    input  logic [  STAGES:0]              sum_tree_enable,
    input  logic [INPUTS-1:0][INPUT_W-1:0] sum_tree_product,
    output logic [ WIDTH-1:0]              tree_sum_pixel
);

  localparam int unsigned LEVELS = STAGES * LEVELS_PER_STAGE;
  localparam int unsigned FIRST_ROWS = INPUTS < 2 ? 2 : INPUTS;
  localparam int unsigned CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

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

  if (rows_at(LEVELS) != 2) begin : g_too_few_levels
    $error("pst_bf_sum_tree: %0d inputs need more than %0d levels", INPUTS, LEVELS);
  end

  // Sign-extended products
  logic [FIRST_ROWS-1:0][WIDTH-1:0] product_rows;

  always_comb begin
    product_rows = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      product_rows[input_index] = WIDTH'(signed'(sum_tree_product[input_index]));
    end
  end

  // Compressor levels
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_ROWS = rows_at(level);
    localparam int unsigned OUT_ROWS = rows_at(level + 1);
    localparam int unsigned QUADS = IN_ROWS > 2 ? IN_ROWS / 4 : 0;
    localparam int unsigned REST = IN_ROWS - 4 * QUADS;

    logic [ IN_ROWS-1:0][WIDTH-1:0] rows_in;
    logic [OUT_ROWS-1:0][WIDTH-1:0] rows_next;
    logic [OUT_ROWS-1:0][WIDTH-1:0] rows_out;

    if (level == 0) begin : g_first
      assign rows_in = product_rows;
    end else begin : g_chain
      assign rows_in = g_level[level-1].rows_out;
    end

    for (genvar quad = 0; quad < QUADS; quad++) begin : g_quad
      assign rows_next[2*quad+:2] = compress_4to2(
          rows_in[4*quad], rows_in[4*quad+1], rows_in[4*quad+2], rows_in[4*quad+3]
      );
    end

    if (REST == 3) begin : g_rest_three
      assign rows_next[2*QUADS+:2] = compress_3to2(
          rows_in[4*QUADS], rows_in[4*QUADS+1], rows_in[4*QUADS+2]
      );
    end else if (REST != 0) begin : g_rest_pass
      assign rows_next[2*QUADS+:REST] = rows_in[4*QUADS+:REST];
    end

    if (level == LEVELS - 1) begin : g_last
      assign rows_out = rows_next;
    end else if (level % LEVELS_PER_STAGE == LEVELS_PER_STAGE - 1) begin : g_register
      always_ff @(posedge clk) begin
        if (sum_tree_enable[level/LEVELS_PER_STAGE]) begin
          rows_out <= rows_next;
        end
      end
    end else begin : g_wire
      assign rows_out = rows_next;
    end
  end

  // Chunk sums for both carry ins
  // One 31-bit add behind the last compressor flops left little margin at the slow corner, so the
  // chunk carries ripple only through selects in the last stage.
  logic [CHUNKS-1:0] carry;

  assign carry[0] = 1'b0;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int unsigned LOW = chunk * CHUNK_W;
    localparam int unsigned BITS = (WIDTH - LOW < CHUNK_W) ? WIDTH - LOW : CHUNK_W;
    localparam bit LAST = chunk == CHUNKS - 1;
    localparam int unsigned SUM_W = LAST ? BITS : BITS + 1;

    logic [SUM_W-1:0] row_sum;
    logic [SUM_W-1:0] sum_zero_q;
    logic [SUM_W-1:0] sum_one_q;

    assign row_sum = SUM_W'(g_level[LEVELS-1].rows_out[0][LOW+:BITS])
        + SUM_W'(g_level[LEVELS-1].rows_out[1][LOW+:BITS]);

    // The first chunk has no carry in
    if (chunk == 0) begin : g_first
      always_ff @(posedge clk) begin
        if (sum_tree_enable[STAGES-1]) begin
          sum_zero_q <= row_sum;
        end
      end

      assign sum_one_q = sum_zero_q;
    end else begin : g_both
      always_ff @(posedge clk) begin
        if (sum_tree_enable[STAGES-1]) begin
          sum_zero_q <= row_sum;
          sum_one_q  <= row_sum + SUM_W'(1);
        end
      end
    end

    if (!LAST) begin : g_carry
      assign carry[chunk+1] = carry[chunk] ? sum_one_q[BITS] : sum_zero_q[BITS];
    end

    always_ff @(posedge clk) begin
      if (sum_tree_enable[STAGES]) begin
        tree_sum_pixel[LOW+:BITS] <= carry[chunk] ? sum_one_q[BITS-1:0] : sum_zero_q[BITS-1:0];
      end
    end
  end

endmodule
