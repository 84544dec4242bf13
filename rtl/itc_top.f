itc_pkg.sv
itc_ctl_pkg.sv
itc_rxin_sin_pkg.sv
itc_sincos_pkg.sv
itc_trk_table_pkg.sv
itc_trk_pkg.sv
itc_rst_sync.sv
itc_sync.sv
itc_ram_sp.sv
itc_ram_1r1w.sv
itc_ctl_apb.sv
itc_ctl_regs.sv
itc_ctl_key.sv
itc_ctl_buf.sv
itc_ctl_pattern.sv
itc_ctl_code_check.sv
itc_ctl_check.sv
itc_ctl_seq.sv
itc_ctl_res.sv
itc_ctl.sv
itc_rxin_nco.sv
itc_rxin_agc.sv
itc_rxin.sv
itc_trk_frame.sv
itc_trk_delay.sv
itc_trk_farrow.sv
itc_trk_cordic.sv
itc_trk_lags.sv
itc_trk_dll.sv
itc_trk_carrier.sv
itc_trk_loops.sv
itc_trk.sv
itc_clk_gate.sv
itc_acq_tree.sv
itc_acq_line.sv
itc_acq_corr.sv
itc_acq_stat.sv
itc_acq_tl.sv
itc_acq_seq.sv
itc_acq.sv
itc_cir_lane.sv
itc_cir_bank.sv
itc_cir_slip.sv
itc_cir.sv
itc_fpd_fir_pkg.sv
itc_fpd_word.sv
itc_fpd_interp.sv
itc_fpd.sv
itc_sfd_div.sv
itc_sfd_avg.sv
itc_sfd.sv
itc_sts_sbox.sv
itc_sts_aes.sv
itc_sts_chan.sv
itc_sts.sv
itc_dem_comb.sv
itc_dem_soft.sv
itc_dem_vit.sv
itc_dem.sv
itc_tx_enc.sv
itc_tx.sv
itc_led_ade.sv
itc_led.sv
itc_top.sv
