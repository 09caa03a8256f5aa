// Checker binding for pst_peak
bind pst_peak pst_peak_checker #(
    .ARRAY_ROWS(ARRAY_ROWS),
    .ARRAY_COLS(ARRAY_COLS)
) u_pst_peak_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .norm_peak_valid  (norm_peak_valid),
    .norm_peak_beat   (norm_peak_beat),
    .peak_norm_ready  (peak_norm_ready),
    .peak_wdma_valid  (peak_wdma_valid),
    .peak_wdma_record (peak_wdma_record),
    .wdma_peak_ready  (wdma_peak_ready),
    .peak_csr_idle    (peak_csr_idle),
    .fit_start        (fit_start_q),
    .fit_edge_axial   (fit_edge_q[0]),
    .fit_edge_lateral (fit_edge_q[1]),
    .fit_center       (fit_center_q),
    .fit_axial_minus  (fit_minus_q[0]),
    .fit_axial_plus   (fit_plus_q[0]),
    .fit_lateral_minus(fit_minus_q[1]),
    .fit_lateral_plus (fit_plus_q[1]),
    .argmax_done      (best_done),
    .argmax_value     (best_value),
    .argmax_row       (best_row),
    .argmax_col       (best_col),
    .argmax_index     (best_index),
    .argmax_es_zero   (best_es_zero)
);
