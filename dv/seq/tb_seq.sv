module tb_seq;
  localparam int LANES = 16;
  localparam int CLIP_W = $clog2(LANES) + 1;
  localparam int IN_W = 512;
  localparam int OUT_W = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string name;
  string case_name;
  integer errors = 0;
  integer checks = 0;

  logic [IN_W-1:0] stim = '0;
  logic [OUT_W-1:0] expected;
  logic [IN_W-1:0] line_in;

  // input fields in the order of dv/seq/gen_cases.py
  wire auto_mode = stim[0];
  wire adc_valid = stim[1];
  wire los = stim[2];
  wire stall = stim[3];
  wire [79:0] power = stim[83:4];
  wire [15:0] thresh = stim[99:84];
  wire [8:0] clip_xi = stim[108:100];
  wire [8:0] clip_xq = stim[117:109];
  wire [8:0] clip_yi = stim[126:118];
  wire [8:0] clip_yq = stim[135:127];
  wire [7:0] freeze = stim[143:136];
  wire bin_valid = stim[144];
  wire bin_half = stim[145];
  wire [15:0] tr_err = stim[161:146];
  wire [8:0] slip_x = stim[170:162];
  wire [8:0] slip_y = stim[179:171];
  wire cma_restart = stim[180];
  wire snr_low = stim[181];
  wire [3:0] log2_avg = stim[185:182];
  wire [1:0] format = stim[187:186];
  wire format_done = stim[188];
  wire [15:0] to_signal = stim[204:189];
  wire [15:0] to_scan = stim[220:205];
  wire [15:0] to_timing = stim[236:221];
  wire [15:0] to_cma = stim[252:237];
  wire [15:0] to_freq = stim[268:253];
  wire [15:0] to_radius = stim[284:269];
  wire [15:0] to_dd = stim[300:285];
  wire [15:0] slip_max = stim[316:301];
  wire [15:0] tr_err_max = stim[332:317];
  wire host_start = stim[333];
  wire scan_done = stim[334];
  wire [15:0] scan_est = stim[350:335];
  wire bank_done = stim[351];

  wire scan_start;
  wire scan_abort;
  wire scan_host_done;
  wire bank_req;
  wire llr_en;
  wire tr_en;
  wire foe_en;
  wire cpr_en;
  wire [1:0] mimo_mode;
  wire mimo_init;
  wire [15:0] seq_est;
  wire [3:0] state;
  wire locked;
  wire reacq;
  wire lock_lost;
  wire ev_locked;

  ldb_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_ctrl_auto           (auto_mode),
      .adc_valid               (adc_valid),
      .st_los                  (los),
      .regs_stall              (stall),
      .st_ing_power            (power),
      .cfg_ing_los_thresh      (thresh),
      .inc_clip_xi             (clip_xi[CLIP_W-1:0]),
      .inc_clip_xq             (clip_xq[CLIP_W-1:0]),
      .inc_clip_yi             (clip_yi[CLIP_W-1:0]),
      .inc_clip_yq             (clip_yq[CLIP_W-1:0]),
      .cfg_ing_ctrl_clip_freeze(freeze),
      .scan_bin_valid          (bin_valid),
      .scan_bin_half           (bin_half),
      .st_tr_err               (tr_err),
      .inc_slip_x              (slip_x),
      .inc_slip_y              (slip_y),
      .inc_cma_restart         (cma_restart),
      .pmon_snr_low            (snr_low),
      .cfg_foe_ctrl_log2_avg   (log2_avg),
      .regs_format_active      (format),
      .regs_format_done        (format_done),
      .cfg_seq_to_signal       (to_signal),
      .cfg_seq_to_scan         (to_scan),
      .cfg_seq_to_timing       (to_timing),
      .cfg_seq_to_cma          (to_cma),
      .cfg_seq_to_freq         (to_freq),
      .cfg_seq_to_radius       (to_radius),
      .cfg_seq_to_dd           (to_dd),
      .cfg_seq_slip_max        (slip_max),
      .cfg_seq_tr_err_max      (tr_err_max),
      .host_scan_start         (host_start),
      .scan_done               (scan_done),
      .scan_est                (scan_est),
      .scan_start              (scan_start),
      .scan_abort              (scan_abort),
      .scan_host_done          (scan_host_done),
      .seq_bank_req            (bank_req),
      .regs_bank_done          (bank_done),
      .seq_llr_en              (llr_en),
      .seq_tr_en               (tr_en),
      .seq_foe_en              (foe_en),
      .seq_cpr_en              (cpr_en),
      .seq_mimo_mode           (mimo_mode),
      .seq_mimo_init           (mimo_init),
      .seq_scan_est            (seq_est),
      .st_seq_state            (state),
      .st_locked               (locked),
      .inc_reacq               (reacq),
      .ev_lock_lost            (lock_lost),
      .ev_locked               (ev_locked)
  );

  // output fields in the order of dv/seq/gen_cases.py
  wire [34:0] observed = {
    ev_locked,
    lock_lost,
    reacq,
    locked,
    state,
    seq_est,
    mimo_init,
    mimo_mode,
    cpr_en,
    foe_en,
    tr_en,
    llr_en,
    bank_req,
    scan_host_done,
    scan_abort,
    scan_start
  };

  integer states_seen[0:8];
  integer reacq_count = 0;
  integer lost_count = 0;

  initial begin
    integer fd;
    integer clocks;
    if (!$value$plusargs("NAME=%s", name)) name = "seq";
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "walk";
    for (int s = 0; s < 9; s++) states_seen[s] = 0;
    fd = $fopen({"build/cases/seq/", case_name, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open case %s", case_name);
    if ($fscanf(fd, "%d", clocks) != 1) $fatal(1, "bad case header");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int clock = 0; clock < clocks; clock++) begin
      @(posedge clk);
      if ($fscanf(fd, "%h %h", line_in, expected) != 2) $fatal(1, "case cut short at clock %0d", clock);
      stim <= line_in;
      @(negedge clk);
      checks++;
      if (observed !== expected[34:0]) begin
        errors++;
        if (errors < 20)
          $error("clock %0d: outputs %h, reference %h (state %0d, reference %0d)", clock, observed,
                 expected[34:0], state, expected[30:27]);
      end
      states_seen[state]++;
      reacq_count += reacq;
      lost_count += lock_lost;
    end
    $fclose(fd);
    $display("%s: %0d clocks, %0d reacquisitions, %0d locks lost", name, clocks, reacq_count,
             lost_count);
    for (int s = 0; s < 9; s++) $display("  state %0d: %0d clocks", s, states_seen[s]);
    if (errors != 0) $fatal(1, "%s: %0d mismatches", name, errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

  bind ldb_seq ldb_seq_chk u_seq_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_valid        (adc_valid),
      .st_seq_state     (st_seq_state),
      .st_locked        (st_locked),
      .seq_llr_en       (seq_llr_en),
      .seq_mimo_init    (seq_mimo_init),
      .inc_reacq        (inc_reacq),
      .cfg_seq_to_signal(cfg_seq_to_signal),
      .cfg_seq_to_scan  (cfg_seq_to_scan),
      .cfg_seq_to_timing(cfg_seq_to_timing),
      .cfg_seq_to_cma   (cfg_seq_to_cma),
      .cfg_seq_to_freq  (cfg_seq_to_freq),
      .cfg_seq_to_radius(cfg_seq_to_radius),
      .cfg_seq_to_dd    (cfg_seq_to_dd)
  );

endmodule
