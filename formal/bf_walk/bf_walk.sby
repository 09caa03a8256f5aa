# The receive-distance walk at full width against the rounded root, by induction of depth 1 in
# two parts: the exact forms against the reference root, and the walk's halves against the forms
[tasks]
walk
reference

[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc bitwuzla

[script]
reference: read_slang -G PART=0 pst_bf_pkg.sv pst_bf_lane_walk.sv formal_bf_walk.sv --top formal_bf_walk
walk: read_slang -G PART=1 pst_bf_pkg.sv pst_bf_lane_walk.sv formal_bf_walk.sv --top formal_bf_walk
prep -flatten -top formal_bf_walk
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_lane_walk.sv
formal_bf_walk.sv
