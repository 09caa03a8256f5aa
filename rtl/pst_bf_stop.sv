// Stop flag and first-error pulse of a beamformer AXI manager
//
// The unit stops in the cycle of its own error or of the sequencer's abort and stays stopped until
// the next job starts. The first error of a job raises the error pulse one cycle later, and a job
// start in that cycle clears it, so no pulse leaks into the next job.
module pst_bf_stop (
    input  logic clk,
    input  logic rst_n,
    input  logic stop_clear,
    input  logic stop_error,
    input  logic stop_abort,
    output logic stop_now,
    output logic stop_error_pulse
);

  logic stop_q;
  logic error_seen_q;
  logic error_pulse_q;

  assign stop_now = stop_q || stop_error || stop_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q        <= 1'b0;
      error_seen_q  <= 1'b0;
      error_pulse_q <= 1'b0;
    end else begin
      if (stop_clear) begin
        stop_q <= 1'b0;
      end else if (stop_error || stop_abort) begin
        stop_q <= 1'b1;
      end
      if (stop_clear) begin
        error_seen_q <= 1'b0;
      end else if (stop_error) begin
        error_seen_q <= 1'b1;
      end
      error_pulse_q <= stop_error && !error_seen_q && !stop_clear;
    end
  end

  assign stop_error_pulse = error_pulse_q;

endmodule
