// Proof harness of pst_norm: fixed latency, no stall and the masked ready
//
// The lanes and the kernel energy are cut away, so only the control pipe and the ready logic
// remain. A shift register of NORM_LATENCY stages holds what entered, and the beat that leaves
// must be the one that entered exactly NORM_LATENCY cycles before, whatever the peak ready does.
module formal_norm
  import pst_pkg::NORM_LATENCY, pst_pkg::NORM_LANES, pst_pkg::pst_point_t,
    pst_pkg::pst_corr_beat_t, pst_pkg::pst_wstat_beat_t, pst_pkg::pst_lane_beat_t;
(
    input logic            clk,
    input logic            corr_norm_valid,
    input pst_corr_beat_t  corr_norm_beat,
    input pst_wstat_beat_t wstat_norm_beat,
    input logic            peak_norm_ready
);

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [NORM_LANES-1:0] lanes;
    pst_point_t            point;
  } beat_t;

  logic           rst_n;
  logic           norm_corr_ready;
  logic           norm_peak_valid;
  pst_lane_beat_t norm_peak_beat;
  logic           norm_csr_idle;

  pst_norm u_norm (
      .clk            (clk),
      .rst_n          (rst_n),
      .corr_norm_valid(corr_norm_valid),
      .corr_norm_beat (corr_norm_beat),
      .wstat_norm_beat(wstat_norm_beat),
      .norm_corr_ready(norm_corr_ready),
      .norm_peak_valid(norm_peak_valid),
      .norm_peak_beat (norm_peak_beat),
      .peak_norm_ready(peak_norm_ready),
      .norm_csr_idle  (norm_csr_idle)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // What entered, one stage per cycle
  beat_t history_q    [1:NORM_LATENCY];
  logic  peak_ready_q;
  logic  left_q;
  logic  occupied;

  always_ff @(posedge clk) begin
    if (init_q) begin
      history_q    <= '{default: '0};
      peak_ready_q <= 1'b0;
      left_q       <= 1'b0;
    end else begin
      history_q[1] <= '{
          valid: corr_norm_valid,
          first: corr_norm_beat.first,
          last: corr_norm_beat.last,
          lanes: corr_norm_beat.valid,
          point: corr_norm_beat.point
      };
      for (int stage = 2; stage <= NORM_LATENCY; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
      peak_ready_q <= peak_norm_ready;
      left_q       <= norm_peak_valid && norm_peak_beat.last;
    end
  end

  // A beat that entered in the last NORM_LATENCY cycles, counting the one leaving now
  always_comb begin
    occupied = 1'b0;
    for (int stage = 1; stage <= NORM_LATENCY; stage++) begin
      occupied = occupied || history_q[stage].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!init_q) begin
      // Each beat leaves exactly NORM_LATENCY cycles after it entered, with its framing
      assert (norm_peak_valid == history_q[NORM_LATENCY].valid);
      if (norm_peak_valid) begin
        assert (norm_peak_beat.first == history_q[NORM_LATENCY].first);
        assert (norm_peak_beat.last == history_q[NORM_LATENCY].last);
        assert (norm_peak_beat.valid == history_q[NORM_LATENCY].lanes);
        assert (norm_peak_beat.point == history_q[NORM_LATENCY].point);
      end

      // Ready is the peak ready of the cycle before, masked while a beat is occupied the lanes
      assert (norm_corr_ready == (peak_ready_q && !occupied));
      assert (norm_csr_idle == !occupied);
    end
  end

  // A whole drain passes and ready comes back
  always_ff @(posedge clk) begin
    if (!init_q) begin
      cover (norm_peak_valid && norm_peak_beat.last && !norm_peak_beat.first);
      cover (norm_corr_ready && left_q);
    end
  end

endmodule
