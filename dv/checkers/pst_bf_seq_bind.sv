// Checker binding for pst_bf_seq
bind pst_bf_seq pst_bf_seq_checker #(
    .BAND_LENGTH(BAND_SAMPLES)
) u_pst_bf_seq_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_unit_job        (csr_unit_job),
    .csr_unit_start      (csr_unit_start),
    .seq_unit_abort      (seq_unit_abort),
    .seq_csr_done        (seq_csr_done),
    .seq_rdma_load_valid (seq_rdma_load_valid),
    .rdma_seq_load_ready (rdma_seq_load_ready),
    .seq_rdma_load       (seq_rdma_load),
    .rdma_seq_load_done  (rdma_seq_load_done),
    .rdma_seq_idle       (rdma_seq_idle),
    .seq_seed_group_valid(seq_seed_group_valid),
    .seed_seq_group_ready(seed_seq_group_ready),
    .seq_seed_group      (seq_seed_group),
    .seed_seq_idle       (seed_seq_idle),
    .seq_lane_next_valid (seq_lane_next_valid),
    .seq_lane_token      (seq_lane_token),
    .seq_sum_token       (seq_sum_token),
    .sum_seq_idle        (sum_seq_idle),
    .wdma_seq_credit     (wdma_seq_credit),
    .wdma_seq_idle       (wdma_seq_idle)
);
