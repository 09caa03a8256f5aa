dv/gate/bf_fakeram7_64x256.sv
dv/gate/bf_netlist_top.sv
dv/gate/bf_tb_reset.sv
