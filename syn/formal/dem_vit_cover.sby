[options]
mode cover
depth 160
# covers are checked from step 148 on to keep the run short, since the last pair of an empty payload comes at step 149 at the earliest
skip 148

[engines]
smtbmc bitwuzla

[script]
read_slang itc_pkg.sv itc_ram_1r1w.sv itc_dem_vit.sv itc_dem_vit_fv.sv --top itc_dem_vit_fv -G STEP_GAP_MIN=4
hierarchy -top itc_dem_vit_fv
cutpoint w:u_dut.u_survivor.rdata
cutpoint w:u_dut.decision
prep -top itc_dem_vit_fv

[files]
rtl/itc_pkg.sv
rtl/itc_ram_1r1w.sv
rtl/itc_dem_vit.sv
syn/formal/itc_dem_vit_fv.sv
