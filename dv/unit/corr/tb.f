rtl/pst_pkg.sv
rtl/pst_corr_pe.sv
rtl/pst_corr_row.sv
rtl/pst_corr.sv
rtl/pst_wstat_row.sv
rtl/pst_wstat.sv
dv/checkers/pst_corr_checker.sv
dv/checkers/pst_corr_bind.sv
dv/checkers/pst_wstat_checker.sv
dv/checkers/pst_wstat_bind.sv
dv/unit/corr/tb_corr.sv
