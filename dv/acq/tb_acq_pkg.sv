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
  // results of the scan model, by the clock of their scan_done, which the sequencer model takes in
  // place of the design's scan_done and scan_est where a scan monitor runs
  bit scan_model_on;
  longint scan_result_clock[$];
  int scan_result_est[$];
  // clip counts of the input words, by the clock of the word, which the sequencer model takes in
  // place of the design's where the ingress input is watched
  bit clip_model_on;
  longint clip_word_clock[$];
  bit [63:0] clip_word_counts[$];

  // sequencer model events, and the state each reacquisition left
  int seq_model_reacq;
  int seq_model_lost;
  int seq_model_locked;
  int seq_model_reacq_from[$];
  longint seq_model_reacq_cycle;
  int seq_model_est;
  int seq_model_abort;
  longint seq_model_abort_cycle;
  // SNR-low flag of the monitor model from a clock on, and before it, which the sequencer model takes
  // in place of the design's where the monitor is watched
  bit snr_model_on;
  bit snr_flag_value;
  bit snr_flag_prev;
  longint snr_flag_clock;
  // monitor windows compared with the monitor model in the automatic-mode benches
  longint pmon_windows_compared;
  // sequencer model outputs of the last clock compared, in the layout of tb_seq_mon
  int seq_model_flags;
  bit seq_model_known;

endpackage
