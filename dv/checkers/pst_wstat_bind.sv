// Checker binding for pst_wstat
bind pst_wstat pst_wstat_checker #(
    .ARRAY_ROWS    (ARRAY_ROWS),
    .ARRAY_COLS    (ARRAY_COLS),
    .KERNEL_SAMPLES(KERNEL_SAMPLES),
    .KERNEL_LINES  (KERNEL_LINES)
) u_pst_wstat_checker (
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
    .corr_wstat_capture  (corr_wstat_capture),
    .corr_wstat_shift    (corr_wstat_shift),
    .wstat_norm_beat     (wstat_norm_beat),
    .seg_done_q          (seg_done_q),
    .kern_done_q         (kern_done_q),
    .transfer            (transfer),
    .buffer_busy_q       (buffer_busy_q),
    .wstat_row_subtract  (wstat_row_subtract_q),
    .wstat_row_add       (wstat_row_add_q),
    .wstat_row_restart   (wstat_row_restart_q),
    .wstat_row_first_word(wstat_row_first_word_q),
    .kern_restart_valid  (kern_restart_q && kern_valid_q[KERN_STAGE])
);
