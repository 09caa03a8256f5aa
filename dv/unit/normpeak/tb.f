rtl/pst_pkg.sv
rtl/pst_ram_sp.sv
rtl/pst_rsqrt_table.sv
rtl/pst_product.sv
rtl/pst_norm_normalize.sv
rtl/pst_norm_sum.sv
rtl/pst_norm_energy.sv
rtl/pst_norm_lane.sv
rtl/pst_norm.sv
rtl/pst_peak_argmax.sv
rtl/pst_peak_divider.sv
rtl/pst_peak_fit.sv
rtl/pst_peak.sv
dv/checkers/pst_norm_checker.sv
dv/checkers/pst_norm_bind.sv
dv/checkers/pst_peak_checker.sv
dv/checkers/pst_peak_bind.sv
dv/unit/normpeak/tb_normpeak.sv
