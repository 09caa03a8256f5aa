rtl/pst_bf_pkg.sv
rtl/pst_bf_lane_walk.sv
rtl/pst_bf_lane_product.sv
rtl/pst_bf_lane_prep.sv
rtl/pst_bf_lane_words.sv
rtl/pst_bf_lane_weight.sv
rtl/pst_bf_lane_token.sv
rtl/pst_bf_lane.sv
dv/checkers/pst_bf_lane_checker.sv
dv/checkers/pst_bf_lane_bind.sv
dv/checkers/pst_bf_lane_walk_checker.sv
dv/checkers/pst_bf_lane_walk_bind.sv
dv/bf/unit/lane/tb_lane.sv
