// Window start of one band and angle, in a six-stage pipeline of half-width products
module pst_bf_seq_window
  import pst_bf_pkg::*;
#(
    parameter int unsigned TOP_DEPTH_W = 19,
    parameter int unsigned X_LAST_W = 20
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          window_clear,
    input  logic                          window_start,
    input  logic signed [     TIME_W-1:0] window_time_offset,
    input  logic signed [     TRIG_W-1:0] window_cos,
    input  logic signed [     TRIG_W-1:0] window_sin,
    input  logic signed [       X0_W-1:0] window_x_first,
    input  logic signed [   X_LAST_W-1:0] window_x_last,
    input  logic        [TOP_DEPTH_W-1:0] window_depth,
    output logic                          window_done,
    output logic signed [    INDEX_W-1:0] window_index
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned COS_PLUS_W = TRIG_W + 1;
  localparam int unsigned TOP_LOW_W = TOP_DEPTH_W + 8;
  localparam int unsigned TOP_HIGH_W = TOP_DEPTH_W + COS_PLUS_W - 8;
  localparam int unsigned TOP_PRODUCT_W = TOP_DEPTH_W + COS_PLUS_W;
  localparam int unsigned FIRST_LOW_W = X0_W + 9;
  localparam int unsigned FIRST_HIGH_W = X0_W + 8;
  localparam int unsigned LAST_LOW_W = X_LAST_W + 9;
  localparam int unsigned LAST_HIGH_W = X_LAST_W + 8;
  localparam int unsigned LATERAL_W = X_LAST_W + TRIG_W;
  localparam int unsigned BOUND_W = 42;
  localparam int unsigned BOUND_SHIFT = 21;

  logic        [       STAGES-1:0] stage_valid_q;

  // Operands
  logic signed [       TIME_W-1:0] time_q;
  logic        [   COS_PLUS_W-1:0] cos_plus_q;
  logic signed [       TRIG_W-1:0] sin_q;
  logic signed [         X0_W-1:0] x_first_q;
  logic signed [     X_LAST_W-1:0] x_last_q;
  logic        [  TOP_DEPTH_W-1:0] depth_q;

  // Partial products
  logic signed [       TIME_W-1:0] time_partial_q;
  logic        [    TOP_LOW_W-1:0] depth_low_q;
  logic        [   TOP_HIGH_W-1:0] depth_high_q;
  logic signed [  FIRST_LOW_W-1:0] first_low_q;
  logic signed [ FIRST_HIGH_W-1:0] first_high_q;
  logic signed [   LAST_LOW_W-1:0] last_low_q;
  logic signed [  LAST_HIGH_W-1:0] last_high_q;

  // Products
  logic signed [       TIME_W-1:0] time_product_q;
  logic        [TOP_PRODUCT_W-1:0] depth_product_q;
  logic signed [    LATERAL_W-1:0] first_product_q;
  logic signed [    LATERAL_W-1:0] last_product_q;

  // Bound
  logic signed [      BOUND_W-1:0] base_q;
  logic signed [    LATERAL_W-1:0] lateral_q;
  logic signed [      BOUND_W-1:0] bound_q;
  logic signed [      BOUND_W-1:0] bound_coarse;
  logic signed [      BOUND_W-1:0] index_coarse;
  logic signed [      INDEX_W-1:0] window_index_q;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (window_clear) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], window_start};
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    if (window_start) begin
      time_q     <= window_time_offset;
      cos_plus_q <= COS_PLUS_W'(1 << (TRIG_W - 1)) + COS_PLUS_W'(window_cos);
      sin_q      <= window_sin;
      x_first_q  <= window_x_first;
      x_last_q   <= window_x_last;
      depth_q    <= window_depth;
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (stage_valid_q[0]) begin
      time_partial_q <= time_q;
      depth_low_q    <= depth_q * cos_plus_q[7:0];
      depth_high_q   <= depth_q * cos_plus_q[COS_PLUS_W-1:8];
      first_low_q    <= x_first_q * $signed({1'b0, sin_q[7:0]});
      first_high_q   <= x_first_q * $signed(sin_q[TRIG_W-1:8]);
      last_low_q     <= x_last_q * $signed({1'b0, sin_q[7:0]});
      last_high_q    <= x_last_q * $signed(sin_q[TRIG_W-1:8]);
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      time_product_q  <= time_partial_q;
      depth_product_q <= (TOP_PRODUCT_W'(depth_high_q) << 8) + TOP_PRODUCT_W'(depth_low_q);
      first_product_q <= (LATERAL_W'(first_high_q) <<< 8) + LATERAL_W'(first_low_q);
      last_product_q  <= (LATERAL_W'(last_high_q) <<< 8) + LATERAL_W'(last_low_q);
    end
  end

  // Base and lateral minimum
  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      base_q    <= (BOUND_W'(time_product_q) <<< 15) + $signed(BOUND_W'(depth_product_q));
      lateral_q <= (first_product_q < last_product_q) ? first_product_q : last_product_q;
    end
  end

  // Lowest delay of the band
  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      bound_q <= base_q + BOUND_W'(lateral_q);
    end
  end

  // One sample down, then down to a whole word
  assign bound_coarse = (bound_q >>> BOUND_SHIFT) - BOUND_W'(1);
  assign index_coarse = bound_coarse >>> 4;

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      window_index_q <= INDEX_W'(index_coarse <<< 4);
    end
  end

  assign window_done  = stage_valid_q[5];
  assign window_index = window_index_q;

endmodule
