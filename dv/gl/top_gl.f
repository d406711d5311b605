+incdir+rtl/include
+incdir+dv/common
+incdir+dv/top
dv/checkers/ldb_apb_chk.sv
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
dv/top/adc_model.c
dv/top/top_model.c
dv/common/ldb_tb_pkg.sv
dv/top/tb_top_pkg.sv
dv/acq/tb_acq_pkg.sv
dv/acq/tb_auto_pkg.sv
dv/seqtop/tb_eff_pkg.sv
dv/top/tb_top_mon.sv
dv/top/tb_flow_mon.sv
dv/gl/tb_gl_flow_stage.sv
dv/top/tb_top.sv
dv/gl/tb_gl_binds.sv
