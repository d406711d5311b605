-f rtl/ldb_sim.f
+incdir+dv/common
+incdir+dv/seq
dv/checkers/ldb_apb_chk.sv
dv/checkers/ldb_access_chk.sv
dv/checkers/ldb_commit_chk.sv
dv/checkers/ldb_axis_chk.sv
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
dv/model/ldbm_scan.c
dv/model/ldbm_seq.c
dv/model/ldbm_timing.c
dv/model/ldbm_dpi.c
dv/top/adc_model.c
dv/common/ldb_tb_pkg.sv
dv/seq/tb_seq_bank.sv
