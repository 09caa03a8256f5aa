// Checker binding for pst_bf_chbuf
bind pst_bf_chbuf pst_bf_chbuf_checker #(
    .ELEMENTS(ELEMENTS)
) u_pst_bf_chbuf_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rdma_chbuf_fill_valid(rdma_chbuf_fill_valid),
    .rdma_chbuf_fill      (rdma_chbuf_fill),
    .lane_chbuf_req_valid (lane_chbuf_req_valid),
    .lane_chbuf_req_half  (lane_chbuf_req_half),
    .chbuf_lane_req_ready (chbuf_lane_req_ready),
    .chbuf_lane_rsp_valid (chbuf_lane_rsp_valid)
);
