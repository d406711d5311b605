module tb_foem;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int WORDS = 3000;

  localparam int SYMS = LANES / 2;
  localparam int UPD = (LANES / 4 < 16) ? LANES / 4 : 16;
  localparam int SYM_W = 24 * SYMS;
  localparam int ROT_BUS_W = 26 * UPD;
  localparam int LATENCY = 7;
  localparam int QUIET = 20;
  localparam int MAX_CYCLES = 100000;
  localparam int FT_DELAY = 24;

  import "DPI-C" function chandle ldbm_dpi_foe_new(
    input int lanes,
    input int upd
  );
  import "DPI-C" function void ldbm_dpi_foe_cfg(
    input chandle handle,
    input int foe_en,
    input int log2_avg,
    input int gain_shift,
    input int acq
  );
  import "DPI-C" function void ldbm_dpi_foe_write(
    input chandle handle,
    input int freq
  );
  import "DPI-C" function void ldbm_dpi_foe_step(
    input chandle handle,
    input bit [SYM_W-1:0] x_in,
    input bit [SYM_W-1:0] y_in,
    output bit [SYM_W-1:0] x_out,
    output bit [SYM_W-1:0] y_out,
    output bit [ROT_BUS_W-1:0] rot_out
  );
  import "DPI-C" function void ldbm_dpi_foe_track_cfg(
    input chandle handle,
    input int track,
    input int freeze
  );
  import "DPI-C" function void ldbm_dpi_foe_increment(
    input chandle handle,
    input int increment,
    input int gain
  );
  import "DPI-C" function int ldbm_dpi_foe_track_sum(input chandle handle);
  import "DPI-C" function int ldbm_dpi_foe_late(input chandle handle);
  import "DPI-C" function int ldbm_dpi_foe_applied(input chandle handle);
  import "DPI-C" function int ldbm_dpi_foe_estimate(input chandle handle);
  import "DPI-C" function int ldbm_dpi_foe_freq(input chandle handle);

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic commit_now;
  logic cfg_eff_foe_en;
  logic [3:0] cfg_foe_ctrl_log2_avg;
  logic [3:0] cfg_foe_ctrl_gain_shift;
  logic cfg_foe_ctrl_acq;
  logic cfg_foe_ctrl_track;
  logic cfg_foe_ctrl_freeze;
  logic [7:0] cfg_foe_track_gain;
  logic [27:0] st_foe_track_sum;
  logic [9:0] foe_ft_inc;
  logic foe_ft_valid;
  logic [23:0] cfg_foe_freq;
  logic foe_freq_wr;
  logic [23:0] st_foe_est;
  logic [23:0] st_foe_freq;
  logic [SYM_W-1:0] foe_x_in;
  logic [SYM_W-1:0] foe_y_in;
  logic foe_valid_in;
  logic foe_token_in;
  logic [SYM_W-1:0] foe_x_out;
  logic [SYM_W-1:0] foe_y_out;
  logic foe_valid_out;
  logic foe_token_out;
  logic [ROT_BUS_W-1:0] foe_rot_out;

  ldb_foe #(
    .LANES(LANES)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .commit_now(commit_now),
    .cfg_eff_foe_en(cfg_eff_foe_en),
    .cfg_foe_ctrl_log2_avg(cfg_foe_ctrl_log2_avg),
    .cfg_foe_ctrl_gain_shift(cfg_foe_ctrl_gain_shift),
    .cfg_foe_ctrl_acq(cfg_foe_ctrl_acq),
    .cfg_foe_ctrl_track(cfg_foe_ctrl_track),
    .cfg_foe_ctrl_freeze(cfg_foe_ctrl_freeze),
    .cfg_foe_track_gain(cfg_foe_track_gain),
    .cfg_foe_freq(cfg_foe_freq),
    .foe_freq_wr(foe_freq_wr),
    .st_foe_est(st_foe_est),
    .st_foe_freq(st_foe_freq),
    .st_foe_track_sum(st_foe_track_sum),
    .foe_ft_inc(foe_ft_inc),
    .foe_ft_valid(foe_ft_valid),
    .foe_x_in(foe_x_in),
    .foe_y_in(foe_y_in),
    .foe_valid_in(foe_valid_in),
    .foe_token_in(foe_token_in),
    .foe_x_out(foe_x_out),
    .foe_y_out(foe_y_out),
    .foe_valid_out(foe_valid_out),
    .foe_token_out(foe_token_out),
    .foe_rot_out(foe_rot_out)
  );

  chandle model;
  string name;
  int cycle;
  int words_in;
  int words_out;
  int gap;
  int last_valid_cycle;
  int acq;
  int writes;
  int status_checks;
  bit pending_write;
  real carrier;
  real offset;
  int track;
  int freeze;
  int increment_sent;
  bit increment_taken;
  int increments;
  int gain_changes;
  int track_checks;

  // increments of the emulated CPR, each due a fixed number of clocks after the next word
  int increment_due[$];
  int increment_value[$];

  // side bits the rotation bus and the token
  word_scoreboard #(
      .SAMPLES (SYMS),
      .SAMPLE_W(24),
      .PARTS   (2),
      .SIDE_W  (ROT_BUS_W + 1)
  ) out_sb;

  function automatic bit [11:0] part(real value);
    int rounded;
    rounded = int'($floor(value + 0.5));
    if (rounded > 2047) rounded = 2047;
    if (rounded < -2048) rounded = -2048;
    return 12'(rounded);
  endfunction

  // qpsk with a frequency offset and noise, now and then raw codes
  function automatic bit [SYM_W-1:0] make_word(real first_phase);
    bit [SYM_W-1:0] word;
    real re;
    real im;
    real phase;
    for (int s = 0; s < SYMS; s++) begin
      phase = first_phase + offset * real'(s);
      re = ($urandom_range(1) != 0) ? 512.0 : -512.0;
      im = ($urandom_range(1) != 0) ? 512.0 : -512.0;
      re = re + real'(uniform(60));
      im = im + real'(uniform(60));
      word[24*s+:12] = part(re * $cos(phase) - im * $sin(phase));
      word[24*s+12+:12] = part(re * $sin(phase) + im * $cos(phase));
      if ($urandom_range(299) == 0) word[24*s+:24] = 24'($urandom);
    end
    return word;
  endfunction

  // mostly the jitter of a locked phase search, now and then a large step or the extremes
  function automatic int make_increment();
    case ($urandom_range(19))
      0: return ($urandom_range(1) != 0) ? 480 : -512;
      1, 2: return int'($urandom_range(992)) - 512;
      default: return int'($urandom_range(12)) - 6;
    endcase
  endfunction

  // an increment is multiplied with the gain of the clock after the one that carries it
  task automatic drive_increment();
    if (increment_taken) begin
      ldbm_dpi_foe_increment(model, increment_sent, int'(cfg_foe_track_gain));
      increments++;
      increment_taken = 1'b0;
    end
    foe_ft_valid <= 1'b0;
    if (increment_due.size() != 0 && increment_due[0] <= cycle) begin
      increment_sent = increment_value.pop_front();
      void'(increment_due.pop_front());
      foe_ft_inc <= 10'(increment_sent);
      foe_ft_valid <= 1'b1;
      increment_taken = 1'b1;
    end else if ($urandom_range(3) == 0) begin
      foe_ft_inc <= 10'($urandom);
    end
  endtask

  task automatic drive_word();
    bit [SYM_W-1:0] x;
    bit [SYM_W-1:0] y;
    bit [SYM_W-1:0] x_out;
    bit [SYM_W-1:0] y_out;
    bit [ROT_BUS_W-1:0] rot;
    int token;

    // settings taken with the word
    if (track == 0 && $urandom_range(400) == 0) cfg_eff_foe_en = ~cfg_eff_foe_en;
    if (track != 0 && $urandom_range(cfg_eff_foe_en ? 800 : 100) == 0) cfg_eff_foe_en = ~cfg_eff_foe_en;
    if ($urandom_range(300) == 0) cfg_foe_ctrl_log2_avg = 4'($urandom_range(5));
    if ($urandom_range(300) == 0) cfg_foe_ctrl_gain_shift = 4'($urandom_range(2, 8));
    if (acq == 2 && $urandom_range(300) == 0) cfg_foe_ctrl_acq = ~cfg_foe_ctrl_acq;
    // tracking for most words, frozen now and then
    if (track == 2 && $urandom_range(cfg_foe_ctrl_track ? 400 : 100) == 0)
      cfg_foe_ctrl_track = ~cfg_foe_ctrl_track;
    if (freeze != 0 && $urandom_range(cfg_foe_ctrl_freeze ? 100 : 500) == 0)
      cfg_foe_ctrl_freeze = ~cfg_foe_ctrl_freeze;
    if ($urandom_range(500) == 0) offset = 6.283185307179586 * real'(uniform(1000)) / 10000.0;

    x = make_word(carrier);
    y = make_word(carrier + 1.0);
    carrier += offset * real'(SYMS);
    token = ($urandom_range(20) == 0) ? 1 : 0;
    foe_x_in <= x;
    foe_y_in <= y;
    foe_valid_in <= 1'b1;
    foe_token_in <= token[0];
    ldbm_dpi_foe_cfg(model, cfg_eff_foe_en, cfg_foe_ctrl_log2_avg, cfg_foe_ctrl_gain_shift,
                     cfg_foe_ctrl_acq);
    ldbm_dpi_foe_track_cfg(model, cfg_foe_ctrl_track, cfg_foe_ctrl_freeze);
    ldbm_dpi_foe_step(model, x, y, x_out, y_out, rot);
    if (words_in > 0) begin
      increment_due.push_back(cycle + FT_DELAY);
      increment_value.push_back(make_increment());
    end
    out_sb.push({y_out, x_out}, {rot, token[0]}, cycle + LATENCY);
    words_in++;
    last_valid_cycle = cycle;
  endtask

  task automatic check_output();
    if (foe_valid_out !== 1'b1) return;
    void'(out_sb.compare({foe_y_out, foe_x_out}, {foe_rot_out, foe_token_out}, cycle));
    words_out++;
  endtask

  // the estimator and the frequency hold between valid words
  task automatic check_status();
    if (cycle - last_valid_cycle != QUIET || words_in == 0) return;
    checks++;
    status_checks++;
    track_checks++;
    if (st_foe_track_sum !== 28'(ldbm_dpi_foe_track_sum(model)))
      fail($sformatf("track sum %h in cycle %0d, expected %h", st_foe_track_sum, cycle,
                     28'(ldbm_dpi_foe_track_sum(model))));
    if (st_foe_est !== 24'(ldbm_dpi_foe_estimate(model)) ||
        st_foe_freq !== 24'(ldbm_dpi_foe_freq(model)))
      fail($sformatf("estimate %h frequency %h in cycle %0d, expected %h %h", st_foe_est,
                     st_foe_freq, cycle, 24'(ldbm_dpi_foe_estimate(model)),
                     24'(ldbm_dpi_foe_freq(model))));
  endtask

  task automatic drive();
    foe_valid_in <= 1'b0;
    foe_token_in <= $urandom_range(1);
    foe_x_in <= {SYMS{$urandom}};
    foe_y_in <= {SYMS{$urandom}};
    foe_freq_wr <= 1'b0;
    commit_now <= 1'b0;
    if (words_in >= WORDS) return;
    if (gap > 0) begin
      gap--;
      if (gap == QUIET + 5 && $urandom_range(1) != 0) commit_now <= 1'b1;
      return;
    end
    if ($urandom_range(250) == 0) gap = QUIET + 10 + $urandom_range(20);
    else if ($urandom_range(3) != 0) drive_word();
    else if ($urandom_range(40) == 0) begin
      // a write is served by the next valid word in a later clock
      cfg_foe_freq <= 24'(uniform(700000));
      foe_freq_wr <= 1'b1;
      writes++;
      pending_write = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("NAME=%s", name)) name = "foem";
    if (!$value$plusargs("ACQ=%d", acq)) acq = 2;
    if (!$value$plusargs("TRACK=%d", track)) track = 0;
    if (!$value$plusargs("FREEZE=%d", freeze)) freeze = 0;
    bench = "foe";
    out_sb = new("output", "rotation and token");
    out_sb.part_names = '{"x symbol", "y symbol"};
    model = ldbm_dpi_foe_new(LANES, UPD);
    cfg_eff_foe_en = 1'b1;
    cfg_foe_ctrl_log2_avg = 4'd2;
    cfg_foe_ctrl_gain_shift = 4'd3;
    cfg_foe_ctrl_acq = (acq == 0) ? 1'b0 : 1'b1;
    cfg_foe_ctrl_track = (track == 0) ? 1'b0 : 1'b1;
    cfg_foe_ctrl_freeze = 1'b0;
    cfg_foe_track_gain = 8'd32;
    foe_ft_inc = '0;
    foe_ft_valid = 1'b0;
    cfg_foe_freq = '0;
    foe_freq_wr = 1'b0;
    commit_now = 1'b0;
    foe_valid_in = 1'b0;
    foe_token_in = 1'b0;
    offset = 0.02;
    release_reset(4);
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_output();
      check_status();
      if (pending_write) begin
        ldbm_dpi_foe_write(model, int'(cfg_foe_freq));
        pending_write = 1'b0;
      end
      if ($urandom_range(200) == 0) begin
        cfg_foe_track_gain = 8'($urandom_range(96));
        gain_changes++;
      end
      drive_increment();
      drive();
      if (words_in >= WORDS && out_sb.pending() == 0 && increment_due.size() == 0 && !increment_taken &&
          cycle - last_valid_cycle > QUIET)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    $display("foe: %0d words, %0d frequency writes, %0d status readbacks, %0d increments, %0d applied, %0d gain changes",
             words_in, writes, status_checks, increments, ldbm_dpi_foe_applied(model), gain_changes);
    if (writes < 3 || status_checks < 5) fail("too few writes or readbacks");
    if (ldbm_dpi_foe_late(model) != 0)
      fail($sformatf("%0d words met no correction, the emulated CPR was late", ldbm_dpi_foe_late(model)));
    if (track != 0 && ldbm_dpi_foe_applied(model) < WORDS / 10)
      fail($sformatf("only %0d corrections applied", ldbm_dpi_foe_applied(model)));
    if (track == 0 && ldbm_dpi_foe_applied(model) != 0)
      fail("corrections applied with TRACK clear");
    finish_run(name);
  endtask

endmodule
