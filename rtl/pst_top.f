rtl/pst_pkg.sv
rtl/pst_reset_sync.sv
rtl/pst_ram_sp.sv
rtl/pst_fifo.sv
rtl/pst_product.sv
rtl/pst_rsqrt_table.sv
rtl/pst_csr_queue.sv
rtl/pst_csr.sv
rtl/pst_rdma_line.sv
rtl/pst_rdma.sv
rtl/pst_band_window.sv
rtl/pst_band_dispatch.sv
rtl/pst_band_load.sv
rtl/pst_band.sv
rtl/pst_corr_pe.sv
rtl/pst_corr_row.sv
rtl/pst_corr.sv
rtl/pst_wstat_row.sv
rtl/pst_wstat.sv
rtl/pst_norm_energy.sv
rtl/pst_norm_normalize.sv
rtl/pst_norm_sum.sv
rtl/pst_norm_lane.sv
rtl/pst_norm.sv
rtl/pst_peak_argmax.sv
rtl/pst_peak_divider.sv
rtl/pst_peak_fit.sv
rtl/pst_peak.sv
rtl/pst_wdma.sv
rtl/pst_top.sv
