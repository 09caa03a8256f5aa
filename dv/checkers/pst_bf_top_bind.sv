// Checker bindings of pst_bf_top, its sequencer probe and its lane groups
bind pst_bf_top pst_bf_top_checker u_pst_bf_top_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .irq        (irq),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_arid   (axi_arid),
    .axi_araddr (axi_araddr),
    .axi_arlen  (axi_arlen),
    .axi_arsize (axi_arsize),
    .axi_arburst(axi_arburst),
    .axi_arcache(axi_arcache),
    .axi_arprot (axi_arprot),
    .axi_rvalid (axi_rvalid),
    .axi_rready (axi_rready),
    .axi_rid    (axi_rid),
    .axi_rdata  (axi_rdata),
    .axi_rresp  (axi_rresp),
    .axi_rlast  (axi_rlast),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_awid   (axi_awid),
    .axi_awaddr (axi_awaddr),
    .axi_awlen  (axi_awlen),
    .axi_awsize (axi_awsize),
    .axi_awburst(axi_awburst),
    .axi_awcache(axi_awcache),
    .axi_awprot (axi_awprot),
    .axi_wvalid (axi_wvalid),
    .axi_wready (axi_wready),
    .axi_wdata  (axi_wdata),
    .axi_wstrb  (axi_wstrb),
    .axi_wlast  (axi_wlast),
    .axi_bvalid (axi_bvalid),
    .axi_bready (axi_bready),
    .axi_bid    (axi_bid),
    .axi_bresp  (axi_bresp)
);

// Token and completion counts of the sequencer
bind pst_bf_seq pst_bf_seq_probe #(
    .TOKEN_W($bits(seq_lane_token))
) u_pst_bf_seq_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_lane_token(seq_lane_token),
    .seq_csr_done  (seq_csr_done)
);

// Distribution stages of the lane groups
bind pst_bf_dist pst_bf_top_dist_checker #(
    .GROUP   (GROUP),
    .ELEMENTS(ELEMENTS),
    .LANES   (LANES)
) u_pst_bf_top_dist_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .csr_unit_job          (csr_unit_job),
    .dist_lane_job         (dist_lane_job),
    .csr_unit_start        (csr_unit_start),
    .dist_lane_start       (dist_lane_start),
    .seed_lane_seed_valid  (seed_lane_seed_valid),
    .seed_lane_seed_element(seed_lane_seed_element),
    .seed_lane_seed        (seed_lane_seed),
    .dist_lane_seed_valid  (dist_lane_seed_valid),
    .dist_lane_seed_element(dist_lane_seed_element),
    .dist_lane_seed        (dist_lane_seed),
    .seq_lane_next_valid   (seq_lane_next_valid),
    .seq_lane_next         (seq_lane_next),
    .seq_lane_token        (seq_lane_token),
    .dist_lane_next_valid  (dist_lane_next_valid),
    .dist_lane_next        (dist_lane_next),
    .dist_lane_token       (dist_lane_token),
    .lane_dist_ready       (lane_dist_ready),
    .dist_seq_ready        (dist_seq_ready)
);
