+incdir+rtl/include
+incdir+dv/common
dv/checkers/ldb_apb_chk.sv
dv/checkers/ldb_commit_chk.sv
dv/top/adc_model.c
dv/common/ldb_tb_pkg.sv
dv/gl/tb_gl_reset.sv
