// Half ownership checker binding for pst_bf_seq
bind pst_bf_seq pst_bf_seq_half_checker u_pst_bf_seq_half_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_rdma_load      (seq_rdma_load),
    .seq_lane_next      (seq_lane_next),
    .seq_lane_token     (seq_lane_token),
    .csr_unit_start     (csr_unit_start),
    .seq_rdma_load_valid(seq_rdma_load_valid),
    .rdma_seq_load_ready(rdma_seq_load_ready),
    .rdma_seq_load_done (rdma_seq_load_done),
    .seq_lane_next_valid(seq_lane_next_valid)
);
