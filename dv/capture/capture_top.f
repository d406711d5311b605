-f rtl/ldb_sim.f
+incdir+dv/common
+incdir+dv/capture
dv/checkers/ldb_apb_chk.sv
dv/checkers/ldb_access_chk.sv
dv/checkers/ldb_commit_chk.sv
dv/checkers/ldb_axis_chk.sv
dv/checkers/ldb_capture_chk.sv
dv/top/adc_model.c
dv/common/ldb_tb_pkg.sv
dv/capture/tb_capture_bind.sv
dv/capture/tb_capture_top.sv
