# Equivalence of pst_norm_lane with mutant m19 of dv/mutants/table.csv
#
# scripts/mutants.py runs this from a folder that holds the original RTL in gold/ and the mutated
# RTL in gate/. We match only registers and ports, so the partitions follow the pipeline registers.
# Bit 0 of scale_partial_s14[0][0] is bit 96 of the flattened array, and it stays unmatched: its
# flop then sits inside the scale_s15 partition of each design, and the proof holds whatever value
# it has. The table ROM is mapped to logic because the sat strategy takes no memories.

[gold]
read_slang --no-implicit-memories gold/pst_pkg.sv gold/pst_rsqrt_table.sv gold/pst_norm_normalize.sv gold/pst_norm_energy.sv gold/pst_norm_lane.sv --top pst_norm_lane
prep -top pst_norm_lane
memory_map
splitnets -format _ w:scale_partial_s14
select -set registers t:$*dff* %x:+[Q] t:* %d
rename -hide w:* @registers %d i:* %d o:* %d

[gate]
read_slang --no-implicit-memories gate/pst_pkg.sv gate/pst_rsqrt_table.sv gate/pst_norm_normalize.sv gate/pst_norm_energy.sv gate/pst_norm_lane.sv --top pst_norm_lane
prep -top pst_norm_lane
memory_map
splitnets -format _ w:scale_partial_s14
select -set registers t:$*dff* %x:+[Q] t:* %d
rename -hide w:* @registers %d i:* %d o:* %d

[match pst_norm_lane]
gold-nomatch scale_partial_s14_96
gate-nomatch scale_partial_s14_96

[strategy sat]
use sat
depth 5
