[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang itc_pkg.sv itc_sts_chan.sv itc_sts_chan_fv.sv --top itc_sts_chan_fv
prep -top itc_sts_chan_fv

[files]
rtl/itc_pkg.sv
rtl/itc_sts_chan.sv
syn/formal/itc_sts_chan_fv.sv
