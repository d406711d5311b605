`verilator_config

// the adder chains of each FIR lane form false combinational loops when kept whole
split_var -module "ldb_dbp_fir" -var "sum_rr"
split_var -module "ldb_dbp_fir" -var "sum_ii"
split_var -module "ldb_dbp_fir" -var "sum_ri"
split_var -module "ldb_dbp_fir" -var "sum_ir"
split_var -module "ldb_dbp_fir" -var "sum_y_rr"
split_var -module "ldb_dbp_fir" -var "sum_y_ii"
split_var -module "ldb_dbp_fir" -var "sum_y_ri"
split_var -module "ldb_dbp_fir" -var "sum_y_ir"
