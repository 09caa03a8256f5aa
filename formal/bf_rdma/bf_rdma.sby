# Beats per burst, outstanding bursts and the stop of pst_bf_rdma at the proof size of 4 elements
# and 2-word windows, by induction. The helpers tie the unit's in-flight count to the bursts in
# its address slice and at the port, its registered beat to the port, and its stop flag to the
# errors and aborts the harness saw.
[tasks]
prove
abort

[options]
vcd_sim on
prove: mode prove
prove: depth 4
abort: mode prove
abort: depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G ABORT=0 pst_bf_pkg.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_rdma.sv formal_bf_rdma.sv --top formal_bf_rdma
abort: read_slang -G ABORT=1 pst_bf_pkg.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_rdma.sv formal_bf_rdma.sv --top formal_bf_rdma
prep -flatten -top formal_bf_rdma
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_slice.sv
../../rtl/pst_bf_stop.sv
../../rtl/pst_bf_rdma.sv
formal_bf_rdma.sv
