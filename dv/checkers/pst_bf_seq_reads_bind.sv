// Completion against the lanes' word reads, bound at the top
bind pst_bf_top pst_bf_seq_reads_checker #(
    .ELEMENTS(ELEMENTS)
) u_pst_bf_seq_reads_checker (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .seq_csr_done        (seq_csr_done),
    .lane_chbuf_req_valid(lane_chbuf_req_valid),
    .chbuf_lane_req_ready(chbuf_lane_req_ready),
    .chbuf_lane_rsp_valid(chbuf_lane_rsp_valid)
);
