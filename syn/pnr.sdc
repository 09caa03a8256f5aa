# Layout constraints at 575 MHz, for pst_top and for each unit laid out alone, times in picoseconds

set clk_period 1739

create_clock -name clk -period $clk_period [get_ports clk]
# Jitter and margin cost setup only. Hold keeps a small margin for the step from estimated to
# extracted wires, because a hold check launches and captures on the same edge.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Neighbours on the same clock
# Every port but the clock is taken to join a flop of the same clock on the far side. The chip's
# APB and AXI partners are given 35 % of the cycle on their side of each port, which leaves 65 % to
# us. A unit laid out alone meets the registers of its neighbouring units, so its far side is only a
# clock-to-output delay and the wire between the units, taken as 20 %. The minimum input delay is the
# shortest path out of a partner's flop, and the minimum output delay is the hold time of the
# partner's flop.
set io_share [expr {[llength [get_ports -quiet apb_psel]] > 0 ? 0.35 : 0.20}]
set io_max [expr {$io_share * $clk_period}]
set in_min 40
set out_min -20

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $io_max $data_outputs
set_output_delay -clock clk -min $out_min $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# Reset
# In pst_top, rst_n asserts asynchronously and is released through pst_reset_sync, so the port is
# never timed. The synchronized reset (rst_sync_n in pst_top, the rst_n port of a unit laid out
# alone) reaches every flop with no buffer tree until placement has repaired it, and a recovery or
# removal check before then would only measure the missing tree. It is left out here and timed again
# from clock tree synthesis on, by reset_timing.tcl.
set_false_path -from [get_ports rst_n]
set reset_sync_nets [get_nets -quiet rst_sync_n]
if {[llength $reset_sync_nets] > 0} {
  set_false_path -through $reset_sync_nets
}
