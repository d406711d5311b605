rtl/ldb_round_sat.v
dv/regs/tb_round_sat.sv
