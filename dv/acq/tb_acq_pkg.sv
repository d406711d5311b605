package tb_acq_pkg;

  // the bound monitors compare only while this is set
  bit compare_on;
  // winner of the last scan that the scan monitor compared
  int scan_model_estimate;

endpackage
