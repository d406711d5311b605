+incdir+rtl/include
+incdir+dv/common
rtl/ldb_round_sat.v
rtl/ldb_fanout.v
rtl/ldb_rst_sync.v
rtl/ldb_regs_counter.v
rtl/ldb_regs_apb.v
rtl/ldb_regs_commit.v
rtl/ldb_regs_sections.v
rtl/ldb_regs_events.v
rtl/ldb_regs_ctrl.v
rtl/ldb_regs_ingress.v
rtl/ldb_regs_cd.v
rtl/ldb_regs_recovery.v
rtl/ldb_regs_monitor.v
rtl/ldb_regs_read.v
rtl/ldb_regs.v
dv/checkers/ldb_apb_chk.sv
dv/checkers/ldb_commit_chk.sv
dv/common/ldb_tb_pkg.sv
dv/regs/tb_regs.sv
