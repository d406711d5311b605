+incdir+rtl/include
rtl/ldb_ing_tree.v
rtl/ldb_pmon_slice.v
rtl/ldb_pmon_sym.v
rtl/ldb_pmon.v
rtl/ldb_regs_monitor.v
dv/checkers/ldb_pmon_chk.sv
dv/pmon/tb_pmon_bind.sv
dv/pmon/tb_pmon.sv
