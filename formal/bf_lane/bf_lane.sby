# Fixed latency of pst_bf_lane from a depth token to its weighted products, at a window of 4 words
# with every input free, by induction of depth 14. The token pipeline has no feedback, so a window
# one longer than LANE_LATENCY that keeps the properties fixes every stage the properties read.
[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 14
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang pst_bf_pkg.sv pst_bf_lane_walk.sv pst_bf_lane_product.sv pst_bf_lane_prep.sv pst_bf_lane_words.sv pst_bf_lane_weight.sv pst_bf_lane_token.sv pst_bf_lane.sv formal_bf_lane.sv --top formal_bf_lane
prep -flatten -top formal_bf_lane
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_lane_walk.sv
../../rtl/pst_bf_lane_product.sv
../../rtl/pst_bf_lane_prep.sv
../../rtl/pst_bf_lane_words.sv
../../rtl/pst_bf_lane_weight.sv
../../rtl/pst_bf_lane_token.sv
../../rtl/pst_bf_lane.sv
formal_bf_lane.sv
