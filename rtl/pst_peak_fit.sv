// Parabolic sub-sample fit on both axes, sharing one serial divider
//
// For each axis in turn we form D = 2 x c0 - cm - cp and F = cp - cm, then divide abs(F) x 2^14
// by D for a 15-bit quotient and round it to 2^-10 sample. An edge axis or D = 0 skips the
// divider and gives 0. The inputs must hold from the start pulse until the done pulse. D, F and
// -F are each added straight from the selected lane values, the lower halves and their carries in
// one cycle and the upper halves in the next, so each of those cycles holds half a carry chain.
module pst_peak_fit
  import pst_pkg::LANE_W, pst_pkg::DISP_FRAC;
#(
    localparam int unsigned OFFSET_W = DISP_FRAC + 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       peak_fit_start,
    input  logic signed [  LANE_W-1:0] peak_fit_center,
    input  logic signed [  LANE_W-1:0] peak_fit_minus [2],
    input  logic signed [  LANE_W-1:0] peak_fit_plus  [2],
    input  logic        [         1:0] peak_fit_edge,
    output logic                       fit_peak_done,
    output logic signed [OFFSET_W-1:0] fit_peak_offset[2]
);

  localparam int unsigned CURVE_W = LANE_W + 2;
  localparam int unsigned DIVISOR_W = LANE_W + 1;
  localparam int unsigned FIT_FRAC = 14;
  localparam int unsigned QUOTIENT_W = FIT_FRAC + 1;
  localparam int unsigned ROUND_SHIFT = FIT_FRAC + 1 - DISP_FRAC;
  localparam int unsigned LOW_W = CURVE_W / 2;
  localparam int unsigned HIGH_W = CURVE_W - LOW_W;

  typedef enum logic [2:0] {
    FIT_IDLE,
    FIT_SELECT,
    FIT_LOW,
    FIT_HIGH,
    FIT_SETUP,
    FIT_START,
    FIT_DIVIDE
  } fit_state_e;

  fit_state_e                   state_q;
  logic                         axis_q;
  logic                         done_q;
  logic signed [    LANE_W-1:0] center_q;
  logic signed [    LANE_W-1:0] minus_q;
  logic signed [    LANE_W-1:0] plus_q;
  logic        [   CURVE_W-1:0] minus_wide;
  logic        [   CURVE_W-1:0] plus_wide;
  logic        [   CURVE_W-1:0] twice_center;
  logic        [   CURVE_W-1:0] partial_sum;
  logic        [   CURVE_W-1:0] partial_carry;
  logic        [     LOW_W-1:0] curvature_low_q;
  logic        [    HIGH_W-1:0] curvature_high_q;
  logic                         curvature_carry_q;
  logic        [     LOW_W-1:0] slope_low_q;
  logic        [    HIGH_W-1:0] slope_high_q;
  logic                         slope_carry_q;
  logic        [     LOW_W-1:0] negated_low_q;
  logic        [    HIGH_W-1:0] negated_high_q;
  logic                         negated_carry_q;
  logic        [   CURVE_W-1:0] curvature;
  logic        [   CURVE_W-1:0] slope;
  logic        [   CURVE_W-1:0] negated;
  logic        [ DIVISOR_W-1:0] divisor_q;
  logic        [ DIVISOR_W-1:0] dividend_q;
  logic                         negative_q;
  logic                         skip_q;
  logic                         divider_start;
  logic                         divider_done;
  logic        [QUOTIENT_W-1:0] quotient;
  logic        [  OFFSET_W-1:0] offset_magnitude;
  logic signed [  OFFSET_W-1:0] offset_q          [2];
  logic signed [  OFFSET_W-1:0] offset_fitted;

  // Lower half of a sum with a carry in, and the carry out on top
  function automatic logic [LOW_W:0] add_low(input logic [LOW_W-1:0] left,
                                             input logic [LOW_W-1:0] right, input logic carry);
    return {1'b0, left} + {1'b0, right} + (LOW_W + 1)'(carry);
  endfunction

  function automatic logic [HIGH_W-1:0] add_high(input logic [HIGH_W-1:0] left,
                                                 input logic [HIGH_W-1:0] right, input logic carry);
    return left + right + HIGH_W'(carry);
  endfunction

  // Lane values of the current axis
  always_ff @(posedge clk) begin
    if (state_q == FIT_SELECT) begin
      center_q <= peak_fit_center;
      minus_q  <= peak_fit_minus[axis_q];
      plus_q   <= peak_fit_plus[axis_q];
    end
  end

  assign minus_wide = CURVE_W'(minus_q);
  assign plus_wide = CURVE_W'(plus_q);

  // D = 2 x c0 + ~cm + ~cp + 2 in carry-save form. One of the two ones fills the free low bit of
  // the carry word and the other is the carry into the lower half.
  assign twice_center = CURVE_W'(center_q) << 1;
  assign partial_sum = twice_center ^ ~minus_wide ^ ~plus_wide;
  assign partial_carry = {
    (twice_center[CURVE_W-2:0] & ~minus_wide[CURVE_W-2:0])
        | (twice_center[CURVE_W-2:0] & ~plus_wide[CURVE_W-2:0])
        | (~minus_wide[CURVE_W-2:0] & ~plus_wide[CURVE_W-2:0]),
    1'b1
  };

  // Lower halves of D, F = cp + ~cm + 1 and -F = cm + ~cp + 1
  always_ff @(posedge clk) begin
    if (state_q == FIT_LOW) begin
      {curvature_carry_q, curvature_low_q} <= add_low(
          partial_sum[LOW_W-1:0], partial_carry[LOW_W-1:0], 1'b1
      );
      {slope_carry_q, slope_low_q} <= add_low(plus_wide[LOW_W-1:0], ~minus_wide[LOW_W-1:0], 1'b1);
      {negated_carry_q, negated_low_q} <= add_low(
          minus_wide[LOW_W-1:0], ~plus_wide[LOW_W-1:0], 1'b1
      );
    end
  end

  // Upper halves
  always_ff @(posedge clk) begin
    if (state_q == FIT_HIGH) begin
      curvature_high_q <= add_high(
          partial_sum[CURVE_W-1:LOW_W], partial_carry[CURVE_W-1:LOW_W], curvature_carry_q
      );
      slope_high_q <= add_high(
          plus_wide[CURVE_W-1:LOW_W], ~minus_wide[CURVE_W-1:LOW_W], slope_carry_q
      );
      negated_high_q <= add_high(
          minus_wide[CURVE_W-1:LOW_W], ~plus_wide[CURVE_W-1:LOW_W], negated_carry_q
      );
    end
  end

  assign curvature = {curvature_high_q, curvature_low_q};
  assign slope     = {slope_high_q, slope_low_q};
  assign negated   = {negated_high_q, negated_low_q};

  // Divider operands, abs(F) taken as F or -F by the sign of F
  always_ff @(posedge clk) begin
    if (state_q == FIT_SETUP) begin
      divisor_q  <= DIVISOR_W'(curvature);
      dividend_q <= DIVISOR_W'(slope[CURVE_W-1] ? negated : slope);
      negative_q <= slope[CURVE_W-1];
      skip_q     <= peak_fit_edge[axis_q] || curvature == '0;
    end
  end

  assign divider_start = state_q == FIT_START && !skip_q;

  pst_peak_divider #(
      .DIVISOR_W (DIVISOR_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_divider (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fit_divider_start   (divider_start),
      .fit_divider_dividend(dividend_q),
      .fit_divider_divisor (divisor_q),
      .divider_fit_done    (divider_done),
      .divider_fit_quotient(quotient)
  );

  // (q + 16) >> 5, signed like F
  assign offset_magnitude = OFFSET_W'((quotient + QUOTIENT_W'(1 << (ROUND_SHIFT - 1))) >> ROUND_SHIFT);
  assign offset_fitted = negative_q ? -$signed(offset_magnitude) : $signed(offset_magnitude);

  // Sequencer, axial axis first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FIT_IDLE;
      axis_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        FIT_IDLE: begin
          if (peak_fit_start) begin
            state_q <= FIT_SELECT;
            axis_q  <= 1'b0;
          end
        end
        FIT_SELECT: begin
          state_q <= FIT_LOW;
        end
        FIT_LOW: begin
          state_q <= FIT_HIGH;
        end
        FIT_HIGH: begin
          state_q <= FIT_SETUP;
        end
        FIT_SETUP: begin
          state_q <= FIT_START;
        end
        FIT_START: begin
          if (skip_q) begin
            state_q <= axis_q ? FIT_IDLE : FIT_SELECT;
            axis_q  <= 1'b1;
            done_q  <= axis_q;
          end else begin
            state_q <= FIT_DIVIDE;
          end
        end
        FIT_DIVIDE: begin
          if (divider_done) begin
            state_q <= axis_q ? FIT_IDLE : FIT_SELECT;
            axis_q  <= 1'b1;
            done_q  <= axis_q;
          end
        end
      endcase
    end
  end

  // Offsets hold until the next start
  always_ff @(posedge clk) begin
    if (state_q == FIT_START && skip_q) begin
      offset_q[axis_q] <= '0;
    end else if (state_q == FIT_DIVIDE && divider_done) begin
      offset_q[axis_q] <= offset_fitted;
    end
  end

  assign fit_peak_done   = done_q;
  assign fit_peak_offset = offset_q;

endmodule
