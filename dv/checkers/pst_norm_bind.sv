// Checker binding for pst_norm
bind pst_norm pst_norm_checker #(
    .LATENCY    (NORM_LATENCY),
    .WINDOW_SIZE(WINDOW_SIZE)
) u_pst_norm_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .corr_norm_valid(corr_norm_valid),
    .corr_norm_beat (corr_norm_beat),
    .wstat_norm_beat(wstat_norm_beat),
    .norm_corr_ready(norm_corr_ready),
    .norm_peak_valid(norm_peak_valid),
    .norm_peak_beat (norm_peak_beat),
    .peak_norm_ready(peak_norm_ready),
    .norm_csr_idle  (norm_csr_idle),
    .ek_valid_s6    (stage_valid_q[6]),
    .ek_mantissa_s6 (ek_mantissa_s6),
    .ek_shift_s6    (ek_shift_s6),
    .ek_zero_s6     (ek_zero_s[6])
);

// Step-by-step check of every lane. The lane has no reset port, so the checker takes the reset of
// pst_norm by an upward reference.
bind pst_norm_lane pst_norm_lane_checker #(
    .WINDOW_SIZE(WINDOW_SIZE)
) u_pst_norm_lane_checker (
    .clk                  (clk),
    .rst_n                (pst_norm.rst_n),
    .norm_lane_enable     (norm_lane_enable),
    .norm_lane_sks        (norm_lane_sks),
    .norm_lane_ss         (norm_lane_ss),
    .norm_lane_sss        (norm_lane_sss),
    .norm_lane_sk         (norm_lane_sk),
    .ek_mantissa_s6       (norm_lane_ek_mantissa_s6),
    .ek_shift_s6          (norm_lane_ek_shift_s6),
    .ek_zero_s6           (norm_lane_ek_zero_s6),
    .es_mantissa_s6       (es_mantissa_s6),
    .es_shift_s6          (es_shift_s6),
    .es_zero_s6           (es_zero_s6),
    .num_s5               (num_s5),
    .num_s6               (num_s6),
    .magnitude_s7         (magnitude_s7),
    .numerator_s8         (numerator_s[8]),
    .energy_row_s8        (energy_row_s8),
    .scaled_s10           (scaled_s10),
    .seed_s12             (seed_s[12]),
    .scaled_s12           (scaled_s[12]),
    .t_s19                (~t_inverted_s19),
    .seed_s19             (seed_s[19]),
    .root_s22             (root_s22),
    .numerator_s22        (numerator_s[22]),
    .scale                (scale_product[47:26]),
    .lane_norm_value_s26  (lane_norm_value_s26),
    .lane_norm_es_zero_s26(lane_norm_es_zero_s26)
);
