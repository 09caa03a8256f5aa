// Serial restoring divider, one quotient bit every two cycles, for a dividend no larger than the
// divisor
//
// Each step subtracts the divisor from the remainder in two halves: the lower half and its borrow
// in the first cycle, the upper half, the compare and the new remainder in the second. No cycle
// then holds more than half a carry chain.
module pst_peak_divider #(
    parameter int unsigned DIVISOR_W = 23,
    parameter int unsigned QUOTIENT_W = 15,
    localparam int unsigned COUNT_W = $clog2(QUOTIENT_W + 1),
    localparam int unsigned LOW_W = (DIVISOR_W + 1) / 2,
    localparam int unsigned HIGH_W = DIVISOR_W + 1 - LOW_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  fit_divider_start,
    input  logic [ DIVISOR_W-1:0] fit_divider_dividend,
    input  logic [ DIVISOR_W-1:0] fit_divider_divisor,
    output logic                  divider_fit_done,
    output logic [QUOTIENT_W-1:0] divider_fit_quotient
);

  logic [   COUNT_W-1:0] count_q;
  logic                  busy_q;
  logic                  upper_q;
  logic                  done_q;
  logic [   DIVISOR_W:0] remainder_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic [       LOW_W:0] low_difference_q;
  logic [      HIGH_W:0] high_difference;
  logic                  fits;
  logic [   DIVISOR_W:0] remainder_next;

  // The remainder stays below the divisor after each step, so its double fits in DIVISOR_W + 1 bits.
  // The borrow out of the upper half is the compare.
  assign high_difference = {1'b0, remainder_q[DIVISOR_W:LOW_W]}
                           - {1'b0, HIGH_W'(divisor_q[DIVISOR_W-1:LOW_W])}
                           - (HIGH_W + 1)'(low_difference_q[LOW_W]);
  assign fits = !high_difference[HIGH_W];
  assign remainder_next = fits ? {high_difference[HIGH_W-1:0], low_difference_q[LOW_W-1:0]} :
      remainder_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      busy_q  <= 1'b0;
      upper_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= busy_q && upper_q && count_q == COUNT_W'(1);
      if (fit_divider_start) begin
        count_q <= COUNT_W'(QUOTIENT_W);
        busy_q  <= 1'b1;
        upper_q <= 1'b0;
      end else if (busy_q) begin
        upper_q <= !upper_q;
        if (upper_q) begin
          count_q <= count_q - COUNT_W'(1);
          busy_q  <= count_q != COUNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q && !upper_q) begin
      low_difference_q <= {1'b0, remainder_q[LOW_W-1:0]} - {1'b0, divisor_q[LOW_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (fit_divider_start) begin
      remainder_q <= {1'b0, fit_divider_dividend};
      divisor_q   <= fit_divider_divisor;
    end else if (busy_q && upper_q) begin
      remainder_q <= remainder_next << 1;
    end
  end

  always_ff @(posedge clk) begin
    if (fit_divider_start) begin
      quotient_q <= '0;
    end else if (busy_q && upper_q) begin
      quotient_q <= {quotient_q[QUOTIENT_W-2:0], fits};
    end
  end

  assign divider_fit_done     = done_q;
  assign divider_fit_quotient = quotient_q;

endmodule
