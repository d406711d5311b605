+incdir+rtl/include
rtl/ldb_round_sat.v
rtl/ldb_fanout.v
rtl/ldb_foe_power.v
rtl/ldb_foe_cordic.v
rtl/ldb_foe_est.v
rtl/ldb_foe_queue.v
rtl/ldb_foe_rotate.v
rtl/ldb_foe.v
dv/mimo/tb_foe.sv
dv/mimo/foe_gold.c
