-f rtl/ldb_sim.f
+incdir+dv/common
dv/checkers/ldb_apb_chk.sv
dv/checkers/ldb_access_chk.sv
dv/checkers/ldb_commit_chk.sv
dv/checkers/ldb_axis_chk.sv
dv/top/adc_model.c
dv/common/ldb_tb_pkg.sv
dv/inv/tb_inv_pkg.sv
dv/inv/tb_inv_mon.sv
dv/inv/tb_inv.sv
