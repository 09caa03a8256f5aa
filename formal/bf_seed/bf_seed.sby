# Seed delivery bound of pst_bf_seed at 16 elements (two RAMs of 8 lanes) and 256-sample bands,
# by induction of depth 50. A group's whole life from its take to the next ready is 47 cycles, so
# a window of 50 cycles that keeps the properties holds no state that an earlier take did not set.
[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 50
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang pst_bf_pkg.sv pst_bf_seed_offset.sv pst_bf_seed_square.sv pst_bf_seed_root.sv pst_bf_seed_recip.sv pst_bf_seed.sv formal_bf_seed.sv --top formal_bf_seed
prep -flatten -top formal_bf_seed
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_seed_offset.sv
../../rtl/pst_bf_seed_square.sv
../../rtl/pst_bf_seed_root.sv
../../rtl/pst_bf_seed_recip.sv
../../rtl/pst_bf_seed.sv
formal_bf_seed.sv
