+incdir+rtl/include
dv/gl/tb_gl_reset.sv
