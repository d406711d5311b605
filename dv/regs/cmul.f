rtl/ldb_round_sat.v
rtl/ldb_cmul.v
dv/regs/tb_cmul.sv
