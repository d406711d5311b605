package tb_inv_pkg;

  // capture files, open while the monitor records
  int ing_file;
  int dbp_file;

endpackage
