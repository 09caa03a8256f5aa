// Assertions for pst_norm: drain framing, kernel energy, fixed latency, lane values, ready and idle
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_norm_checker #(
    parameter int unsigned LATENCY = 16,
    parameter int unsigned WINDOW_SIZE = 120
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             corr_norm_valid,
    input pst_pkg::pst_corr_beat_t                          corr_norm_beat,
    // Only Sk and Skk are checked here, for Ek and for being constant over a point
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_pkg::pst_wstat_beat_t                         wstat_norm_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             norm_corr_ready,
    input logic                                             norm_peak_valid,
    input pst_pkg::pst_lane_beat_t                          norm_peak_beat,
    input logic                                             peak_norm_ready,
    input logic                                             norm_csr_idle,
    input logic                                             ek_valid_s6,
    input logic [pst_pkg::NORM_LANES-1:0][pst_pkg::ENERGY_W-1:0] ek_mantissa_s6,
    input logic                     [                  5:0] ek_shift_s6,
    input logic                                             ek_zero_s6
);

  import pst_pkg::*;

  localparam logic signed [LANE_W-1:0] LANE_MAX = LANE_W'(1) << LANE_FRAC;

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [NORM_LANES-1:0] lanes;
    pst_point_t            point;
  } beat_t;

  beat_t       history_q   [LATENCY];
  longint      ek_expected;
  int unsigned inside_q;
  logic        drain_q;

  // Beats in flight, and what entered LATENCY cycles ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        history_q[stage] <= '0;
      end
      inside_q <= 0;
      drain_q  <= 1'b0;
    end else begin
      history_q[0] <= '{
          valid: corr_norm_valid,
          first: corr_norm_beat.first,
          last: corr_norm_beat.last,
          lanes: corr_norm_beat.valid,
          point: corr_norm_beat.point
      };
      for (int stage = 1; stage < LATENCY; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
      inside_q <= inside_q + 32'(corr_norm_valid) - 32'(norm_peak_valid);
      if (corr_norm_valid) begin
        drain_q <= !corr_norm_beat.last;
      end
    end
  end

  assign ek_expected = longint'(WINDOW_SIZE) * longint'(wstat_norm_beat.skk) - longint'($signed(
      wstat_norm_beat.sk
  )) * longint'($signed(
      wstat_norm_beat.sk
  ));

  // Kernel energy, shared by the lanes, in every lane's copy
  for (genvar copy = 0; copy < NORM_LANES; copy++) begin : g_kernel_energy
    a_kernel_energy :
    assert property (@(posedge clk) disable iff (!rst_n) ek_valid_s6 |-> ek_zero_s6 == ($past(
        ek_expected, 6
    ) == 0) && (ek_zero_s6 || (longint'(ek_mantissa_s6[copy] >> ek_shift_s6) == $past(
        ek_expected, 6
    ) && ek_mantissa_s6[copy][ENERGY_W-1])));
  end

  // Drain framing
  a_first_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    corr_norm_valid && corr_norm_beat.first |-> norm_corr_ready);

  a_first_only_between_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    corr_norm_valid |-> corr_norm_beat.first == !drain_q);

  a_drain_without_gaps :
  assert property (@(posedge clk) disable iff (!rst_n) drain_q |-> corr_norm_valid);

  a_kernel_sums_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    corr_norm_valid && !corr_norm_beat.first |->
      $stable(
      wstat_norm_beat.sk
  ) && $stable(
      wstat_norm_beat.skk
  ));

  // Fixed latency, framing passed through
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    norm_peak_valid == history_q[LATENCY-1].valid);

  a_framing_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    norm_peak_valid |->
      norm_peak_beat.first == history_q[LATENCY-1].first
      && norm_peak_beat.last == history_q[LATENCY-1].last
      && norm_peak_beat.valid == history_q[LATENCY-1].lanes
      && norm_peak_beat.point == history_q[LATENCY-1].point);

  // Lane values
  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_lane
    a_lane_limited :
    assert property (@(posedge clk) disable iff (!rst_n)
      norm_peak_valid && norm_peak_beat.valid[lane] |->
        $signed(
        norm_peak_beat.lane[lane]
    ) <= LANE_MAX && $signed(
        norm_peak_beat.lane[lane]
    ) >= -LANE_MAX);

    a_zero_energy_gives_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      norm_peak_valid && norm_peak_beat.valid[lane]
        && (norm_peak_beat.es_zero[lane] || norm_peak_beat.ek_zero) |->
        norm_peak_beat.lane[lane] == '0);
  end

  // Ready and idle
  a_ready_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
    norm_corr_ready |-> peak_norm_ready && inside_q == 0);

  a_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) norm_csr_idle == (inside_q == 0));

endmodule
/* verilator lint_on SYNCASYNCNET */

// Step-by-step check of one NCC lane against the lane value definition, on every candidate. Each
// register of the lane is compared with the quantity it must hold, computed here from the lane's
// registers some stages earlier, so a wrong carry is caught even where it rarely reaches the value.
// A candidate takes 26 cycles through the lane, so some histories are longer than ten cycles
/* verilator lint_off TICKCOUNT */
module pst_norm_lane_checker #(
    parameter int unsigned WINDOW_SIZE = 120
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic        [pst_pkg::NORM_LATENCY-1:0] norm_lane_enable,
    input logic signed [       pst_pkg::SKS_W-1:0] norm_lane_sks,
    input logic signed [       pst_pkg::SUM_W-1:0] norm_lane_ss,
    input logic        [pst_pkg::SQUARE_SUM_W-1:0] norm_lane_sss,
    input logic signed [       pst_pkg::SUM_W-1:0] norm_lane_sk,
    input logic        [    pst_pkg::ENERGY_W-1:0] ek_mantissa_s6,
    input logic        [                      5:0] ek_shift_s6,
    input logic                                    ek_zero_s6,
    input logic        [    pst_pkg::ENERGY_W-1:0] es_mantissa_s6,
    input logic        [                      5:0] es_shift_s6,
    input logic                                    es_zero_s6,
    input logic signed [       pst_pkg::NUM_W-1:0] num_s5,
    input logic signed [       pst_pkg::NUM_W-1:0] num_s6,
    input logic        [       pst_pkg::NUM_W-2:0] magnitude_s7,
    input logic        [                     23:0] numerator_s8,
    input logic [1:0][2*pst_pkg::ENERGY_W-1:0]     energy_row_s8,
    input logic        [                     31:0] scaled_s10,
    input logic        [     pst_pkg::RSQRT_W-1:0] seed_s12,
    input logic        [                     31:0] scaled_s12,
    input logic        [                     32:0] t_s19,
    input logic        [     pst_pkg::RSQRT_W-1:0] seed_s19,
    input logic        [                     23:0] root_s22,
    input logic        [                     23:0] numerator_s22,
    input logic        [                     21:0] scale,
    input logic signed [      pst_pkg::LANE_W-1:0] lane_norm_value_s26,
    input logic                                    lane_norm_es_zero_s26
);

  import pst_pkg::*;

  typedef logic [127:0] wide_t;

  // Leading zeros of a value taken as a WIDTH-bit number
  function automatic int leading_zeros(input wide_t value, input int width);
    for (int bit_index = width - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) return width - 1 - bit_index;
    end
    return width;
  endfunction

  // T[e] = floor(2^16 / sqrt((512 + e + 0.5) / 2048) + 0.5), which double precision settles
  function automatic wide_t table_entry(input wide_t index);
    real ratio;
    ratio = (512.0 + real'(index) + 0.5) / 2048.0;
    return wide_t'($rtoi($floor(65536.0 / $sqrt(ratio) + 0.5)));
  endfunction

  // Even normalization of Ek x Es
  function automatic int even_shift(input wide_t product);
    return leading_zeros(product, 72) >> 1;
  endfunction

  // The lane value, step by step
  function automatic wide_t lane_value(input wide_t magnitude, input logic negative,
                                       input wide_t ek, input wide_t es);
    wide_t product, normalized, y0, u, t, h, y1, a24, p, v;
    int m, n, s;
    if (ek == 0 || es == 0 || magnitude == 0) return '0;
    product = ek * es;
    m = even_shift(product);
    normalized = product << (2 * m);
    y0 = table_entry((normalized >> 61) - 512);
    u = normalized >> 40;
    t = (u * y0 * y0) >> 32;
    h = (wide_t'(3) << 32) - t;
    y1 = (y0 * h) >> 19;
    n = leading_zeros(magnitude, 37);
    a24 = (magnitude << n) >> 13;
    p = a24 * (y1 >> 7);
    s = 26 + n - m;
    v = (p + (wide_t'(1) << (s - 1))) >> s;
    if (v > (wide_t'(1) << LANE_FRAC)) v = wide_t'(1) << LANE_FRAC;
    return negative ? -v : v;
  endfunction

  // The lane has no reset, so its checks take the reset of pst_norm. The stage enables past the
  // first are flops of that reset, so an enable of stage k means that a beat entered the lane k
  // cycles before and after the reset, and no $past below reaches back further than that.
  wide_t       ek;
  wide_t       es;
  wide_t       product;
  wide_t       mantissa_product;
  wide_t       magnitude;
  logic        nonzero;
  wide_t       num_expected;
  wide_t       es_expected;
  wide_t       numerator_expected;
  wide_t       scaled_expected;
  wide_t       seed_expected;
  wide_t       t_expected;
  wide_t       root_expected;
  wide_t       scale_expected;
  wide_t       lane_expected;

  // Quantities of the definition, each from the registers of one stage
  assign num_expected = wide_t'(WINDOW_SIZE) * wide_t'(norm_lane_sks)
                        - wide_t'(norm_lane_sk) * wide_t'(norm_lane_ss);
  assign es_expected = wide_t'(WINDOW_SIZE) * wide_t'(norm_lane_sss)
                       - wide_t'(norm_lane_ss) * wide_t'(norm_lane_ss);
  assign ek = wide_t'(ek_mantissa_s6) >> ek_shift_s6;
  assign es = wide_t'(es_mantissa_s6) >> es_shift_s6;
  assign product = ek * es;
  assign mantissa_product = wide_t'(ek_mantissa_s6) * wide_t'(es_mantissa_s6);
  assign magnitude = wide_t'(num_s6[NUM_W-1] ? -num_s6 : num_s6);
  assign nonzero = !ek_zero_s6 && !es_zero_s6 && num_s6 != '0;
  assign numerator_expected = (wide_t'(magnitude_s7) << leading_zeros(
      wide_t'(magnitude_s7), 37
  )) >> 13;
  assign scaled_expected = (product << (2 * even_shift(product))) >> 40;
  assign seed_expected = table_entry((wide_t'(scaled_s10) >> 21) - 512);
  assign t_expected = (wide_t'(scaled_s12) * wide_t'(seed_s12) * wide_t'(seed_s12)) >> 32;
  assign root_expected = wide_t'(seed_s19) * ((wide_t'(3) << 32) - wide_t'(t_s19)) >> 26;
  assign scale_expected = (wide_t'(numerator_s22) * wide_t'(root_s22)) >> 26;
  assign lane_expected = lane_value(magnitude, num_s6[NUM_W-1], ek, es);

  a_num :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[4]
  ) |-> num_s5 == NUM_W'($past(
      num_expected, 5
  )));

  a_energy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[5]
  ) |-> es_zero_s6 == ($past(
      es_expected, 6
  ) == '0) && (es_zero_s6 || (es == $past(
      es_expected, 6
  ) && es_mantissa_s6[ENERGY_W-1])));

  a_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[6]
  ) |-> magnitude_s7 == 37'($past(
      magnitude
  )));

  a_numerator :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[7]
  ) && $past(
      magnitude_s7
  ) != '0 |-> numerator_s8 == 24'($past(
      numerator_expected
  )));

  // The two rows of the split energy product add up to the whole product of the mantissas
  a_energy_rows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[7]
  ) |-> 72'(wide_t'(energy_row_s8[0]) + wide_t'(energy_row_s8[1])) == 72'($past(
      mantissa_product, 2
  )));

  a_normalized_product :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[9]
  ) && $past(
      nonzero, 4
  ) |-> scaled_s10 == 32'($past(
      scaled_expected, 4
  )));

  a_seed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[11]
  ) && $past(
      nonzero, 6
  ) |-> seed_s12 == RSQRT_W'($past(
      seed_expected, 2
  )) && seed_s12[RSQRT_W-1]);

  a_newton_t :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[18]
  ) && $past(
      nonzero, 13
  ) |-> t_s19 == 33'($past(
      t_expected, 7
  )));

  a_newton_root :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[21]
  ) && $past(
      nonzero, 16
  ) |-> root_s22 == 24'($past(
      root_expected, 3
  )));

  a_scale :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[23]
  ) && $past(
      nonzero, 18
  ) |-> scale == 22'($past(
      scale_expected, 2
  )));

  a_lane_value :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      norm_lane_enable[25]
  ) |-> lane_norm_value_s26 == LANE_W'($past(
      lane_expected, 20
  )) && lane_norm_es_zero_s26 == $past(
      es_zero_s6, 20
  ));

endmodule
/* verilator lint_on TICKCOUNT */
