rtl/pst_pkg.sv
rtl/pst_csr_queue.sv
rtl/pst_csr.sv
dv/checkers/pst_csr_checker.sv
dv/checkers/pst_csr_bind.sv
dv/unit/csr/tb_csr.sv
