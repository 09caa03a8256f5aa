// Sum of two rows over two stages, modulo 2^WIDTH
//
// The rows are cut into chunks of CHUNK_W bits, and each chunk is added and registered for both
// values of its carry in. In the next cycle the chunk carries ripple through a few selects, so no
// carry chain is longer than a chunk and the sum comes out early in that cycle for further logic.
module pst_norm_sum #(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned CHUNK_W = 18,
    parameter bit CARRY_IN = 1'b0
) (
    input  logic                        clk,
    input  logic                        norm_sum_enable,
    input  logic [      1:0][WIDTH-1:0] norm_sum_rows,
    output logic [WIDTH-1:0]            sum_norm_value
);

  localparam int unsigned CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

  // Carry into each chunk
  logic [CHUNKS-1:0] carry;

  assign carry[0] = 1'b0;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int unsigned LOW = chunk * CHUNK_W;
    localparam int unsigned BITS = (WIDTH - LOW < CHUNK_W) ? WIDTH - LOW : CHUNK_W;
    localparam bit LAST = chunk == CHUNKS - 1;
    localparam int unsigned SUM_W = LAST ? BITS : BITS + 1;

    logic [SUM_W-1:0] a;
    logic [SUM_W-1:0] b;
    logic [SUM_W-1:0] sum_zero_q;
    logic [SUM_W-1:0] sum_one_q;

    assign a = SUM_W'(norm_sum_rows[0][LOW+:BITS]);
    assign b = SUM_W'(norm_sum_rows[1][LOW+:BITS]);

    // The first chunk takes the carry in of the whole sum, so it needs only one sum
    if (chunk == 0) begin : g_first
      always_ff @(posedge clk) begin
        if (norm_sum_enable) begin
          sum_zero_q <= a + b + SUM_W'(CARRY_IN);
        end
      end

      assign sum_one_q = sum_zero_q;
    end else begin : g_both
      always_ff @(posedge clk) begin
        if (norm_sum_enable) begin
          sum_zero_q <= a + b;
          sum_one_q  <= a + b + SUM_W'(1);
        end
      end
    end

    assign sum_norm_value[LOW+:BITS] = carry[chunk] ? sum_one_q[BITS-1:0] : sum_zero_q[BITS-1:0];

    if (!LAST) begin : g_carry
      assign carry[chunk+1] = carry[chunk] ? sum_one_q[BITS] : sum_zero_q[BITS];
    end
  end

endmodule
