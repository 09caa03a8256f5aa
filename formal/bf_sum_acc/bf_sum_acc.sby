# Compound sums of pst_bf_sum_acc at the proof size of 8 lines and 16-sample bands, by induction
# of depth 6, one more than the five token stages from a read to its write data. The helpers tie
# the unit's registered requests to the harness's tokens, keep the depth parity alternating
# between tokens, place a held write in the cycle after its read, and hold the watched word's
# value in its bank or its holding register.
[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 6
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang pst_bf_pkg.sv pst_ram_sp.sv pst_bf_sum_acc.sv formal_bf_sum_acc.sv --top formal_bf_sum_acc
prep -flatten -top formal_bf_sum_acc
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_ram_sp.sv
../../rtl/pst_bf_sum_acc.sv
formal_bf_sum_acc.sv
