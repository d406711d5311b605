package tb_acq_pkg;

  // the bound monitors compare only while this is set
  bit compare_on;
  // estimate of the last scan that the scan monitor compared
  int scan_model_estimate;
  // model scans whose estimate the refinement moved, and the offsets seen
  int scan_refined;
  bit scan_offsets[int];

endpackage
