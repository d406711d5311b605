+incdir+rtl/include
rtl/ldb_cd_sincos.v
rtl/ldb_cd_coef.v
dv/cd/tb_cd_coef.sv
