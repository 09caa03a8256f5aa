# Drained Sks of pst_corr against the direct sum, at the reduced array size
# Bounded: sums to 56 cycles (two points back to back, a held point and its drain), signs to
# 35 cycles (the first point and its drain). Run with sby -j 3 to take about 2.5 minutes.
[tasks]
sums
signs
reach

[options]
sums: mode bmc
sums: depth 56
signs: mode bmc
signs: depth 35
reach: mode cover
reach: depth 56
multiclock off

[engines]
sums: abc bmc3
signs: abc bmc3
reach: smtbmc bitwuzla

[script]
sums: read_slang --top pst_corr_formal -G SIGN_SAMPLES=0 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
signs: read_slang --top pst_corr_formal -G SIGN_SAMPLES=1 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
reach: read_slang --top pst_corr_formal -G SIGN_SAMPLES=0 pst_pkg.sv pst_corr_pe.sv pst_corr_row.sv pst_corr.sv pst_corr_formal.sv
prep -top pst_corr_formal

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_corr_pe.sv
../../rtl/pst_corr_row.sv
../../rtl/pst_corr.sv
pst_corr_formal.sv
