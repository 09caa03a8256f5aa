// End-to-end timing of pst_top, on internal nets of the RTL
bind pst_top pst_latency_checker #(
    .AXI_ID_W(AXI_ID_W)
) u_pst_latency_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_unit_start      (csr_unit_start),
    .csr_unit_abort      (csr_unit_abort),
    .band_corr_beat      (band_corr_beat),
    .band_corr_line_valid(band_corr_line_valid),
    .band_corr_line      (band_corr_line),
    .peak_wdma_valid     (peak_wdma_valid),
    .peak_wdma_record    (peak_wdma_record),
    .wdma_peak_ready     (wdma_peak_ready),
    .axi_arvalid         (axi_arvalid),
    .axi_arready         (axi_arready),
    .axi_arid            (axi_arid),
    .axi_rvalid          (axi_rvalid),
    .axi_rready          (axi_rready),
    .axi_rid             (axi_rid),
    .axi_rlast           (axi_rlast),
    .axi_awvalid         (axi_awvalid),
    .axi_awready         (axi_awready),
    .axi_wvalid          (axi_wvalid),
    .axi_wready          (axi_wready),
    .axi_wlast           (axi_wlast),
    .axi_bvalid          (axi_bvalid),
    .axi_bready          (axi_bready)
);
