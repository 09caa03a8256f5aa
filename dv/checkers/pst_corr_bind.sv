// Checker binding for pst_corr
bind pst_corr pst_corr_checker #(
    .ARRAY_ROWS    (ARRAY_ROWS),
    .ARRAY_COLS    (ARRAY_COLS),
    .KERNEL_SAMPLES(KERNEL_SAMPLES),
    .KERNEL_LINES  (KERNEL_LINES)
) u_pst_corr_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .band_corr_beat      (band_corr_beat),
    .band_corr_line_valid(band_corr_line_valid),
    .band_corr_line      (band_corr_line),
    .band_corr_seg_valid (band_corr_seg_valid),
    .band_corr_seg_index (band_corr_seg_index),
    .band_corr_seg_word  (band_corr_seg_word),
    .band_corr_kern_valid(band_corr_kern_valid),
    .band_corr_kern_index(band_corr_kern_index),
    .band_corr_kern_word (band_corr_kern_word),
    .corr_band_ready     (corr_band_ready),
    .corr_wstat_capture  (corr_wstat_capture),
    .corr_wstat_shift    (corr_wstat_shift),
    .corr_norm_valid     (corr_norm_valid),
    .corr_norm_beat      (corr_norm_beat),
    .norm_corr_ready     (norm_corr_ready),
    .corr_csr_idle       (corr_csr_idle),
    .acc_done_q          (acc_done_q),
    .drain_full_q        (drain_full_q),
    .valid_s2            (valid_s2),
    .restart_s2          (restart_s2),
    .last_s2             (last_s2)
);
