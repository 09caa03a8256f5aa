# Read manager, every task by induction except the cover
[tasks]
prove
abort
lines
cover

[options]
vcd_sim on
prove: mode prove
prove: depth 4
abort: mode prove
abort: depth 4
lines: mode prove
lines: depth 4
# The last cover needs 30 cycles
cover: mode cover
cover: depth 32
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G ABORT=0 pst_pkg.sv pst_fifo.sv pst_product.sv pst_rdma_line.sv pst_rdma.sv formal_rdma.sv --top formal_rdma
abort: read_slang -G ABORT=1 pst_pkg.sv pst_fifo.sv pst_product.sv pst_rdma_line.sv pst_rdma.sv formal_rdma.sv --top formal_rdma
lines: read_slang -G ABORT=1 -G SAMPLES=256 pst_pkg.sv pst_fifo.sv pst_product.sv pst_rdma_line.sv pst_rdma.sv formal_rdma.sv --top formal_rdma
cover: read_slang -G ABORT=1 pst_pkg.sv pst_fifo.sv pst_product.sv pst_rdma_line.sv pst_rdma.sv formal_rdma.sv --top formal_rdma
prep -flatten -top formal_rdma
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_fifo.sv
../../rtl/pst_product.sv
../../rtl/pst_rdma_line.sv
../../rtl/pst_rdma.sv
formal_rdma.sv
