# Equivalence of pst_bf_seq_token with mutant b01 of dv/mutants/bf_table.csv
#
# scripts/mutants.py runs this from a folder that holds the original RTL in gold/ and the mutated
# RTL in gate/. The mutant ORs a one into a constant one, so the proof only has to see through it.

[gold]
read_slang gold/pst_bf_pkg.sv gold/pst_bf_seq_token.sv --top pst_bf_seq_token
prep -top pst_bf_seq_token

[gate]
read_slang gate/pst_bf_pkg.sv gate/pst_bf_seq_token.sv --top pst_bf_seq_token
prep -top pst_bf_seq_token

[strategy sat]
use sat
depth 5
