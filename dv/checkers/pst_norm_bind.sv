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
    .ek_valid_s3    (stage_valid_q[3]),
    .ek_mantissa_s3 (ek_mantissa_s3),
    .ek_shift_s3    (ek_shift_s3),
    .ek_zero_s3     (ek_zero_s[3])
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
    .ek_mantissa_s3       (norm_lane_ek_mantissa_s3),
    .ek_shift_s3          (norm_lane_ek_shift_s3),
    .ek_zero_s3           (norm_lane_ek_zero_s3),
    .es_mantissa_s3       (es_mantissa_s3),
    .es_shift_s3          (es_shift_s3),
    .es_zero_s3           (es_zero_s3),
    .num_s2               (num_s2),
    .magnitude_s3         (magnitude_s3),
    .negative_s3          (negative_s3),
    .numerator_s4         (numerator_s4),
    .scaled_s6            (scaled_s6),
    .seed_s7              (seed_s7),
    .scaled_s7            (scaled_s[7]),
    .t_s11                (t_s11),
    .seed_low_s11         (seed_low_s[11]),
    .root_s13             (root_s13),
    .numerator_s13        (numerator_s[13]),
    .scale_s15            (scale_s15),
    .lane_norm_value_s16  (lane_norm_value_s16),
    .lane_norm_es_zero_s16(lane_norm_es_zero_s16)
);
