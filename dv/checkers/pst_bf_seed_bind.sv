// Checker binding for pst_bf_seed
bind pst_bf_seed pst_bf_seed_checker #(
    .ELEMENTS(ELEMENTS)
) u_pst_bf_seed_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .csr_unit_start        (csr_unit_start),
    .seq_seed_group_valid  (seq_seed_group_valid),
    .seed_seq_group_ready  (seed_seq_group_ready),
    .seed_seq_idle         (seed_seq_idle),
    .seed_lane_seed_valid  (seed_lane_seed_valid),
    .seed_lane_seed_element(seed_lane_seed_element),
    .seed_lane_seed        (seed_lane_seed),
    .seed_seq_setup_valid  (seed_seq_setup_valid)
);
