// Parabolic sub-sample fit on both axes, sharing one serial divider
//
// For each axis in turn we form D = 2 x c0 - cm - cp and F = cp - cm, then divide abs(F) x 2^14
// by D for a 15-bit quotient and round it to 2^-10 sample. An edge axis or D = 0 skips the
// divider and gives 0. The inputs must hold from the start pulse until the done pulse. The axis is
// selected, its differences c0 - cm and c0 - cp formed, then D and F, and then abs(F), one step
// per cycle, so no cycle holds more than one carry chain.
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

  typedef enum logic [2:0] {
    FIT_IDLE,
    FIT_SELECT,
    FIT_DIFFERENCE,
    FIT_CURVE,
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
  logic signed [   CURVE_W-1:0] rise_q;
  logic signed [   CURVE_W-1:0] fall_q;
  logic signed [   CURVE_W-1:0] curvature_q;
  logic signed [   CURVE_W-1:0] slope_q;
  logic        [ DIVISOR_W-1:0] divisor_q;
  logic        [ DIVISOR_W-1:0] dividend_q;
  logic                         negative_q;
  logic                         skip_q;
  logic                         divider_start;
  logic                         divider_done;
  logic        [QUOTIENT_W-1:0] quotient;
  logic        [  OFFSET_W-1:0] offset_magnitude;
  logic signed [  OFFSET_W-1:0] offset_q         [2];
  logic signed [  OFFSET_W-1:0] offset_fitted;

  // D and F of the current axis, as (c0 - cm) + (c0 - cp) and (c0 - cm) - (c0 - cp)
  always_ff @(posedge clk) begin
    if (state_q == FIT_SELECT) begin
      center_q <= peak_fit_center;
      minus_q  <= peak_fit_minus[axis_q];
      plus_q   <= peak_fit_plus[axis_q];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_DIFFERENCE) begin
      rise_q <= CURVE_W'(center_q) - CURVE_W'(minus_q);
      fall_q <= CURVE_W'(center_q) - CURVE_W'(plus_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_CURVE) begin
      curvature_q <= rise_q + fall_q;
      slope_q     <= rise_q - fall_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FIT_SETUP) begin
      divisor_q  <= DIVISOR_W'(curvature_q);
      dividend_q <= DIVISOR_W'(slope_q[CURVE_W-1] ? -slope_q : slope_q);
      negative_q <= slope_q[CURVE_W-1];
      skip_q     <= peak_fit_edge[axis_q] || curvature_q == '0;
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
          state_q <= FIT_DIFFERENCE;
        end
        FIT_DIFFERENCE: begin
          state_q <= FIT_CURVE;
        end
        FIT_CURVE: begin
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
