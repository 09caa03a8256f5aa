// Normalization unit: four NCC lanes and the shared kernel energy
//
// Each drain beat carries four candidates, which the lanes turn into lane values with a fixed
// latency of 26 cycles and no stall. Ek is formed once per beat in its own six-stage pipe, which
// ends in one copy for each lane, and meets the lanes at their energy product. A small control pipe carries the beat's framing and
// point descriptor alongside, and the corr handshake is held off while any beat is in flight.
module pst_norm
  import pst_pkg::NORM_LANES, pst_pkg::NORM_LATENCY, pst_pkg::LANE_W, pst_pkg::ENERGY_W,
      pst_pkg::pst_point_t, pst_pkg::pst_corr_beat_t, pst_pkg::pst_wstat_beat_t,
      pst_pkg::pst_lane_beat_t;
#(
    // Samples in a window, KERNEL_SAMPLES x KERNEL_LINES
    parameter int unsigned WINDOW_SIZE = pst_pkg::WINDOW_SIZE
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            corr_norm_valid,
    input  pst_corr_beat_t  corr_norm_beat,
    input  pst_wstat_beat_t wstat_norm_beat,
    output logic            norm_corr_ready,
    output logic            norm_peak_valid,
    output pst_lane_beat_t  norm_peak_beat,
    input  logic            peak_norm_ready,
    output logic            norm_csr_idle
);

  localparam int unsigned EK_STAGE = 6;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [NORM_LANES-1:0] valid;
    pst_point_t            point;
  } beat_control_t;

  logic          [NORM_LATENCY-1:0]             stage_enable;
  logic          [  NORM_LATENCY:1]             stage_valid_q;
  beat_control_t                                control_s        [       1:NORM_LATENCY];
  logic                                         ek_zero_s        [EK_STAGE:NORM_LATENCY];
  logic          [  NORM_LANES-1:0][ENERGY_W-1:0] ek_mantissa_s6;
  logic          [             5:0]             ek_shift_s6;
  logic          [  NORM_LANES-1:0][LANE_W-1:0] lane_value_s26;
  logic          [  NORM_LANES-1:0]             lane_es_zero_s26;
  logic                                         busy_next;
  logic                                         ready_q;
  logic                                         idle_q;

  // Stage valids, and the enables of the registers they feed
  assign stage_enable = {stage_valid_q[NORM_LATENCY-1:1], corr_norm_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= stage_enable;
    end
  end

  // Beat framing and descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s[1] <= '0;
    end else if (stage_enable[0]) begin
      control_s[1] <= '{
          first: corr_norm_beat.first,
          last: corr_norm_beat.last,
          valid: corr_norm_beat.valid,
          point: corr_norm_beat.point
      };
    end
  end

  for (genvar stage = 2; stage <= NORM_LATENCY; stage++) begin : g_control
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        control_s[stage] <= '0;
      end else if (stage_enable[stage-1]) begin
        control_s[stage] <= control_s[stage-1];
      end
    end
  end

  // Kernel energy, shared by the lanes
  pst_norm_energy #(
      .WINDOW_SIZE(WINDOW_SIZE),
      .COPIES     (NORM_LANES)
  ) u_energy (
      .clk                    (clk),
      .norm_energy_enable     (stage_enable[EK_STAGE-1:0]),
      .norm_energy_sum        ($signed(wstat_norm_beat.sk)),
      .norm_energy_square_sum (wstat_norm_beat.skk),
      .energy_norm_mantissa_s6(ek_mantissa_s6),
      .energy_norm_shift_s6   (ek_shift_s6),
      .energy_norm_zero_s6    (ek_zero_s[EK_STAGE])
  );

  for (genvar stage = EK_STAGE + 1; stage <= NORM_LATENCY; stage++) begin : g_ek_zero
    always_ff @(posedge clk) begin
      if (stage_enable[stage-1]) begin
        ek_zero_s[stage] <= ek_zero_s[stage-1];
      end
    end
  end

  // Lanes
  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_lane
    pst_norm_lane #(
        .WINDOW_SIZE(WINDOW_SIZE)
    ) u_lane (
        .clk                     (clk),
        .norm_lane_enable        (stage_enable),
        .norm_lane_sks           ($signed(corr_norm_beat.sks[lane])),
        .norm_lane_ss            ($signed(wstat_norm_beat.ss[lane])),
        .norm_lane_sss           (wstat_norm_beat.sss[lane]),
        .norm_lane_sk            ($signed(wstat_norm_beat.sk)),
        .norm_lane_ek_mantissa_s6(ek_mantissa_s6[lane]),
        .norm_lane_ek_shift_s6   (ek_shift_s6),
        .norm_lane_ek_zero_s6    (ek_zero_s[EK_STAGE]),
        .lane_norm_value_s26     (lane_value_s26[lane]),
        .lane_norm_es_zero_s26   (lane_es_zero_s26[lane])
    );
  end

  // Candidate beat to the peak unit
  assign norm_peak_valid = stage_valid_q[NORM_LATENCY];

  always_comb begin
    norm_peak_beat         = '0;
    norm_peak_beat.first   = control_s[NORM_LATENCY].first;
    norm_peak_beat.last    = control_s[NORM_LATENCY].last;
    norm_peak_beat.valid   = control_s[NORM_LATENCY].valid;
    norm_peak_beat.lane    = lane_value_s26;
    norm_peak_beat.es_zero = lane_es_zero_s26;
    norm_peak_beat.ek_zero = ek_zero_s[NORM_LATENCY];
    norm_peak_beat.point   = control_s[NORM_LATENCY].point;
  end

  // A beat entering now occupies stage 1 next cycle, so the occupancy is taken from the enables.
  // The ready copy may lag peak_norm_ready by a cycle, which is safe because the peak unit only
  // drops its ready after a first beat, and that beat has masked this one well before.
  assign busy_next = |stage_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      idle_q  <= 1'b1;
    end else begin
      ready_q <= peak_norm_ready && !busy_next;
      idle_q  <= !busy_next;
    end
  end

  assign norm_corr_ready = ready_q;
  assign norm_csr_idle   = idle_q;

endmodule
