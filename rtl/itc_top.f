itc_pkg.sv
itc_ctl_pkg.sv
itc_rxin_sin_pkg.sv
itc_rst_sync.sv
itc_sync.sv
itc_ram_sp.sv
itc_ram_1r1w.sv
itc_ctl_apb.sv
itc_ctl_regs.sv
itc_ctl_check.sv
itc_ctl_seq.sv
itc_ctl_res.sv
itc_ctl.sv
itc_rxin_nco.sv
itc_rxin_agc.sv
itc_rxin.sv
itc_trk_frame.sv
itc_trk.sv
itc_acq_tree.sv
itc_acq_corr.sv
itc_acq_stat.sv
itc_acq_tl.sv
itc_acq.sv
itc_cir_lane.sv
itc_cir_bank.sv
itc_cir.sv
itc_fpd_word.sv
itc_fpd.sv
itc_sfd.sv
itc_sts.sv
itc_dem.sv
itc_tx.sv
itc_led_ade.sv
itc_led.sv
itc_top.sv
