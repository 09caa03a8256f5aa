// Two-stage square of an unsigned value, split into halves so no product exceeds 16 x 16
module pst_bf_seed_square #(
    parameter  int unsigned WIDTH    = 19,
    localparam int unsigned SQUARE_W = 2 * WIDTH
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                square_clear,
    input  logic                seed_square_valid,
    input  logic [   WIDTH-1:0] seed_square_value,
    output logic                square_seed_valid,
    output logic [SQUARE_W-1:0] square_seed_square
);

  localparam int unsigned LOW_W = (WIDTH + 1) / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [  HIGH_W-1:0] high;
  logic [   LOW_W-1:0] low;
  logic                valid_s1;
  logic                valid_s2;
  logic [2*HIGH_W-1:0] high_square_s1;
  logic [ 2*LOW_W-1:0] low_square_s1;
  logic [   WIDTH-1:0] cross_s1;
  logic [SQUARE_W-1:0] square_s2;

  assign high = seed_square_value[WIDTH-1:LOW_W];
  assign low  = seed_square_value[LOW_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (square_clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= seed_square_valid;
      valid_s2 <= valid_s1;
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (seed_square_valid) begin
      high_square_s1 <= (2 * HIGH_W)'(high) * (2 * HIGH_W)'(high);
      low_square_s1  <= (2 * LOW_W)'(low) * (2 * LOW_W)'(low);
      cross_s1       <= WIDTH'(high) * WIDTH'(low);
    end
  end

  // Cross term counts twice
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      square_s2 <= {high_square_s1, low_square_s1} + (SQUARE_W'(cross_s1) << (LOW_W + 1));
    end
  end

  assign square_seed_valid  = valid_s2;
  assign square_seed_square = square_s2;

endmodule
