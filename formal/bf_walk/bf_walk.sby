# The receive-distance walk at full width, by induction of depth 1: the walk's carry-deferred
# halves equal the exact forms of the recurrence. That the exact forms give the rounded root is
# bf_walk_reference.sby.
[tasks]
walk

[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc bitwuzla

[script]
walk: read_slang -G PART=1 pst_bf_pkg.sv pst_bf_lane_walk.sv formal_bf_walk.sv --top formal_bf_walk
prep -flatten -top formal_bf_walk
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_lane_walk.sv
formal_bf_walk.sv
