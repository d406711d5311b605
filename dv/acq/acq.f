-f dv/top/top.f
dv/model/ldbm_timing.c
dv/model/ldbm_scan.c
dv/model/ldbm_seq.c
dv/model/ldbm_dpi.c
dv/model/ldbm_pmon.c
dv/model/ldbm_capture.c
dv/mon/mon_model.c
dv/mon/tb_mon_pkg.sv
dv/acq/tb_scan_mon.sv
dv/acq/tb_seq_mon.sv
dv/acq/tb_auto_tap.sv
dv/acq/tb_auto_tr.sv
dv/acq/tb_auto_clip.sv
dv/acq/tb_auto_est.sv
dv/acq/tb_scan_mon_bind.sv
dv/acq/tb_seq_mon_bind.sv
dv/acq/tb_acq_bind.sv
dv/seqtop/tb_eff_mon.sv
dv/seqtop/tb_eff_tap.sv
dv/seqtop/tb_eff_bind.sv
dv/mon/tb_pmon_mon.sv
dv/mon/tb_pmon_mon_bind.sv
dv/acq/tb_auto_pmon.sv
dv/acq/tb_auto_pmon_bind.sv
