rtl/pst_pkg.sv
rtl/pst_fifo.sv
rtl/pst_wdma.sv
dv/checkers/pst_fifo_checker.sv
dv/checkers/pst_fifo_bind.sv
dv/checkers/pst_wdma_checker.sv
dv/checkers/pst_wdma_bind.sv
dv/unit/wdma/tb_wdma.sv
