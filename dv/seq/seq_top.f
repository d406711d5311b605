-f rtl/ldb_sim.f
dv/checkers/ldb_commit_chk.sv
dv/seq/tb_seq_top.sv
