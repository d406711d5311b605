-f rtl/ldb.f
syn/ldb_dbp_section.v
