// Checker binding for pst_bf_sum
bind pst_bf_sum pst_bf_sum_checker #(
    .LATENCY     (STAGE_OUT),
    .READ_STAGE  (STAGE_READ),
    .WRITE_STAGE (STAGE_SUM),
    .BAND_SAMPLES(BAND_SAMPLES),
    .MAX_LINES   (MAX_LINES),
    .ELEMENTS    (ELEMENTS)
) u_pst_bf_sum_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_unit_start         (csr_unit_start),
    .seq_sum_token          (seq_sum_token),
    .sum_wdma_out           (sum_wdma_out),
    .sum_seq_idle           (sum_seq_idle),
    .sum_csr_overflow_count (sum_csr_overflow_count),
    .sum_csr_saturated_count(sum_csr_saturated_count),
    .lane_sum_product       (lane_sum_product),
    .acc_value              (acc_value),
    .sum_value              (sum_q),
    .acc_write_valid        (u_acc.sum_acc_write_valid),
    .acc_write_group        (u_acc.sum_acc_write_group),
    .acc_write_depth        (u_acc.sum_acc_write_depth)
);

// Accumulator contents against a shadow copy
bind pst_bf_sum_acc pst_bf_sum_acc_checker #(
    .BAND_SAMPLES(BAND_SAMPLES),
    .MAX_LINES   (MAX_LINES)
) u_pst_bf_sum_acc_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .sum_acc_clear      (sum_acc_clear),
    .sum_acc_read_valid (sum_acc_read_valid),
    .sum_acc_read_group (sum_acc_read_group),
    .sum_acc_read_depth (sum_acc_read_depth),
    .acc_sum_value      (acc_sum_value),
    .sum_acc_write_valid(sum_acc_write_valid),
    .sum_acc_write_group(sum_acc_write_group),
    .sum_acc_write_depth(sum_acc_write_depth),
    .sum_acc_write_data (sum_acc_write_data)
);
