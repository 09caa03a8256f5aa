# Equivalence of pst_band_dispatch at full size with mutant m23 of dv/mutants/table.csv
#
# scripts/mutants.py runs this from a folder that holds the original RTL in gold/ and the mutated
# RTL in gate/. next_plan stays unmatched because, as a cut point, it would hide that bit 0 of y
# behind it is a constant zero.

[gold]
read_slang gold/pst_pkg.sv gold/pst_band_dispatch.sv --top pst_band_dispatch
prep -top pst_band_dispatch

[gate]
read_slang gate/pst_pkg.sv gate/pst_band_dispatch.sv --top pst_band_dispatch
prep -top pst_band_dispatch

[match pst_band_dispatch]
gold-nomatch next_plan
gate-nomatch next_plan

[strategy sat]
use sat
depth 5
