// Serial restoring divider, one quotient bit per cycle, for a dividend no larger than the divisor
module pst_peak_divider #(
    parameter int unsigned DIVISOR_W = 23,
    parameter int unsigned QUOTIENT_W = 15,
    localparam int unsigned COUNT_W = $clog2(QUOTIENT_W + 1)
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
  logic                  done_q;
  logic [   DIVISOR_W:0] remainder_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic                  fits;
  logic [   DIVISOR_W:0] remainder_next;

  // The remainder stays below the divisor after each step, so its double fits in DIVISOR_W + 1 bits
  assign fits = remainder_q >= {1'b0, divisor_q};
  assign remainder_next = fits ? remainder_q - {1'b0, divisor_q} : remainder_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= busy_q && count_q == COUNT_W'(1);
      if (fit_divider_start) begin
        count_q <= COUNT_W'(QUOTIENT_W);
        busy_q  <= 1'b1;
      end else if (busy_q) begin
        count_q <= count_q - COUNT_W'(1);
        busy_q  <= count_q != COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fit_divider_start) begin
      remainder_q <= {1'b0, fit_divider_dividend};
      divisor_q   <= fit_divider_divisor;
    end else if (busy_q) begin
      remainder_q <= remainder_next << 1;
    end
  end

  always_ff @(posedge clk) begin
    if (fit_divider_start) begin
      quotient_q <= '0;
    end else if (busy_q) begin
      quotient_q <= {quotient_q[QUOTIENT_W-2:0], fits};
    end
  end

  assign divider_fit_done     = done_q;
  assign divider_fit_quotient = quotient_q;

endmodule
