# pst_corr at the proof size, every 12-bit sample value, no multiplier in any task
# routing: every PE's operands in every tap and its stage valids, by PDR (unbounded)
# latency: capture, restart guard, drain start and drain length against the tap schedule, by PDR
#   (unbounded)
# accumulation: accumulator sums, capture and drain order, with every product free and the
#   stages and hand-over of the other two tasks assumed, by k-induction at depth 32, which also
#   takes the base case through the first point's drain (unbounded)
# pipeline: a PE with gated valids against one that takes every cycle, as the unit test's
#   multiplier sweep runs it, by k-induction at depth 4 (unbounded)
# reach: a held point, a drain waiting for norm, back-to-back drains, array 1's slots, and the
#   last candidate of a second queued point, under the accumulation task's assumptions
[tasks]
routing
accumulation
latency
pipeline
reach
pipeline_reach

[options]
vcd_sim on
routing: mode prove
accumulation: mode prove
accumulation: depth 32
latency: mode prove
pipeline: mode prove
pipeline: depth 4
reach: mode cover
reach: depth 60
pipeline_reach: mode cover
pipeline_reach: depth 6
multiclock off
timeout 600

[engines]
routing: abc pdr
accumulation: smtbmc bitwuzla
latency: abc pdr
pipeline: smtbmc bitwuzla
reach: smtbmc bitwuzla
pipeline_reach: smtbmc bitwuzla

[script]
routing: read_slang --top pst_corr_formal -G PART=0 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
accumulation: read_slang --top pst_corr_formal -G PART=1 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
latency: read_slang --top pst_corr_formal -G PART=2 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
reach: read_slang --top pst_corr_formal -G PART=1 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
pipeline: read_slang --top pst_corr_pe_formal pst_pkg.sv pst_corr_pe.sv pst_corr_pe_formal.sv
pipeline_reach: read_slang --top pst_corr_pe_formal pst_pkg.sv pst_corr_pe.sv pst_corr_pe_formal.sv
routing: prep -flatten -top pst_corr_formal
accumulation: prep -flatten -top pst_corr_formal
latency: prep -flatten -top pst_corr_formal
reach: prep -flatten -top pst_corr_formal
routing: cutpoint w:*u_pe.product_s2
accumulation: cutpoint w:*u_pe.product_s2
latency: cutpoint w:*u_pe.product_s2
reach: cutpoint w:*u_pe.product_s2
pipeline: prep -flatten -top pst_corr_pe_formal
pipeline_reach: prep -flatten -top pst_corr_pe_formal
opt_clean

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_corr_pe.sv
../../rtl/pst_corr_row.sv
../../rtl/pst_corr.sv
pst_corr_formal.sv
pst_corr_pe_formal.sv
