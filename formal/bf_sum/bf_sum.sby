# Fixed latency of pst_bf_sum from the lanes' products to the accumulator write, at 4 elements,
# 16-sample bands and 8 lines, by induction of depth 22. The accumulator's read value is cut free,
# so the properties hold for any value it returns, and what remains is a pipeline without feedback
# in which every register the properties read is set by the last 20 tokens. No helper is needed.
[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 22
timeout 600

[engines]
smtbmc yices

[script]
read_slang pst_bf_pkg.sv pst_ram_sp.sv pst_bf_sum_group.sv pst_bf_sum_tree.sv pst_bf_sum_acc.sv pst_bf_sum.sv formal_bf_sum.sv --top formal_bf_sum
prep -flatten -top formal_bf_sum
cutpoint w:u_sum.acc_value
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_ram_sp.sv
../../rtl/pst_bf_sum_group.sv
../../rtl/pst_bf_sum_tree.sv
../../rtl/pst_bf_sum_acc.sv
../../rtl/pst_bf_sum.sv
formal_bf_sum.sv
