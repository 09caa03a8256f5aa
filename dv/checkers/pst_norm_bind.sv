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
    .ek_valid_s5    (stage_valid_q[5]),
    .ek_mantissa_s5 (ek_mantissa_s5),
    .ek_shift_s5    (ek_shift_s5),
    .ek_zero_s5     (ek_zero_s[5])
);

// Step-by-step check of every lane
bind pst_norm_lane pst_norm_lane_checker #(
    .WINDOW_SIZE(WINDOW_SIZE)
) u_pst_norm_lane_checker (
    .clk                  (clk),
    .norm_lane_enable     (norm_lane_enable),
    .norm_lane_sks        (norm_lane_sks),
    .norm_lane_ss         (norm_lane_ss),
    .norm_lane_sss        (norm_lane_sss),
    .norm_lane_sk         (norm_lane_sk),
    .ek_mantissa_s5       (norm_lane_ek_mantissa_s5),
    .ek_shift_s5          (norm_lane_ek_shift_s5),
    .ek_zero_s5           (norm_lane_ek_zero_s5),
    .es_mantissa_s5       (es_mantissa_s5),
    .es_shift_s5          (es_shift_s5),
    .es_zero_s5           (es_zero_s5),
    .num_s4               (num_s4),
    .num_s5               (num_s5),
    .magnitude_s6         (magnitude_s6),
    .numerator_s7         (numerator_s[7]),
    .scaled_s8            (scaled_s8),
    .seed_s10             (seed_s[10]),
    .scaled_s10           (scaled_s[10]),
    .t_s17                (~t_inverted_s17),
    .seed_s17             (seed_s[17]),
    .root_s20             (root_s20),
    .numerator_s20        (numerator_s[20]),
    .scale                (scale_product[47:26]),
    .lane_norm_value_s24  (lane_norm_value_s24),
    .lane_norm_es_zero_s24(lane_norm_es_zero_s24)
);
