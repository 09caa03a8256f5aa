# pst_corr at the proof size, every 12-bit sample value, no multiplier in any task
# routing: each PE's operands in every tap and its stage valids, by PDR (unbounded)
# accumulation: accumulator sums, capture and drain order, with products free and the control of
#   the other two tasks assumed, by k-induction at depth 20 (unbounded)
# latency: capture, drain start and drain length against the tap schedule, by PDR (unbounded)
# reach: a held point, a drain waiting for norm, back-to-back drains, array 1's slots, and the
#   last candidate of a second queued point, under the accumulation task's assumptions
[tasks]
routing
accumulation
latency
reach

[options]
routing: mode prove
accumulation: mode prove
accumulation: depth 20
latency: mode prove
reach: mode cover
reach: depth 60
multiclock off

[engines]
routing: abc pdr
accumulation: smtbmc bitwuzla
latency: abc pdr
reach: smtbmc bitwuzla

[script]
routing: read_slang --top pst_corr_formal -G PART=0 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
accumulation: read_slang --top pst_corr_formal -G PART=1 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
latency: read_slang --top pst_corr_formal -G PART=2 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
reach: read_slang --top pst_corr_formal -G PART=1 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
prep -flatten -top pst_corr_formal
cutpoint w:*u_pe.product_s2
opt_clean

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_corr_pe.sv
../../rtl/pst_corr_row.sv
../../rtl/pst_corr.sv
pst_corr_formal.sv
