// Proof harness of pst_peak: ready loop and record latency
//
// Points arrive as the norm lanes deliver them: a first beat only while peak_norm_ready is high,
// then one beat in every cycle until the last. The record side is free. Two counters follow the
// point in the stream stage and the point in the fit stage, and neither counts a cycle in which
// a record is offered and not taken. The fit's skip decision is cut loose in the script, so every
// mix of divided and skipped axes is covered.
module formal_peak
  import pst_pkg::NORM_LANES, pst_pkg::pst_job_t, pst_pkg::pst_lane_beat_t, pst_pkg::pst_record_t;
#(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    parameter int unsigned READY_BOUND = 96,
    parameter int unsigned RECORD_BOUND = 128
) (
    input logic           clk,
    input pst_job_t       csr_unit_job,
    input logic           norm_peak_valid,
    input pst_lane_beat_t norm_peak_beat,
    input logic           wdma_peak_ready
);

  localparam int unsigned BEATS = (ARRAY_ROWS * ARRAY_COLS + NORM_LANES - 1) / NORM_LANES;
  localparam int unsigned COUNT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic        rst_n;
  logic        peak_norm_ready;
  logic        peak_wdma_valid;
  pst_record_t peak_wdma_record;
  logic        peak_csr_idle;

  pst_peak #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_peak (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_unit_job    (csr_unit_job),
      .norm_peak_valid (norm_peak_valid),
      .norm_peak_beat  (norm_peak_beat),
      .peak_norm_ready (peak_norm_ready),
      .peak_wdma_valid (peak_wdma_valid),
      .peak_wdma_record(peak_wdma_record),
      .wdma_peak_ready (wdma_peak_ready),
      .peak_csr_idle   (peak_csr_idle)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Beats of a point, back to back
  logic [7:0] beats_left_q;
  logic       first;

  assign first = norm_peak_valid && norm_peak_beat.first;

  always_ff @(posedge clk) begin
    if (init_q) begin
      beats_left_q <= '0;
    end else if (norm_peak_valid) begin
      beats_left_q <= first ? 8'(BEATS - 1) : beats_left_q - 1'b1;
    end
  end

  always_comb begin
    assume (norm_peak_valid == (first || beats_left_q != '0) || init_q);
    assume (!first || (peak_norm_ready && beats_left_q == '0));
    assume (!norm_peak_valid || norm_peak_beat.last == (first ? BEATS == 1 : beats_left_q == 8'd1));
  end

  // Cycles since the first beat, without the cycles of a record held back
  logic               stall;
  logic               handoff;
  logic               record_load;
  logic               stream_open_q;
  logic               fit_open_q;
  logic [COUNT_W-1:0] stream_age_q;
  logic [COUNT_W-1:0] fit_age_q;
  logic [COUNT_W-1:0] ready_wait_q;
  logic               ready_open_q;
  logic [COUNT_W-1:0] stream_age_next;

  assign stall = peak_wdma_valid && !wdma_peak_ready;
  assign handoff = u_peak.handoff;
  assign record_load = u_peak.record_load;
  assign stream_age_next = (stall || stream_age_q == COUNT_MAX) ? stream_age_q : stream_age_q + 1'b1;

  always_ff @(posedge clk) begin
    if (init_q) begin
      stream_open_q <= 1'b0;
      fit_open_q    <= 1'b0;
      stream_age_q  <= '0;
      fit_age_q     <= '0;
      ready_open_q  <= 1'b0;
      ready_wait_q  <= '0;
    end else begin
      if (first) begin
        stream_open_q <= 1'b1;
        stream_age_q  <= stall ? '0 : COUNT_W'(1);
      end else if (handoff) begin
        stream_open_q <= 1'b0;
      end else if (stream_open_q) begin
        stream_age_q <= stream_age_next;
      end

      if (handoff) begin
        fit_open_q <= 1'b1;
        fit_age_q  <= stream_age_next;
      end else if (record_load) begin
        fit_open_q <= 1'b0;
      end else if (fit_open_q && !stall && fit_age_q != COUNT_MAX) begin
        fit_age_q <= fit_age_q + 1'b1;
      end

      if (first) begin
        ready_open_q <= 1'b1;
        ready_wait_q <= stall ? '0 : COUNT_W'(1);
      end else if (ready_open_q && peak_norm_ready) begin
        ready_open_q <= 1'b0;
      end else if (ready_open_q && !stall && ready_wait_q != COUNT_MAX) begin
        ready_wait_q <= ready_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!init_q) begin
      // Ready is back at most READY_BOUND cycles after the first beat
      if (ready_open_q) begin
        assert (int'(ready_wait_q) <= READY_BOUND);
      end

      // The record is offered at most RECORD_BOUND cycles after the first beat
      if (record_load) begin
        assert (fit_open_q && int'(fit_age_q) + 1 <= RECORD_BOUND);
      end
      if (fit_open_q) begin
        assert (int'(fit_age_q) + 1 <= RECORD_BOUND);
      end
      if (stream_open_q) begin
        assert (int'(stream_age_q) + 1 <= RECORD_BOUND);
      end
    end
  end

  // Both bounds are reached exactly
  always_ff @(posedge clk) begin
    if (!init_q) begin
      cover (ready_open_q && peak_norm_ready && int'(ready_wait_q) == READY_BOUND);
      cover (record_load && int'(fit_age_q) + 1 == RECORD_BOUND);
    end
  end

endmodule
