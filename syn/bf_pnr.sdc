# Beamformer layout constraints at 575 MHz, times in picoseconds

set clk_period 1739

create_clock -name clk -period $clk_period [get_ports clk]
# Hold keeps a margin of its own, small, because launch and capture share the edge
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets
# The chip's APB and AXI partners and the interrupt's receiver take 35 % of the cycle on their side.
# A unit laid out alone meets the flops of its neighbour units on every other port, and 20 % covers
# their clock-to-output delay and the wire. The minimum delays are the fastest path out of a partner
# flop and the hold time of a partner flop.
set chip_max [expr {0.35 * $clk_period}]
set unit_max [expr {0.20 * $clk_period}]
set input_min 40
set output_min -20

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# The partner flops hang off the same clock tree as ours. Once the tree is built, bf_pre_cts.tcl
# reads this file again with port_reference set to the clock pin of one of our flops, so the port
# delays count from the clock's arrival there. Counted from the clock port instead, every input
# missed hold by the tree's whole insertion delay.
set reference_args {}
if {[info exists port_reference]} {
  set reference_args [list -reference_pin $port_reference]
}

set_input_delay -clock clk -max $unit_max {*}$reference_args $inputs
set_input_delay -clock clk -min $input_min {*}$reference_args $inputs
set_output_delay -clock clk -max $unit_max {*}$reference_args $outputs
set_output_delay -clock clk -min $output_min {*}$reference_args $outputs

# Ports of the chip's buses, where a unit that owns them is laid out alone or in the top
set chip_inputs [get_ports -quiet {
  apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*
  axi_arready axi_rvalid axi_rid* axi_rdata* axi_rresp* axi_rlast
  axi_awready axi_wready axi_bvalid axi_bid* axi_bresp*
}]
set chip_outputs [get_ports -quiet {
  irq apb_prdata* apb_pready apb_pslverr
  axi_arvalid axi_arid* axi_araddr* axi_arlen* axi_arsize* axi_arburst* axi_arcache* axi_arprot*
  axi_rready axi_awvalid axi_awid* axi_awaddr* axi_awlen* axi_awsize* axi_awburst* axi_awcache*
  axi_awprot* axi_wvalid axi_wdata* axi_wstrb* axi_wlast axi_bready
}]
if {[llength $chip_inputs] > 0} {
  set_input_delay -clock clk -max $chip_max {*}$reference_args $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -clock clk -max $chip_max {*}$reference_args $chip_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 $outputs

# Reset
# Before clock tree synthesis the synchronized reset has no buffer tree yet, so its recovery and
# removal checks are dropped here and restored by reset_timing.tcl. In pst_bf_top the port itself
# only reaches pst_reset_sync and stays untimed.
set_false_path -from [get_ports rst_n]
set reset_nets [get_nets -quiet rst_sync_n]
if {[llength $reset_nets] > 0} {
  set_false_path -through $reset_nets
}
