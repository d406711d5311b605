module tb_seqm;

  import ldb_tb_pkg::*;
  import tb_acq_pkg::*;

  parameter int LANES = 16;
  parameter int CLOCKS = 400000;

  localparam int CLIP_W = $clog2(LANES) + 1;

  localparam real HALF_PERIOD = 1.0416;

  `include "ldb_tb_unit.svh"

  logic cfg_ctrl_auto;
  logic adc_valid;
  logic st_los;
  logic regs_stall;
  logic [79:0] st_ing_power;
  logic [15:0] cfg_ing_los_thresh;
  logic [CLIP_W-1:0] clip[4];
  logic [7:0] cfg_ing_ctrl_clip_freeze;
  logic scan_bin_valid;
  logic scan_bin_half;
  logic [15:0] st_tr_err;
  logic [8:0] inc_slip_x;
  logic [8:0] inc_slip_y;
  logic inc_cma_restart;
  logic pmon_snr_low;
  logic [3:0] cfg_foe_ctrl_log2_avg;
  logic [1:0] regs_format_active;
  logic regs_format_done;
  logic [15:0] timeout[7];
  logic [15:0] cfg_seq_slip_max;
  logic [15:0] cfg_seq_tr_err_max;
  logic scan_done;
  logic [15:0] scan_est;
  logic regs_bank_done;
  wire [CLIP_W-1:0] inc_clip_xi = clip[0];
  wire [CLIP_W-1:0] inc_clip_xq = clip[1];
  wire [CLIP_W-1:0] inc_clip_yi = clip[2];
  wire [CLIP_W-1:0] inc_clip_yq = clip[3];
  wire [15:0] cfg_seq_to_signal = timeout[0];
  wire [15:0] cfg_seq_to_scan = timeout[1];
  wire [15:0] cfg_seq_to_timing = timeout[2];
  wire [15:0] cfg_seq_to_cma = timeout[3];
  wire [15:0] cfg_seq_to_freq = timeout[4];
  wire [15:0] cfg_seq_to_radius = timeout[5];
  wire [15:0] cfg_seq_to_dd = timeout[6];

  logic host_scan_start;
  wire scan_start;
  wire scan_host_done;
  wire scan_abort;
  wire seq_bank_req;
  wire seq_llr_en;
  wire seq_tr_en;
  wire seq_foe_en;
  wire seq_cpr_en;
  wire seq_foe_acq;
  wire seq_foe_track;
  wire [1:0] seq_mimo_mode;
  wire seq_mimo_init;
  wire [15:0] seq_scan_est;
  wire [3:0] st_seq_state;
  wire st_locked;
  wire inc_reacq;
  wire ev_lock_lost;
  wire ev_locked;

  string name;
  int event_rate;
  longint cycle;
  int visits[9];
  int reacqs;

  ldb_seq #(
      .LANES(LANES)
  ) dut (.*);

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
      // the sequencer samples its inputs, so its first LOCKED clock counts the word of the clock before
      word_now = st_seq_state == 4'd8 && valid_now ? locked_words + 1 : 0;
      locked_words <= st_seq_state == 4'd8 ? locked_words + int'(valid_now) : int'(valid_now);
      block_phase <= (block_phase + 1) % 5;
      scan_bin_valid <= block_phase >= 3;
      scan_bin_half <= block_phase == 4;
      st_tr_err <= 16'(tr_bad_left > 0 ? 16'h3000 + $urandom_range(255) :
                    $urandom_range(2 * 16'h0800) - 16'h0800);

      // st_ing_power and loss of signal
      st_los <= los_left > 0;
      for (int k = 0; k < 4; k++)
        st_ing_power[20*k+:20] <= 20'(los_left > 0 ? $urandom_range(16'h00FF) : 16'h0100 + $urandom_range(5000));
      regs_stall <= stall_left > 0 && stall_left < 1000;
      for (int k = 0; k < 4; k++) clip[k] <= CLIP_W'(clip_left > 0 ? $urandom_range(3) : 0);

      if (slip_edge_case) begin
        // the word before the last one still counts in the old window
        inc_slip_x <= word_now == 60000 ? 9'd10 : 9'd0;
        inc_slip_y <= word_now == 65535 ? 9'd7 : 9'd0;
      end else if (slip_window_case) begin
        inc_slip_x <= word_now == 60000 || word_now == 65536 ? 9'd10 : 9'd0;
        inc_slip_y <= word_now == 65537 ? 9'd7 : 9'd0;
      end else begin
        inc_slip_x <= rare(2) ? 9'($urandom_range(1, 2)) : 9'd0;
        inc_slip_y <= rare(2) ? 9'd1 : 9'd0;
      end
      inc_cma_restart <= rare(2);
      // the monitor holds its flag from one window end to the next
      pmon_snr_low <= snr_low_left > 0;
      regs_format_done <= rare();
      host_scan_start <= rare(50);

      // scan and bank answers
      scan_done <= scan_left == 1;
      if (scan_left == 1) scan_est <= 16'($urandom_range(16800) - 8400);
      regs_bank_done <= bank_left == 1;

      scan_left <= scan_start ? 300 + $urandom_range(400) : scan_abort ? 0 : scan_left > 0 ? scan_left - 1 : 0;
      bank_left <= seq_bank_req && bank_left == 0 && !regs_bank_done ? 2 + $urandom_range(80) :
          bank_left > 0 ? bank_left - 1 : 0;
      los_left <= los_left > 0 ? los_left - 1 : rare() ? 200 + $urandom_range(400) : 0;
      stall_left <= stall_left > 0 ? stall_left - 1 : rare() ? 1200 : 0;
      clip_left <= clip_left > 0 ? clip_left - 1 : rare(2) ? 4 + $urandom_range(30) : 0;
      tr_bad_left <= tr_bad_left > 0 ? tr_bad_left - 1 : rare() ? 10 + $urandom_range(100) : 0;
      snr_low_left <= snr_low_left > 0 ? snr_low_left - 1 :
          snr_low_case && (st_seq_state == 4'd7 || st_seq_state == 4'd8) && rare(20) ? 1 + $urandom_range(300) : 0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      visits[st_seq_state]++;
      if (pmon_snr_low && st_seq_state == 4'd7) snr_low_dd++;
      if (pmon_snr_low && st_seq_state == 4'd8) snr_low_locked++;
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
    cfg_ctrl_auto = 1'b0;
    adc_valid = 1'b0;
    st_los = 1'b0;
    regs_stall = 1'b0;
    st_ing_power = '0;
    cfg_ing_los_thresh = 16'h0100;
    cfg_ing_ctrl_clip_freeze = 8'd4;
    for (int k = 0; k < 4; k++) clip[k] = '0;
    scan_bin_valid = 1'b0;
    scan_bin_half = 1'b0;
    st_tr_err = '0;
    inc_slip_x = '0;
    inc_slip_y = '0;
    inc_cma_restart = 1'b0;
    pmon_snr_low = 1'b0;
    cfg_foe_ctrl_log2_avg = 4'd4;
    regs_format_active = 2'd0;
    regs_format_done = 1'b0;
    timeout = '{16'd512, 16'd9000, 16'd6000, 16'd10000, 16'd2000, 16'd5000, 16'd5000};
    cfg_seq_slip_max = 16'd16;
    cfg_seq_tr_err_max = 16'h2000;
    scan_done = 1'b0;
    host_scan_start = 1'b0;
    scan_est = '0;
    regs_bank_done = 1'b0;
    cycle = 0;
    reacqs = 0;
    compare_on = 1'b1;
    release_reset(3);
    repeat (20) @(negedge clk);
    cfg_ctrl_auto = 1'b1;

    // settings change in manual mode only, where a host scan may also run
    for (int run = 0; run < (slip_window_case ? 0 : 8); run++) begin
      repeat (CLOCKS / 8) @(negedge clk);
      cfg_ctrl_auto = 1'b0;
      repeat (20) @(negedge clk);
      host_scan_start <= 1'b1;
      repeat (1000) @(negedge clk);
      regs_format_active = 2'($urandom_range(2));
      cfg_foe_ctrl_log2_avg = 4'($urandom_range(3, 5));
      cfg_seq_tr_err_max = 16'(run % 2 ? 16'h1800 : 16'h2000);
      cfg_seq_slip_max = 16'(run % 3);
      timeout[$urandom_range(6)] = 16'(run % 4 == 3 ? 0 : 200 + $urandom_range(3000));
      if (run == 5) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      cfg_ctrl_auto = 1'b1;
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
