# Channel buffer halves and token cadence of pst_bf_seq at the proof size of 4 elements, 8 lines,
# 16-sample bands and one job of up to 32 samples and 2 angles. The prove task is an induction of
# length 8 over the named helpers. The refill task must reach a refill at exactly the release
# time, which shows that the properties are not vacuous.
[tasks]
prove
refill

[options]
vcd_sim on
# The refill cover takes about 40 s of one core. A task still running after 600 s is stopped and
# counts as failed.
timeout 600
prove: mode prove
prove: depth 8
refill: mode cover
refill: depth 50

[engines]
prove: smtbmc bitwuzla
refill: smtbmc yices

[script]
read_slang -G MAX_JOB_ANGLES=2 pst_bf_pkg.sv pst_bf_seq_window.sv pst_bf_seq_load.sv pst_bf_seq_token.sv pst_bf_seq.sv formal_bf_half.sv --top formal_bf_half
prep -flatten -top formal_bf_half
memory_map
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_bf_pkg.sv
../../rtl/pst_bf_seq_window.sv
../../rtl/pst_bf_seq_load.sv
../../rtl/pst_bf_seq_token.sv
../../rtl/pst_bf_seq.sv
formal_bf_half.sv
