-f rtl/ldb_sim.f
dv/checkers/ldb_apb_chk.sv
dv/top/adc_model.c
dv/inv/tb_inv_pkg.sv
dv/inv/tb_inv_mon.sv
dv/inv/tb_inv.sv
