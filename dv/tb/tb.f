+incdir+dv/tb
dv/checkers/pst_fifo_checker.sv
dv/checkers/pst_fifo_bind.sv
dv/checkers/pst_csr_checker.sv
dv/checkers/pst_csr_bind.sv
dv/checkers/pst_rdma_checker.sv
dv/checkers/pst_rdma_bind.sv
dv/checkers/pst_band_checker.sv
dv/checkers/pst_band_bind.sv
dv/checkers/pst_corr_checker.sv
dv/checkers/pst_corr_bind.sv
dv/checkers/pst_wstat_checker.sv
dv/checkers/pst_wstat_bind.sv
dv/checkers/pst_norm_checker.sv
dv/checkers/pst_norm_bind.sv
dv/checkers/pst_peak_checker.sv
dv/checkers/pst_peak_bind.sv
dv/checkers/pst_wdma_checker.sv
dv/checkers/pst_wdma_bind.sv
dv/checkers/pst_top_checker.sv
dv/checkers/pst_latency_checker.sv
dv/checkers/pst_top_bind.sv
dv/checkers/pst_latency_bind.sv
dv/tb/pst_tb_pkg.sv
dv/tb/pst_tb_apb_driver.sv
dv/tb/pst_tb_axi_memory.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
