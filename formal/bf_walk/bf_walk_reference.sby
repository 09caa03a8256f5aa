# The walk's reference invariant over the exact forms at full width, as per-step lemmas on a
# stateless harness: a load, and one token of each step change from any state that meets the
# invariant, land in it again, the forms pick the reference's step change and stay within 2^24.
# The harness has no state, so the prove task is a complete check at depth 1. The reach task
# shows that the assumptions of every lemma can be met.
[tasks]
prove
reach

[options]
vcd_sim on
prove: mode bmc
prove: depth 1
reach: mode cover
reach: depth 1
timeout 300

[engines]
smtbmc yices

# No prep, which would narrow the sums to bit slices that the solver no longer normalizes
[script]
read_slang pst_bf_pkg.sv formal_bf_walk_pkg.sv formal_bf_walk_step.sv formal_bf_walk_reference.sv --top formal_bf_walk_reference
hierarchy -top formal_bf_walk_reference
proc
flatten
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
formal_bf_walk_pkg.sv
formal_bf_walk_step.sv
formal_bf_walk_reference.sv
