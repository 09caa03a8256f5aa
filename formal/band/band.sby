[tasks]
prove
cover
progress
reach

[options]
vcd_sim on
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 80
progress: mode prove
progress: depth 12
reach: mode cover
reach: depth 70
timeout 600

[engines]
# The covers run on btormc, which reaches them in about a third of the time yices takes
prove: smtbmc yices
cover: btor btormc
progress: smtbmc yices
reach: btor btormc

[script]
prove: read_slang -G PROGRESS=0 pst_pkg.sv pst_ram_sp.sv pst_band_window.sv pst_band_dispatch.sv pst_band_load.sv pst_band.sv formal_band.sv --top formal_band
cover: read_slang -G PROGRESS=0 pst_pkg.sv pst_ram_sp.sv pst_band_window.sv pst_band_dispatch.sv pst_band_load.sv pst_band.sv formal_band.sv --top formal_band
progress: read_slang -G PROGRESS=1 pst_pkg.sv pst_ram_sp.sv pst_band_window.sv pst_band_dispatch.sv pst_band_load.sv pst_band.sv formal_band.sv --top formal_band
reach: read_slang -G PROGRESS=1 pst_pkg.sv pst_ram_sp.sv pst_band_window.sv pst_band_dispatch.sv pst_band_load.sv pst_band.sv formal_band.sv --top formal_band
prep -flatten -top formal_band
async2sync
dffunmap
opt_clean

[files]
../../rtl/pst_pkg.sv
../../rtl/pst_ram_sp.sv
../../rtl/pst_band_window.sv
../../rtl/pst_band_dispatch.sv
../../rtl/pst_band_load.sv
../../rtl/pst_band.sv
formal_band.sv
