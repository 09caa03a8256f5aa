dv/checkers/pst_bf_top_checker.sv
dv/gate/bf_netlist_bind.sv
dv/gate/bf_fakeram7_64x256.sv
dv/gate/bf_netlist_top.sv
-f dv/bf/tb/tb.f
