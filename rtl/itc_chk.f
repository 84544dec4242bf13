chk/itc_ctl_chk.sv
chk/itc_ctl_apb_chk.sv
chk/itc_ctl_key_chk.sv
chk/itc_ctl_code_check_chk.sv
chk/itc_rxin_chk.sv
chk/itc_trk_chk.sv
chk/itc_acq_chk.sv
chk/itc_cir_chk.sv
chk/itc_fpd_chk.sv
chk/itc_sfd_chk.sv
chk/itc_sts_chk.sv
chk/itc_sts_chan_chk.sv
chk/itc_dem_chk.sv
chk/itc_dem_vit_chk.sv
chk/itc_tx_chk.sv
chk/itc_led_chk.sv
