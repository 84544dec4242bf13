[options]
mode cover
depth 72

[engines]
smtbmc yices

[script]
read_slang itc_pkg.sv itc_ctl_apb.sv itc_ctl_apb_fv.sv --top itc_ctl_apb_fv
prep -top itc_ctl_apb_fv

[files]
rtl/itc_pkg.sv
rtl/itc_ctl_apb.sv
syn/formal/itc_ctl_apb_fv.sv
