+incdir+rtl/include
rtl/common/npl_rst_sync.v
rtl/common/npl_ram_sp.v
rtl/common/npl_ram_sp_tiles.v
rtl/common/npl_ram_sp_macro.v
rtl/common/npl_div.v
rtl/top/npl_top.v
rtl/key/npl_key_sbox.v
rtl/key/npl_key_aes.v
rtl/key/npl_key_store.v
rtl/key/npl_key_kdf.v
rtl/key/npl_key.v
rtl/rrc/npl_rrc_tof.v
rtl/rrc/npl_rrc_pick.v
rtl/rrc/npl_rrc_aes.v
rtl/rrc/npl_rrc_frame.v
rtl/rrc/npl_rrc_seq.v
rtl/rrc/npl_rrc_sched_time.v
rtl/rrc/npl_rrc_sched_due.v
rtl/rrc/npl_rrc_sched.v
rtl/rrc/npl_rrc_xchg.v
rtl/rrc/npl_rrc.v
rtl/acq/npl_acq_mf_lane.v
rtl/acq/npl_acq_mf.v
rtl/acq/npl_acq_ctl.v
rtl/acq/npl_acq_win.v
rtl/acq/npl_acq_derot.v
rtl/acq/npl_acq_hist.v
rtl/acq/npl_acq_eval.v
rtl/acq/npl_acq.v
rtl/tx/npl_tx_gen.v
rtl/tx/npl_tx_out.v
rtl/tx/npl_tx.v
rtl/sts/npl_sts_gen.v
rtl/sts/npl_sts_consist.v
rtl/sts/npl_sts.v
rtl/fe/npl_fe_sincos.v
rtl/fe/npl_fe_dc.v
rtl/fe/npl_fe_clip.v
rtl/fe/npl_fe_agc.v
rtl/fe/npl_fe_notch_lane.v
rtl/fe/npl_fe_notch.v
rtl/fe/npl_fe.v
rtl/cir/npl_cir_lane.v
rtl/cir/npl_cir_ctl.v
rtl/cir/npl_cir_mem.v
rtl/cir/npl_cir_flight.v
rtl/cir/npl_cir.v
rtl/sfd/npl_sfd_recip.v
rtl/sfd/npl_sfd_ts.v
rtl/sfd/npl_sfd_window.v
rtl/sfd/npl_sfd_match.v
rtl/sfd/npl_sfd_result.v
rtl/sfd/npl_sfd_timeline.v
rtl/sfd/npl_sfd.v
rtl/fp/npl_fp_pulse.v
rtl/fp/npl_fp_db.v
rtl/fp/npl_fp_energy.v
rtl/fp/npl_fp_interp.v
rtl/fp/npl_fp_norm.v
rtl/fp/npl_fp_joint_pass.v
rtl/fp/npl_fp_joint_scan.v
rtl/fp/npl_fp_joint_level.v
rtl/fp/npl_fp_joint_pick.v
rtl/fp/npl_fp_joint.v
rtl/fp/npl_fp_rake.v
rtl/fp/npl_fp_pre.v
rtl/fp/npl_fp.v
rtl/pay/npl_pay_enc.v
rtl/pay/npl_pay_vit.v
rtl/pay/npl_pay_pos.v
rtl/pay/npl_pay_sts.v
rtl/pay/npl_pay_rake.v
rtl/pay/npl_pay_rx.v
rtl/pay/npl_pay.v
rtl/trk/npl_trk_sincos.v
rtl/trk/npl_trk_tan.v
rtl/trk/npl_trk_recip.v
rtl/trk/npl_trk_atan.v
rtl/trk/npl_trk_nco.v
rtl/trk/npl_trk_align.v
rtl/trk/npl_trk_timing.v
rtl/trk/npl_trk_fit.v
rtl/trk/npl_trk_solve.v
rtl/trk/npl_trk_branch.v
rtl/trk/npl_trk_zkin.v
rtl/trk/npl_trk_fine.v
rtl/trk/npl_trk_accum.v
rtl/trk/npl_trk_est.v
rtl/trk/npl_trk_trim.v
rtl/trk/npl_trk.v
rtl/hif/npl_hif_decode.v
rtl/hif/npl_hif_fifo.v
rtl/hif/npl_hif_regs.v
rtl/hif/npl_hif.v
