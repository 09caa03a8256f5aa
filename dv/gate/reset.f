+incdir+dv/tb
rtl/pst_pkg.sv
dv/gate/fakeram_256x128.sv
dv/gate/fakeram_64x22.sv
dv/tb/pst_tb_pkg.sv
dv/tb/pst_tb_apb_driver.sv
dv/tb/pst_tb_axi_memory.sv
dv/gate/tb_reset.sv
