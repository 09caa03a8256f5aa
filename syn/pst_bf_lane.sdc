# pst_bf_lane alone at 575 MHz, for the lane netlist that every instance of pst_bf_top shares

set clk_period 1739

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Inputs from the group's distribution registers
# Every job field, seed, descriptor and token comes straight from a pst_bf_dist flop that drives the
# 16 lanes of its group. We allow the flop's clock-to-output at the slow corner and a buffer tree
# across the group, about two buffers and the wire, which is 200 ps. The top's netlist has no such
# trees before layout, so OpenSTA sees some of these pins far later there (csr_unit_start at
# 1,101 ps). The top's own timing runs on the lane's model, so it still checks those paths.
set dist_inputs [get_ports {
  csr_unit_job* csr_unit_start
  seed_lane_seed_valid seed_lane_seed_element* seed_lane_seed*
  seq_lane_next_valid seq_lane_next* seq_lane_token*
}]
set_input_delay -clock clk -max 200 $dist_inputs

# Inputs from the channel buffer's read port
# The grant and the response valid are one pst_bf_chbuf flop per lane. The read data leaves the RAM
# macro into a register of its own, whose output is shared by the eight lanes of that RAM. Each
# delay is the latest that OpenSTA found at these pins in the top, rounded up.
set_input_delay -clock clk -max 150 [get_ports {chbuf_lane_req_ready chbuf_lane_rsp_valid}]
set_input_delay -clock clk -max 240 [get_ports chbuf_lane_rsp_data*]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -min 40 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The element index is tied to a constant by each instance, so no path starts there in the top
set_input_delay -clock clk 0 [get_ports top_lane_element*]

# Outputs into the neighbours' first logic
# The ready bit enters the group's 16-input AND ahead of a pst_bf_dist flop. A request passes the
# grant AND and the eight-lane AND-OR of its RAM before the address register of pst_bf_chbuf.
# Products and overflow bits enter two levels of 4:2 compressors and a 32-bit count in
# pst_bf_sum_group before its row registers. Each budget holds that logic and the capturing flop's
# setup time as OpenSTA found them in the top (169, 365 and 778 ps), rounded up.
set_output_delay -clock clk -max 250 [get_ports lane_seq_ready]
set_output_delay -clock clk -max 400 [get_ports lane_chbuf_req*]
set_output_delay -clock clk -max 800 [get_ports {lane_sum_product* lane_sum_overflow*}]

set data_outputs [all_outputs]
set_output_delay -clock clk -min -20 $data_outputs
set_load 2 $data_outputs

# Reset is not timed
# rst_n is the top's synchronized reset, which reaches every flop with no buffer tree before
# placement, as in pst_bf_top.
set_false_path -from [get_ports rst_n]

# Design rules
# Without a limit, synthesis leaves every buffer tree to layout. The lane's timing model is taken
# from this netlist and never rebuilt, so an unbuffered net inside it (the walk advance flop drove
# 152 pins through one inverter) would stay in the model's setup times for good.
set_max_fanout 16 [current_design]
