# Segment order and drain bound of pst_bf_wdma at the proof size, as bounded proofs of a whole
# job of one group of 1 to 4 lines and one 16-sample band, with AXI waits of one cycle. The harness
# asserts that every such job ends within 52 cycles of reset, so a depth of 54 covers the job from
# its start to its last response. A start after an idle unit sees the same control state as one
# after reset, because idle means that the slices, the burst queue and the walkers are empty and
# the start clears the rest. Jobs of two groups or two bands took over 5 minutes at the depth they
# need, so their order is checked by the write manager's checker in simulation only.
[tasks]
group
group_abort

[options]
mode bmc
depth 54

[engines]
abc bmc3

[script]
group: read_slang -G ABORT=0 -G BANDS=1 -G MAX_LINES=4 pst_bf_pkg.sv pst_ram_sp.sv pst_fifo.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_wdma.sv formal_bf_wdma.sv --top formal_bf_wdma
group_abort: read_slang -G ABORT=1 -G BANDS=1 -G MAX_LINES=4 pst_bf_pkg.sv pst_ram_sp.sv pst_fifo.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_wdma.sv formal_bf_wdma.sv --top formal_bf_wdma
prep -flatten -top formal_bf_wdma
memory_map
async2sync
dffunmap
techmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_ram_sp.sv
../../rtl/pst_fifo.sv
../../rtl/pst_bf_slice.sv
../../rtl/pst_bf_stop.sv
../../rtl/pst_bf_wdma.sv
formal_bf_wdma.sv
