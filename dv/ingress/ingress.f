+incdir+rtl/include
rtl/ldb_round_sat.v
rtl/ldb_fanout.v
rtl/ldb_ing_tree.v
rtl/ldb_ing_queue.v
rtl/ldb_ing_stats.v
rtl/ldb_ing_skew_sample.v
rtl/ldb_ing_skew.v
rtl/ldb_ing_iq.v
rtl/ldb_ingress.v
dv/ingress/tb_ingress.sv
