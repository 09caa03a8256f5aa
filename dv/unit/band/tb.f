rtl/pst_pkg.sv
rtl/pst_ram_sp.sv
rtl/pst_band_window.sv
rtl/pst_band_dispatch.sv
rtl/pst_band_load.sv
rtl/pst_band.sv
dv/checkers/pst_band_checker.sv
dv/checkers/pst_band_bind.sv
dv/unit/band/tb_band.sv
