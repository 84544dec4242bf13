[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang itc_pkg.sv itc_ctl_pkg.sv itc_ctl_key.sv itc_ctl_key_fv.sv --top itc_ctl_key_fv
prep -top itc_ctl_key_fv

[files]
rtl/itc_pkg.sv
rtl/itc_ctl_pkg.sv
rtl/itc_ctl_key.sv
syn/formal/itc_ctl_key_fv.sv
