[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang itc_pkg.sv itc_ram_sp.sv itc_cir_lane.sv itc_cir_bank.sv itc_cir_slip.sv itc_cir.sv itc_cir_fv.sv --top itc_cir_fv
hierarchy -top itc_cir_fv
cutpoint w:u_dut.bank_rdata
prep -top itc_cir_fv

[files]
rtl/itc_pkg.sv
rtl/itc_ram_sp.sv
rtl/itc_cir_lane.sv
rtl/itc_cir_bank.sv
rtl/itc_cir_slip.sv
rtl/itc_cir.sv
syn/formal/itc_cir_fv.sv
