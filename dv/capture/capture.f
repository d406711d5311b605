+incdir+rtl/include
+incdir+dv/capture
rtl/macros/fakeram7_64x256.v
rtl/ldb_ram_sp.v
rtl/ldb_fanout.v
rtl/ldb_capture_tap.v
rtl/ldb_capture_llr.v
rtl/ldb_capture_read.v
rtl/ldb_capture.v
dv/checkers/ldb_capture_chk.sv
dv/capture/tb_capture_bind.sv
dv/capture/tb_capture.sv
