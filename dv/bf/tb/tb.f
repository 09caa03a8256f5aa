dv/bf/tb/pst_bf_tb_pkg.sv
dv/bf/tb/pst_bf_tb_apb_driver.sv
dv/bf/tb/pst_bf_tb_axi_memory.sv
dv/bf/tb/pst_bf_tb_cover.sv
dv/bf/tb/tb_bf_top.sv
