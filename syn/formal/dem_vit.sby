[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang itc_pkg.sv itc_ram_1r1w.sv itc_dem_vit.sv itc_dem_vit_fv.sv --top itc_dem_vit_fv
hierarchy -top itc_dem_vit_fv
cutpoint w:u_dut.u_survivor.rdata
prep -top itc_dem_vit_fv

[files]
rtl/itc_pkg.sv
rtl/itc_ram_1r1w.sv
rtl/itc_dem_vit.sv
syn/formal/itc_dem_vit_fv.sv
