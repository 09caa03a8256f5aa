# Ready loop and record latency of pst_peak at the proof size. The bounds are not tight: runs by
# hand at 60 and 140 cycles failed with traces, so waits beyond those are reachable. The full-size
# task did not finish within 40 minutes after the fit and divider gained stages, so the full-size
# ready loop is checked by the peak checker in simulation only.
[tasks]
reduced

[options]
vcd_sim on
reduced: mode prove
timeout 2400

[engines]
reduced: abc pdr

[script]
reduced: read_slang -G ARRAY_ROWS=2 -G ARRAY_COLS=3 -G READY_BOUND=100 -G RECORD_BOUND=160 pst_pkg.sv pst_ram_sp.sv pst_peak_argmax.sv pst_peak_divider.sv pst_peak_fit.sv pst_peak.sv formal_peak.sv --top formal_peak
prep -flatten -top formal_peak
cutpoint w:u_peak.u_fit.skip_q
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_ram_sp.sv
../../rtl/pst_peak_argmax.sv
../../rtl/pst_peak_divider.sv
../../rtl/pst_peak_fit.sv
../../rtl/pst_peak.sv
formal_peak.sv
