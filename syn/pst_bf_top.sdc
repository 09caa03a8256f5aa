# pst_bf_top at 575 MHz, times in picoseconds as in the ASAP7 cell libraries

set clk_period 1739

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Neighbours on the same clock
# The APB and AXI partners are assumed to use 35 % of the cycle on their side of each port, which
# leaves 65 % to us. The minimum input delay is the shortest path out of a partner's flop, and the
# minimum output delay is the hold time of the partner's flop.
set io_max [expr {0.35 * $clk_period}]
set in_min 40
set out_min -20

set data_inputs [get_ports {
  apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*
  axi_arready axi_rvalid axi_rid* axi_rdata* axi_rresp* axi_rlast
  axi_awready axi_wready axi_bvalid axi_bid* axi_bresp*
}]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $io_max $data_outputs
set_output_delay -clock clk -min $out_min $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# Reset is not timed
# rst_n asserts asynchronously and is released through pst_reset_sync, whose output reaches the
# reset pin of every flop with no buffer tree before placement. A recovery check on that net would
# only measure the missing tree, so both the port and the synchronized net are left out.
set_false_path -from [get_ports rst_n]
set_false_path -through [get_nets rst_sync_n]
