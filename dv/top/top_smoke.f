-f rtl/ldb_sim.f
dv/checkers/ldb_apb_chk.sv
dv/checkers/ldb_commit_chk.sv
dv/checkers/ldb_axis_chk.sv
dv/top/tb_top_smoke.sv
