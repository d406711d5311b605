-f rtl/ldb_sim.f
+incdir+dv/common
+incdir+dv/top
dv/checkers/ldb_apb_chk.sv
dv/checkers/ldb_access_chk.sv
dv/checkers/ldb_axis_chk.sv
dv/checkers/ldb_commit_chk.sv
dv/checkers/ldb_pmon_chk.sv
dv/pmon/tb_pmon_bind.sv
dv/checkers/ldb_capture_chk.sv
dv/capture/tb_capture_bind.sv
dv/model/ldbm_common.c
dv/model/ldbm_fft.c
dv/model/ldbm_cd.c
dv/model/ldbm_dbp.c
dv/model/ldbm_ingress.c
dv/model/ldbm_mimo.c
dv/model/ldbm_foe.c
dv/model/ldbm_cpr.c
dv/model/ldbm_output.c
dv/model/ldbm_chain.c
dv/model/ldbm_timing.c
dv/model/ldbm_scan.c
dv/model/ldbm_seq.c
dv/model/ldbm_dpi.c
dv/model/ldbm_pmon.c
dv/model/ldbm_capture.c
dv/top/adc_model.c
dv/top/top_model.c
dv/mon/mon_model.c
dv/common/ldb_tb_pkg.sv
dv/top/tb_top_pkg.sv
dv/acq/tb_acq_pkg.sv
dv/acq/tb_auto_pkg.sv
dv/seqtop/tb_eff_pkg.sv
dv/mon/tb_mon_pkg.sv
dv/top/tb_top_mon.sv
dv/top/tb_top_mon_bind.sv
dv/top/tb_top_cov.sv
dv/top/tb_top_cov_bind.sv
dv/acq/tb_scan_mon.sv
dv/acq/tb_seq_mon.sv
dv/acq/tb_auto_tap.sv
dv/acq/tb_auto_tr.sv
dv/acq/tb_auto_clip.sv
dv/acq/tb_auto_est.sv
dv/acq/tb_scan_mon_bind.sv
dv/acq/tb_seq_mon_bind.sv
dv/acq/tb_acq_bind.sv
dv/mon/tb_pmon_mon.sv
dv/mon/tb_cap_mon.sv
dv/mon/tb_pmon_mon_bind.sv
dv/mon/tb_mon_bind.sv
dv/mon/tb_mon.sv
