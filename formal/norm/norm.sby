# Control of pst_norm with the lane and energy datapath cut away. The proof is unbounded, and the
# cover depth leaves room for a NORM_LATENCY of up to 30.
[tasks]
prove
cover

[options]
vcd_sim on
prove: mode prove
cover: mode cover
cover: depth 40
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --keep-hierarchy pst_pkg.sv pst_rsqrt_table.sv pst_product.sv pst_norm_sum.sv pst_norm_energy.sv pst_norm_normalize.sv pst_norm_lane.sv pst_norm.sv formal_norm.sv --top formal_norm
hierarchy -top formal_norm
cutpoint pst_norm_lane* pst_norm_energy*
prep -flatten -top formal_norm
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_rsqrt_table.sv
../../rtl/pst_product.sv
../../rtl/pst_norm_sum.sv
../../rtl/pst_norm_energy.sv
../../rtl/pst_norm_normalize.sv
../../rtl/pst_norm_lane.sv
../../rtl/pst_norm.sv
formal_norm.sv
