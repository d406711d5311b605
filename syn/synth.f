-f rtl/ldb.f
