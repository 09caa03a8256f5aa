# Ready loop and record latency of pst_peak, at full size and at the proof size, with the bounds
# reached exactly by the cover at the proof size
[tasks]
full
reduced
cover

[options]
full: mode prove
reduced: mode prove
cover: mode cover
cover: depth 100

[engines]
full: abc pdr
reduced: abc pdr
cover: smtbmc yices

[script]
full: read_slang -G READY_BOUND=65 -G RECORD_BOUND=104 pst_pkg.sv pst_ram_sp.sv pst_peak_argmax.sv pst_peak_divider.sv pst_peak_fit.sv pst_peak.sv formal_peak.sv --top formal_peak
reduced: read_slang -G ARRAY_ROWS=2 -G ARRAY_COLS=3 -G READY_BOUND=40 -G RECORD_BOUND=79 pst_pkg.sv pst_ram_sp.sv pst_peak_argmax.sv pst_peak_divider.sv pst_peak_fit.sv pst_peak.sv formal_peak.sv --top formal_peak
cover: read_slang -G ARRAY_ROWS=2 -G ARRAY_COLS=3 -G READY_BOUND=40 -G RECORD_BOUND=79 pst_pkg.sv pst_ram_sp.sv pst_peak_argmax.sv pst_peak_divider.sv pst_peak_fit.sv pst_peak.sv formal_peak.sv --top formal_peak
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
