# The walk's carry-deferred halves against the exact forms at full width, by induction of depth 1.
# The forms' pick and range are assumed here, and the reference proof in bf_walk_reference.sby
# shows that they hold under the geometry.
[tasks]
walk

[options]
vcd_sim on
mode prove
depth 1
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang pst_bf_pkg.sv pst_bf_lane_walk.sv formal_bf_walk_pkg.sv formal_bf_walk.sv --top formal_bf_walk
prep -flatten -top formal_bf_walk
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_lane_walk.sv
formal_bf_walk_pkg.sv
formal_bf_walk.sv
