# Timing model of the synthesized lane, for the top's synthesis with every lane a black box

foreach lib $::env(MODEL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MODEL_NETLIST)
link_design $::env(MODEL_TOP)
read_sdc $::env(MODEL_SDC)

# OpenSTA's view of the lane, with pin loads and no wires
set out_dir [file dirname $::env(MODEL_LIB)]
set figures [open $out_dir/model_timing.txt w]
puts $figures [format "worst slack %.1f ps" [worst_slack -max]]
puts $figures [format "total negative slack %.1f ps" [total_negative_slack -max]]
close $figures

# Inputs get setup and hold checks against clk, outputs clock-to-output tables over their load. An
# input that reaches no flop gets no arc, and neither does rst_n, whose paths are false.
write_timing_model -library_name $::env(MODEL_TOP)_model -cell_name $::env(MODEL_TOP) $::env(MODEL_LIB)
