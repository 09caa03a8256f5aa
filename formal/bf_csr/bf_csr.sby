# pst_bf_csr at the proof size. The queue task proves by induction that no completion is written
# to a full completion queue or lost, whatever pushes are refused, and that a push is decided only
# on a current check. The helpers tie the queue pointers to the levels, the busy flag to the
# harness's job and the check's age to the bus. The range task starts from any staging value with
# the bus idle and needs three steps, because the check has two stages. It runs again with the
# full frame limits, because with at most 32 samples no frame can end exactly at 2^40, and there
# the reference forms its products as the unit does.
[tasks]
queues
range
range_frame

[options]
vcd_sim on
queues: mode prove
queues: depth 4
range: mode bmc
range: depth 3
range_frame: mode bmc
range_frame: depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
queues: read_slang pst_bf_pkg.sv pst_bf_csr_queue.sv pst_bf_csr.sv formal_bf_csr.sv --top formal_bf_csr
range: read_slang -G RANGE=1 pst_bf_pkg.sv pst_bf_csr_queue.sv pst_bf_csr.sv formal_bf_csr.sv --top formal_bf_csr
range_frame: read_slang -G RANGE=2 -G MAX_LINES=192 -G MAX_SAMPLES=2048 pst_bf_pkg.sv pst_bf_csr_queue.sv pst_bf_csr.sv formal_bf_csr.sv --top formal_bf_csr
prep -flatten -top formal_bf_csr
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_csr_queue.sv
../../rtl/pst_bf_csr.sv
formal_bf_csr.sv
