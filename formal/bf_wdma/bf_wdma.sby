# Segment order and drain bound of pst_bf_wdma at the proof size of 16-sample bands, with AXI waits
# of one cycle. The group tasks are bounded proofs of a whole job of one group of 1 to 4 lines and
# one band, with and without aborts. The harness asserts that every such job ends within 52 cycles
# of reset, so a depth of 54 covers the job from its start to its last response. A start after an
# idle unit sees the same control state as one after reset, because idle means that the slices,
# the burst queue and the walkers are empty and the start clears the rest.
#
# The order tasks prove the write order and once-per-segment for every job of 1 to 8 lines (two
# groups) and one or two bands, with and without aborts and error responses, by induction of depth
# 4. Their helper invariants tie the harness's expected segment to the address slice, the walker
# and the buffers, count the groups from the harness's credit to the unit's credit, count the
# bursts in flight, and after a stop leave only the burst at the slice's output.
[tasks]
group
group_abort
order
order_abort

[options]
vcd_sim on
group: mode bmc
group: depth 54
group_abort: mode bmc
group_abort: depth 54
order: mode prove
order: depth 4
order_abort: mode prove
order_abort: depth 4
timeout 600

[engines]
group: abc bmc3
group_abort: abc bmc3
order: smtbmc yices
order_abort: smtbmc yices

[script]
group: read_slang -G ABORT=0 -G BANDS=1 -G MAX_LINES=4 pst_bf_pkg.sv pst_ram_sp.sv pst_fifo.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_wdma.sv formal_bf_wdma.sv --top formal_bf_wdma
group_abort: read_slang -G ABORT=1 -G BANDS=1 -G MAX_LINES=4 pst_bf_pkg.sv pst_ram_sp.sv pst_fifo.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_wdma.sv formal_bf_wdma.sv --top formal_bf_wdma
order: read_slang -G ABORT=0 -G BANDS=2 -G MAX_LINES=8 -G BOUNDS=0 -G HELPERS=1 pst_bf_pkg.sv pst_ram_sp.sv pst_fifo.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_wdma.sv formal_bf_wdma.sv --top formal_bf_wdma
order_abort: read_slang -G ABORT=1 -G BANDS=2 -G MAX_LINES=8 -G BOUNDS=0 -G HELPERS=1 pst_bf_pkg.sv pst_ram_sp.sv pst_fifo.sv pst_bf_slice.sv pst_bf_stop.sv pst_bf_wdma.sv formal_bf_wdma.sv --top formal_bf_wdma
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
