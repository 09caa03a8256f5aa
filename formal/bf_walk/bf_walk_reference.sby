# The exact forms of the walk's recurrence pick the rounded root of the running radicand and stay
# within 2^24, by induction of depth 1 at full width
[tasks]
reference

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
reference: read_slang -G PART=0 pst_bf_pkg.sv pst_bf_lane_walk.sv formal_bf_walk.sv --top formal_bf_walk
prep -flatten -top formal_bf_walk
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_lane_walk.sv
formal_bf_walk.sv
