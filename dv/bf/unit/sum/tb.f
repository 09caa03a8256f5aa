rtl/pst_bf_pkg.sv
rtl/pst_ram_sp.sv
rtl/pst_bf_sum_group.sv
rtl/pst_bf_sum_tree.sv
rtl/pst_bf_sum_acc.sv
rtl/pst_bf_sum.sv
dv/checkers/pst_bf_sum_checker.sv
dv/checkers/pst_bf_sum_bind.sv
dv/bf/unit/sum/tb_sum.sv
