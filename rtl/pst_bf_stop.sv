// Stop flag and first-error pulse of a beamformer AXI manager
//
// The unit stops in the cycle of its registered error response or of the sequencer's abort and
// stays stopped until the next job starts. The first error of a job raises the error pulse in the
// cycle after the response's handshake, the same edge that registers an abort written in the
// handshake cycle, so the sequencer sees the two together. An error seen in the cycle of a job
// start belongs to the old job, so it raises no pulse.
module pst_bf_stop (
    input  logic clk,
    input  logic rst_n,
    input  logic job_clear,
    input  logic error_handshake,
    input  logic error_now,
    input  logic abort_now,
    output logic stop_now,
    output logic error_pulse
);

  logic stop_q;
  logic error_seen_q;
  logic error_pulse_q;

  assign stop_now = stop_q || error_now || abort_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q        <= 1'b0;
      error_seen_q  <= 1'b0;
      error_pulse_q <= 1'b0;
    end else begin
      if (job_clear) begin
        stop_q <= 1'b0;
      end else if (error_now || abort_now) begin
        stop_q <= 1'b1;
      end
      if (job_clear) begin
        error_seen_q <= 1'b0;
      end else if (error_handshake) begin
        error_seen_q <= 1'b1;
      end
      error_pulse_q <= error_handshake && !error_seen_q && !job_clear;
    end
  end

  assign error_pulse = error_pulse_q;

endmodule
