dv/checkers/pst_bf_top_checker.sv
dv/checkers/pst_bf_top_dist_checker.sv
dv/checkers/pst_bf_top_bind.sv
-f dv/bf/tb/tb.f
