-f rtl/ldb.f
-y rtl/macros
-GLANES=64
