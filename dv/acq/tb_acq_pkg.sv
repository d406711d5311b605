package tb_acq_pkg;

  // the bound monitors compare only while this is set
  bit compare_on;
  // estimate of the last scan that the scan monitor compared
  int scan_model_estimate;
  // model scans whose estimate the refinement moved, and the offsets seen
  int scan_refined;
  bit scan_offsets[int];

  // model scans completed and the cost of the last one, and the clock the next one is due in
  int scan_model_done;
  longint scan_model_cost;
  longint scan_model_due;

  // sequencer model events, and the state each reacquisition left
  int seq_model_reacq;
  int seq_model_lost;
  int seq_model_locked;
  int seq_model_reacq_from[$];
  longint seq_model_reacq_cycle;
  int seq_model_est;
  int seq_model_abort;
  longint seq_model_abort_cycle;

endpackage
