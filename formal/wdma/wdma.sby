# Record writer, every task by induction except the covers
[tasks]
prove
abort
odd
blocks
live
live_abort
take
cover
cover_jobs

[options]
vcd_sim on
prove: mode prove
prove: depth 4
abort: mode prove
abort: depth 4
odd: mode prove
odd: depth 4
blocks: mode prove
blocks: depth 4
live: mode prove
live: depth 6
live_abort: mode prove
live_abort: depth 6
# Bounded by its own counter, so the depth must exceed the bound
take: mode prove
take: depth 12
# The 4 by 4 cover runs with the progress bounds, which shows that they still allow whole jobs.
# Such a job ends 47 cycles after reset at the earliest, and a 2 by 2 pair of jobs after 21.
cover: mode cover
cover: depth 50
cover_jobs: mode cover
cover_jobs: depth 30
timeout 900
take: timeout 1200

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G ABORT=0 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
abort: read_slang -G ABORT=1 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
odd: read_slang -G ABORT=1 -G COLUMNS=3 -G ROWS=3 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
blocks: read_slang -G ABORT=1 -G COLUMNS=8 -G ROWS=5 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
live: read_slang -G ABORT=0 -G PROGRESS=1 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
live_abort: read_slang -G ABORT=1 -G PROGRESS=1 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
take: read_slang -G ABORT=1 -G TAKE_BOUND=8 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
cover: read_slang -G ABORT=1 -G PROGRESS=1 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
cover_jobs: read_slang -G ABORT=1 -G COLUMNS=2 -G ROWS=2 pst_pkg.sv pst_fifo.sv pst_wdma.sv formal_wdma.sv --top formal_wdma
prep -flatten -top formal_wdma
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_fifo.sv
../../rtl/pst_wdma.sv
formal_wdma.sv
