-f dv/top/top.f
dv/model/ldbm_timing.c
dv/model/ldbm_scan.c
dv/model/ldbm_seq.c
dv/model/ldbm_dpi.c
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
