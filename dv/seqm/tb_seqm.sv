module tb_seqm;

  import ldb_tb_pkg::*;
  import tb_acq_pkg::*;

  parameter int LANES = 16;
  parameter int CLOCKS = 400000;

  localparam int CLIP_W = $clog2(LANES) + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic auto_mode;
  logic adc_valid;
  logic los;
  logic stall;
  logic [79:0] power;
  logic [15:0] los_thresh;
  logic [CLIP_W-1:0] clip[4];
  logic [7:0] clip_freeze;
  logic bin_valid;
  logic bin_half;
  logic [15:0] tr_err;
  logic [8:0] slip_x;
  logic [8:0] slip_y;
  logic cma_restart;
  logic snr_low;
  logic [3:0] log2_avg;
  logic [1:0] format_active;
  logic format_done;
  logic [15:0] timeout[7];
  logic [15:0] slip_max;
  logic [15:0] tr_err_max;
  logic scan_done;
  logic [15:0] scan_est;
  logic bank_done;

  logic host_scan_start;
  wire scan_start;
  wire scan_host_done;
  wire scan_abort;
  wire bank_req;
  wire llr_en;
  wire tr_en;
  wire foe_en;
  wire cpr_en;
  wire foe_track;
  wire [1:0] mimo_mode;
  wire mimo_init;
  wire [15:0] seq_scan_est;
  wire [3:0] state;
  wire locked;
  wire inc_reacq;
  wire ev_lock_lost;
  wire ev_locked;

  string name;
  int event_rate;
  longint cycle;
  int visits[9];
  int reacqs;

  always #1.0416 clk = ~clk;

  ldb_seq #(
      .LANES(LANES)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_ctrl_auto           (auto_mode),
      .adc_valid               (adc_valid),
      .st_los                  (los),
      .regs_stall              (stall),
      .st_ing_power            (power),
      .cfg_ing_los_thresh      (los_thresh),
      .inc_clip_xi             (clip[0]),
      .inc_clip_xq             (clip[1]),
      .inc_clip_yi             (clip[2]),
      .inc_clip_yq             (clip[3]),
      .cfg_ing_ctrl_clip_freeze(clip_freeze),
      .scan_bin_valid          (bin_valid),
      .scan_bin_half           (bin_half),
      .st_tr_err               (tr_err),
      .inc_slip_x              (slip_x),
      .inc_slip_y              (slip_y),
      .inc_cma_restart         (cma_restart),
      .pmon_snr_low            (snr_low),
      .cfg_foe_ctrl_log2_avg   (log2_avg),
      .regs_format_active      (format_active),
      .regs_format_done        (format_done),
      .cfg_seq_to_signal       (timeout[0]),
      .cfg_seq_to_scan         (timeout[1]),
      .cfg_seq_to_timing       (timeout[2]),
      .cfg_seq_to_cma          (timeout[3]),
      .cfg_seq_to_freq         (timeout[4]),
      .cfg_seq_to_radius       (timeout[5]),
      .cfg_seq_to_dd           (timeout[6]),
      .cfg_seq_slip_max        (slip_max),
      .cfg_seq_tr_err_max      (tr_err_max),
      .scan_done               (scan_done),
      .scan_est                (scan_est),
      .host_scan_start         (host_scan_start),
      .scan_start              (scan_start),
      .scan_host_done          (scan_host_done),
      .scan_abort              (scan_abort),
      .seq_bank_req            (bank_req),
      .regs_bank_done          (bank_done),
      .seq_llr_en              (llr_en),
      .seq_tr_en               (tr_en),
      .seq_foe_en              (foe_en),
      .seq_cpr_en              (cpr_en),
      .seq_foe_track           (foe_track),
      .seq_mimo_mode           (mimo_mode),
      .seq_mimo_init           (mimo_init),
      .seq_scan_est            (seq_scan_est),
      .st_seq_state            (state),
      .st_locked               (locked),
      .inc_reacq               (inc_reacq),
      .ev_lock_lost            (ev_lock_lost),
      .ev_locked               (ev_locked)
  );

  // rare events, about event_rate per million clocks each
  function automatic bit rare(input int scale = 1);
    return $urandom_range(999999) < event_rate * scale;
  endfunction

  // the block side: blocks every two words, a scan that ends some hundred clocks after its start,
  // and a register block that answers the bank request
  int block_phase;
  int scan_left;
  int bank_left;
  int los_left;
  int stall_left;
  int clip_left;
  int tr_bad_left;
  int snr_low_left;

  // the slip window case has no random events and places slips around the end of each first window in LOCKED
  bit slip_window_case;
  bit slip_edge_case;
  bit snr_low_case;
  int snr_low_dd;
  int snr_low_locked;
  int locked_words;
  int lock_losses;
  bit valid_now;
  int word_now;

  always @(negedge clk) begin
    if (!rst_n) begin
      locked_words <= 0;
      block_phase <= 0;
      scan_left <= 0;
      bank_left <= 0;
      los_left <= 0;
      stall_left <= 0;
      clip_left <= 0;
      tr_bad_left <= 0;
      snr_low_left <= 0;
    end else begin
      valid_now = stall_left == 0 && $urandom_range(99) >= 10;
      adc_valid <= valid_now;
      word_now = state == 4'd8 && valid_now ? locked_words + 1 : 0;
      locked_words <= state == 4'd8 ? locked_words + int'(valid_now) : 0;
      block_phase <= (block_phase + 1) % 5;
      bin_valid <= block_phase >= 3;
      bin_half <= block_phase == 4;
      tr_err <= 16'(tr_bad_left > 0 ? 16'h3000 + $urandom_range(255) :
                    $urandom_range(2 * 16'h0800) - 16'h0800);

      // power and loss of signal
      los <= los_left > 0;
      for (int k = 0; k < 4; k++)
        power[20*k+:20] <= 20'(los_left > 0 ? $urandom_range(16'h00FF) : 16'h0100 + $urandom_range(5000));
      stall <= stall_left > 0 && stall_left < 1000;
      for (int k = 0; k < 4; k++) clip[k] <= CLIP_W'(clip_left > 0 ? $urandom_range(3) : 0);

      if (slip_edge_case) begin
        // the word before the last one still counts in the old window
        slip_x <= word_now == 60000 ? 9'd10 : 9'd0;
        slip_y <= word_now == 65535 ? 9'd7 : 9'd0;
      end else if (slip_window_case) begin
        slip_x <= word_now == 60000 || word_now == 65536 ? 9'd10 : 9'd0;
        slip_y <= word_now == 65537 ? 9'd7 : 9'd0;
      end else begin
        slip_x <= rare(2) ? 9'($urandom_range(1, 2)) : 9'd0;
        slip_y <= rare(2) ? 9'd1 : 9'd0;
      end
      cma_restart <= rare(2);
      // the monitor holds its flag from one window end to the next
      snr_low <= snr_low_left > 0;
      format_done <= rare();
      host_scan_start <= rare(50);

      // scan and bank answers
      scan_done <= scan_left == 1;
      if (scan_left == 1) scan_est <= 16'($urandom_range(16800) - 8400);
      bank_done <= bank_left == 1;

      scan_left <= scan_start ? 300 + $urandom_range(400) : scan_abort ? 0 : scan_left > 0 ? scan_left - 1 : 0;
      bank_left <= bank_req && bank_left == 0 && !bank_done ? 2 + $urandom_range(80) :
          bank_left > 0 ? bank_left - 1 : 0;
      los_left <= los_left > 0 ? los_left - 1 : rare() ? 200 + $urandom_range(400) : 0;
      stall_left <= stall_left > 0 ? stall_left - 1 : rare() ? 1200 : 0;
      clip_left <= clip_left > 0 ? clip_left - 1 : rare(2) ? 4 + $urandom_range(30) : 0;
      tr_bad_left <= tr_bad_left > 0 ? tr_bad_left - 1 : rare() ? 10 + $urandom_range(100) : 0;
      snr_low_left <= snr_low_left > 0 ? snr_low_left - 1 :
          snr_low_case && (state == 4'd7 || state == 4'd8) && rare(20) ? 1 + $urandom_range(300) : 0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      visits[state]++;
      if (snr_low && state == 4'd7) snr_low_dd++;
      if (snr_low && state == 4'd8) snr_low_locked++;
      if (inc_reacq) reacqs++;
      if (ev_lock_lost) lock_losses++;
    end
  end

  initial begin
    bench = "sequencer";
    if (!$value$plusargs("NAME=%s", name)) name = "seqm";
    if (!$value$plusargs("RATE=%d", event_rate)) event_rate = 40;
    slip_window_case = $test$plusargs("SLIP_WINDOW");
    slip_edge_case = $test$plusargs("SLIP_EDGE");
    snr_low_case = $test$plusargs("SNR_LOW");
    if (slip_window_case) event_rate = 0;
    lock_losses = 0;
    auto_mode = 1'b0;
    adc_valid = 1'b0;
    los = 1'b0;
    stall = 1'b0;
    power = '0;
    los_thresh = 16'h0100;
    clip_freeze = 8'd4;
    for (int k = 0; k < 4; k++) clip[k] = '0;
    bin_valid = 1'b0;
    bin_half = 1'b0;
    tr_err = '0;
    slip_x = '0;
    slip_y = '0;
    cma_restart = 1'b0;
    snr_low = 1'b0;
    log2_avg = 4'd4;
    format_active = 2'd0;
    format_done = 1'b0;
    timeout = '{16'd512, 16'd9000, 16'd6000, 16'd10000, 16'd2000, 16'd5000, 16'd5000};
    slip_max = 16'd16;
    tr_err_max = 16'h2000;
    scan_done = 1'b0;
    host_scan_start = 1'b0;
    scan_est = '0;
    bank_done = 1'b0;
    cycle = 0;
    reacqs = 0;
    compare_on = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    auto_mode = 1'b1;

    // settings change in manual mode only, where a host scan may also run
    for (int run = 0; run < (slip_window_case ? 0 : 8); run++) begin
      repeat (CLOCKS / 8) @(negedge clk);
      auto_mode = 1'b0;
      repeat (20) @(negedge clk);
      host_scan_start <= 1'b1;
      repeat (1000) @(negedge clk);
      format_active = 2'($urandom_range(2));
      log2_avg = 4'($urandom_range(3, 5));
      tr_err_max = 16'(run % 2 ? 16'h1800 : 16'h2000);
      slip_max = 16'(run % 3);
      timeout[$urandom_range(6)] = 16'(run % 4 == 3 ? 0 : 200 + $urandom_range(3000));
      if (run == 5) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      auto_mode = 1'b1;
    end

    if (slip_window_case) repeat (CLOCKS) @(negedge clk);
    $display("seqm: clocks per state %p, %0d reacquisitions, %0d losses of lock", visits, reacqs, lock_losses);
    checks++;
    if (visits[8] == 0) fail("LOCKED never reached");

    // 10 slips in each window keep the lock, and the 7 after the window end lose it only when
    // the new window starts with the 10 slips of its last word
    if (snr_low_case) begin
      $display("seqm: SNR low in %0d clocks of DD and %0d of LOCKED", snr_low_dd, snr_low_locked);
      checks++;
      if (snr_low_dd == 0 || snr_low_locked == 0) fail("the SNR-low input never met DD and LOCKED");
    end
    if (slip_window_case) begin
      checks++;
      if (lock_losses == 0) fail("no loss of lock at the slip window end");
    end
    finish_run(name);
  end

endmodule
