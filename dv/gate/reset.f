rtl/pst_pkg.sv
dv/gate/fakeram_256x128.sv
dv/gate/fakeram_64x22.sv
dv/gate/tb_reset.sv
