+incdir+rtl/include
rtl/ldb_rst_sync.v
rtl/ldb_fanout.v
rtl/ldb_round_sat.v
rtl/ldb_floor_sat.v
rtl/ldb_cmul.v
rtl/ldb_fifo.v
rtl/ldb_ram_sp.v
rtl/ldb_ram_1r1w.v
rtl/ldb_regs_counter.v
rtl/ldb_regs_events.v
rtl/ldb_regs_sections.v
rtl/ldb_regs_commit.v
rtl/ldb_regs_ctrl.v
rtl/ldb_regs_ingress.v
rtl/ldb_regs_cd.v
rtl/ldb_regs_recovery.v
rtl/ldb_regs_monitor.v
rtl/ldb_regs_read.v
rtl/ldb_regs.v
rtl/ldb_ing_tree.v
rtl/ldb_ing_queue.v
rtl/ldb_ing_skew_sample.v
rtl/ldb_ing_skew.v
rtl/ldb_ing_iq.v
rtl/ldb_ing_stats.v
rtl/ldb_ingress.v
rtl/ldb_fft_bfly.v
rtl/ldb_fft_twiddle.v
rtl/ldb_fft_engine.v
rtl/ldb_fft.v
rtl/ldb_ifft_engine.v
rtl/ldb_ifft.v
rtl/ldb_cd_sincos.v
rtl/ldb_cd_coef.v
rtl/ldb_cd_bank.v
rtl/ldb_cd_cmul.v
rtl/ldb_cd_mult_lane.v
rtl/ldb_cd_mult.v
rtl/ldb_cd_bulk.v
rtl/ldb_tr_tree.v
rtl/ldb_tr_corr.v
rtl/ldb_timing.v
rtl/ldb_cd_scan_ramp.v
rtl/ldb_cd_scan_corr.v
rtl/ldb_cd_scan.v
rtl/ldb_dbp_nl_lane.v
rtl/ldb_dbp_nl.v
rtl/ldb_dbp_fir_lane.v
rtl/ldb_dbp_fir.v
rtl/ldb_dbp_section.v
rtl/ldb_dbp_chain.v
rtl/ldb_mimo_tree.v
rtl/ldb_mimo_sym.v
rtl/ldb_mimo_filter.v
rtl/ldb_mimo_grad.v
rtl/ldb_mimo_err.v
rtl/ldb_mimo_bin.v
rtl/ldb_mimo_det.v
rtl/ldb_mimo_check.v
rtl/ldb_mimo_update.v
rtl/ldb_mimo_eq.v
rtl/ldb_foe_cordic.v
rtl/ldb_foe_power.v
rtl/ldb_foe_est.v
rtl/ldb_foe_queue.v
rtl/ldb_foe_rotate.v
rtl/ldb_foe.v
rtl/ldb_cpr_slice.v
rtl/ldb_cpr_argmin.v
rtl/ldb_cpr_dist.v
rtl/ldb_cpr_est.v
rtl/ldb_cpr_derot.v
rtl/ldb_cpr_dd.v
rtl/ldb_cpr_cordic.v
rtl/ldb_cpr_refine.v
rtl/ldb_cpr.v
rtl/ldb_dmp_axis.v
rtl/ldb_demap.v
rtl/ldb_llr_pack.v
rtl/ldb_pmon_slice.v
rtl/ldb_pmon_sym.v
rtl/ldb_pmon.v
rtl/ldb_seq.v
rtl/ldb_capture_tap.v
rtl/ldb_capture_llr.v
rtl/ldb_capture_read.v
rtl/ldb_capture.v
rtl/ldb_top.v
