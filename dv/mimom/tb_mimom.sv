module tb_mimom;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int WORDS = 1500;

  localparam int SYMS = LANES / 2;
  localparam int UPD = (LANES / 4 < 16) ? LANES / 4 : 16;
  localparam int SMP_W = 20 * LANES;
  localparam int SYM_W = 24 * SYMS;
  localparam int ERR_W = 24 * UPD;
  localparam int LATENCY = 11;
  localparam int QUIET = 30;
  localparam int MAX_CYCLES = 100000;

  import "DPI-C" function chandle ldbm_dpi_mimo_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_mimo_cfg(
    input chandle handle,
    input int taps,
    input int mode,
    input int mu_shift,
    input int init_spike,
    input int cma_r2
  );
  import "DPI-C" function void ldbm_dpi_mimo_checks(
    input chandle handle,
    input int format,
    input int sing_thresh,
    input int centre_thresh,
    input int centre_en
  );
  import "DPI-C" function void ldbm_dpi_mimo_row_cfg(
    input chandle handle,
    input int word,
    input int mode,
    input int cma_r2
  );
  import "DPI-C" function void ldbm_dpi_mimo_leave(
    input chandle handle,
    input int word,
    input int format
  );
  import "DPI-C" function int ldbm_dpi_mimo_events(
    input chandle handle,
    input int which
  );
  import "DPI-C" function void ldbm_dpi_mimo_clock(input chandle handle);
  import "DPI-C" function void ldbm_dpi_mimo_host_write(
    input chandle handle,
    input int filter,
    input int tap,
    input int value
  );
  import "DPI-C" function void ldbm_dpi_mimo_request_init(input chandle handle);
  import "DPI-C" function void ldbm_dpi_mimo_commit_now(input chandle handle);
  import "DPI-C" function void ldbm_dpi_mimo_dd_error(
    input chandle handle,
    input bit [ERR_W-1:0] err_x,
    input bit [ERR_W-1:0] err_y
  );
  import "DPI-C" function int ldbm_dpi_mimo_step(
    input chandle handle,
    input bit [SMP_W-1:0] x_in,
    input bit [SMP_W-1:0] y_in,
    input int token_in,
    output bit [SYM_W-1:0] x_out,
    output bit [SYM_W-1:0] y_out,
    output int token_out
  );
  import "DPI-C" function int ldbm_dpi_mimo_tap(
    input chandle handle,
    input int filter,
    input int tap
  );

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic commit_now;
  logic [3:0] sh_mimo_taps;
  logic [1:0] sh_format;
  logic [15:0] cfg_mimo_sing;
  logic [7:0] cfg_mimo_centre_thresh;
  logic cfg_mimo_centre_en;
  logic inc_cma_restart;
  logic inc_mimo_drop;
  logic inc_mimo_repeat;
  logic [1:0] cfg_eff_mimo_mode;
  logic [3:0] cfg_mimo_ctrl_mu_shift;
  logic cfg_mimo_ctrl_init_spike;
  logic mimo_init;
  logic [19:0] cfg_mimo_cma_r2;
  logic [1:0] cfg_mimo_tap_sel_filter;
  logic [3:0] cfg_mimo_tap_sel_tap;
  logic [31:0] cfg_mimo_tap_data;
  logic mimo_tap_wr;
  logic [31:0] st_mimo_tap;
  logic [SMP_W-1:0] mimo_x_in;
  logic [SMP_W-1:0] mimo_y_in;
  logic mimo_valid_in;
  logic mimo_token_in;
  logic [SYM_W-1:0] mimo_x_out;
  logic [SYM_W-1:0] mimo_y_out;
  logic mimo_valid_out;
  logic mimo_token_out;
  logic [ERR_W-1:0] mup_dd_err_x;
  logic [ERR_W-1:0] mup_dd_err_y;
  logic mup_dd_valid;

  // the top feeds the unit from the last stage of the reset tree, one clock after rst_n
  // held low with rst_n from the first clock, whatever the register starts at
  logic rst_delay_q;
  wire  unit_live = rst_n && rst_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_delay_q <= 1'b0;
    else rst_delay_q <= 1'b1;
  end

  ldb_mimo_eq #(
    .LANES(LANES)
  ) u_dut (
    .clk(clk),
    .rst_n({10{unit_live}}),
    .commit_now(commit_now),
    .sh_mimo_taps(sh_mimo_taps),
    .sh_format(sh_format),
    .cfg_eff_mimo_mode(cfg_eff_mimo_mode),
    .cfg_mimo_ctrl_mu_shift(cfg_mimo_ctrl_mu_shift),
    .cfg_mimo_ctrl_init_spike(cfg_mimo_ctrl_init_spike),
    .mimo_init(mimo_init),
    .cfg_mimo_cma_r2(cfg_mimo_cma_r2),
    .cfg_mimo_sing(cfg_mimo_sing),
    .cfg_mimo_centre_thresh(cfg_mimo_centre_thresh),
    .cfg_mimo_centre_en(cfg_mimo_centre_en),
    .cfg_mimo_tap_sel_filter(cfg_mimo_tap_sel_filter),
    .cfg_mimo_tap_sel_tap(cfg_mimo_tap_sel_tap),
    .cfg_mimo_tap_data(cfg_mimo_tap_data),
    .mimo_tap_wr(mimo_tap_wr),
    .st_mimo_tap(st_mimo_tap),
    .mimo_x_in(mimo_x_in),
    .mimo_y_in(mimo_y_in),
    .mimo_valid_in(mimo_valid_in),
    .mimo_token_in(mimo_token_in),
    .mimo_x_out(mimo_x_out),
    .mimo_y_out(mimo_y_out),
    .mimo_valid_out(mimo_valid_out),
    .mimo_token_out(mimo_token_out),
    .mup_dd_err_x(mup_dd_err_x),
    .mup_dd_err_y(mup_dd_err_y),
    .mup_dd_valid(mup_dd_valid),
    .inc_cma_restart(inc_cma_restart),
    .inc_mimo_drop(inc_mimo_drop),
    .inc_mimo_repeat(inc_mimo_repeat)
  );

  chandle model;
  string name;
  int cycle;
  int words_in;
  int words_out;
  int tokens_in_flight;
  int commit_wait;
  int commits;
  int immediate_commits;
  int inits;
  int host_writes;
  int tap_checks;
  int gap;
  int last_valid_cycle;
  int mode;
  int sing_arg;
  int centre_arg;
  bit pending_now;
  bit now_due;
  int forced_from;
  bit dd_due;
  real mix;
  int format;
  int modes;
  int rde_at;
  int random_checks;
  int host_traffic;
  string start;
  int min_restarts;
  int min_shifts;
  int noise;
  int r2_arg;
  int sing_toggle;
  int left_word;
  int row_word;
  bit starting;
  bit row_due;
  bit row_pending;
  int mode_changes;
  int events_seen[3];

  word_scoreboard #(
      .SAMPLES (SYMS),
      .SAMPLE_W(24),
      .PARTS   (2)
  ) out_sb;

  function automatic bit [9:0] sample(real value);
    int rounded;
    rounded = int'($floor(value + 0.5));
    if (rounded > 511) rounded = 511;
    if (rounded < -511) rounded = -511;
    return 10'(rounded);
  endfunction

  // one level of the format at an input RMS near 128 per part
  function automatic real level();
    int levels;
    levels = (format == 0) ? 1 : ((format == 1) ? 2 : 4);
    return real'((2 * int'($urandom_range(2 * levels - 1)) - 2 * levels + 1) * (128 / levels));
  endfunction

  // two streams at two samples per symbol, mixed between polarizations
  task automatic make_words(output bit [SMP_W-1:0] x, output bit [SMP_W-1:0] y);
    real a_re;
    real a_im;
    real b_re;
    real b_im;
    for (int s = 0; s < SYMS; s++) begin
      a_re = level();
      a_im = level();
      b_re = level();
      b_im = level();
      for (int half = 0; half < 2; half++) begin
        x[20*(2*s+half)+:10] = sample($cos(mix) * a_re - $sin(mix) * b_im + real'(uniform(noise)));
        x[20*(2*s+half)+10+:10] = sample($cos(mix) * a_im + $sin(mix) * b_re + real'(uniform(noise)));
        y[20*(2*s+half)+:10] = sample($cos(mix) * b_re - $sin(mix) * a_im + real'(uniform(noise)));
        y[20*(2*s+half)+10+:10] = sample($cos(mix) * b_im + $sin(mix) * a_re + real'(uniform(noise)));
      end
    end
  endtask

  task automatic push_cfg();
    ldbm_dpi_mimo_cfg(model, sh_mimo_taps, cfg_eff_mimo_mode, cfg_mimo_ctrl_mu_shift,
                      cfg_mimo_ctrl_init_spike, cfg_mimo_cma_r2);
    ldbm_dpi_mimo_checks(model, sh_format, cfg_mimo_sing, cfg_mimo_centre_thresh, cfg_mimo_centre_en);
  endtask

  // loop settings that may change under traffic
  task automatic change_settings();
    if (rde_at > 0 && words_in == rde_at) begin
      cfg_eff_mimo_mode = 2'd2;
      mode_changes++;
    end
    if (modes != 0 && $urandom_range(99) == 0) begin
      cfg_eff_mimo_mode = 2'($urandom_range(3));
      mode_changes++;
      $display("mimo: mode %0d from input word %0d, cycle %0d", cfg_eff_mimo_mode, words_in, cycle);
    end
    if (modes != 0 && $urandom_range(149) == 0) begin
      cfg_mimo_cma_r2 = 20'(400000 + $urandom_range(300000));
      $display("mimo: R2 %0d from input word %0d, cycle %0d", cfg_mimo_cma_r2, words_in, cycle);
    end
    if (modes != 0 && $urandom_range(149) == 0) begin
      cfg_mimo_ctrl_mu_shift = 4'(8 + $urandom_range(3));
      $display("mimo: MU_SHIFT %0d from input word %0d, cycle %0d", cfg_mimo_ctrl_mu_shift, words_in, cycle);
    end
    if (sing_toggle != 0) cfg_mimo_sing = ($urandom_range(1) != 0) ? 16'(sing_arg) : 16'd0;
    if (random_checks != 0 && $urandom_range(99) == 0) begin
      cfg_mimo_sing = ($urandom_range(3) == 0) ? 16'd0 : 16'($urandom_range(20000));
      cfg_mimo_centre_thresh = 8'($urandom_range(40));
    end
  endtask

  task automatic drive_word();
    bit [SMP_W-1:0] x;
    bit [SMP_W-1:0] y;
    bit [SYM_W-1:0] x_out;
    bit [SYM_W-1:0] y_out;
    int token;
    int token_out;
    make_words(x, y);
    change_settings();
    token = (commit_wait == 0 && tokens_in_flight == 0 && words_in % 2 == 0) ? 1 : 0;
    if (token != 0) begin
      commit_wait = -1;
      tokens_in_flight++;
      commits++;
    end
    mimo_x_in <= x;
    mimo_y_in <= y;
    mimo_valid_in <= 1'b1;
    mimo_token_in <= token[0];
    push_cfg();
    if (ldbm_dpi_mimo_step(model, x, y, token, x_out, y_out, token_out) != 0)
      out_sb.push({y_out, x_out}, token_out[0], cycle + LATENCY);
    words_in++;
    last_valid_cycle = cycle;
  endtask

  task automatic check_output();
    if (mimo_valid_out !== 1'b1) return;
    void'(out_sb.compare({mimo_y_out, mimo_x_out}, mimo_token_out, cycle));
    if (mimo_token_out === 1'b1) tokens_in_flight--;
    left_word = words_out;
    row_due = 1'b1;
    words_out++;
    dd_due = 1'b1;
  endtask

  // restart, drop and repeat pulses and the counts they make, against the model in every clock
  // the unit registers its inputs at the port, so its pulses are those the model gave a clock before
  logic [2:0] events_due = '0;
  int counts_due[3] = '{0, 0, 0};

  task automatic check_events();
    logic [2:0] pulses;
    pulses = {inc_mimo_repeat, inc_mimo_drop, inc_cma_restart};
    checks++;
    if (pulses !== events_due)
      fail($sformatf("check pulses %b in cycle %0d, the model expects %b", pulses, cycle, events_due));
    for (int e = 0; e < 3; e++) begin
      if (pulses[e] === 1'b1) events_seen[e]++;
      if (events_seen[e] != counts_due[e])
        fail($sformatf("count %0d is %0d after cycle %0d, the model counts %0d", e, events_seen[e], cycle,
                       counts_due[e]));
    end
    events_due = 3'(ldbm_dpi_mimo_events(model, 4));
    ldbm_dpi_mimo_clock(model);
    for (int e = 0; e < 3; e++) counts_due[e] = ldbm_dpi_mimo_events(model, 5 + e);
  endtask

  // the phase recovery stand-in returns one error word per output word
  task automatic send_dd_error();
    bit [ERR_W-1:0] err_x;
    bit [ERR_W-1:0] err_y;
    mup_dd_valid <= 1'b0;
    mup_dd_err_x <= {UPD{$urandom}};
    mup_dd_err_y <= {UPD{$urandom}};
    if (!dd_due) return;
    for (int u = 0; u < UPD; u++) begin
      err_x[24*u+:24] = {12'(uniform(150)), 12'(uniform(150))};
      err_y[24*u+:24] = {12'(uniform(150)), 12'(uniform(150))};
    end
    mup_dd_err_x <= err_x;
    mup_dd_err_y <= err_y;
    mup_dd_valid <= 1'b1;
    ldbm_dpi_mimo_dd_error(model, err_x, err_y);
    dd_due = 1'b0;
  endtask

  // stored taps are compared while no word is in flight
  task automatic check_tap();
    int expected;
    if (cycle - last_valid_cycle != QUIET - 3) return;
    expected = ldbm_dpi_mimo_tap(model, cfg_mimo_tap_sel_filter, cfg_mimo_tap_sel_tap);
    checks++;
    tap_checks++;
    if (st_mimo_tap !== 32'(expected))
      fail($sformatf("tap %0d of filter %0d reads %h in cycle %0d, expected %h",
                     cfg_mimo_tap_sel_tap, cfg_mimo_tap_sel_filter, st_mimo_tap, cycle,
                     32'(expected)));
  endtask

  task automatic drive();
    if (starting) return;
    mimo_valid_in <= 1'b0;
    mimo_token_in <= $urandom_range(1);
    mimo_x_in <= {LANES{$urandom}};
    mimo_y_in <= {LANES{$urandom}};
    commit_now <= 1'b0;
    mimo_init <= 1'b0;
    mimo_tap_wr <= 1'b0;
    if (words_in >= WORDS) return;
    if (commit_wait > 0) commit_wait--;

    if (gap > 0) begin
      gap--;
      if (gap == QUIET) begin
        cfg_mimo_tap_sel_filter <= 2'($urandom_range(3));
        cfg_mimo_tap_sel_tap <= 4'($urandom_range(15));
      end
      if (gap == 0 && tokens_in_flight == 0 && commit_wait < 0 && (now_due || $urandom_range(2) == 0)) begin
        sh_mimo_taps = 4'($urandom_range(15));
        commit_wait = -1;
        pending_now = 1'b1;
        now_due = 1'b0;
      end
      return;
    end

    // A seed that has not drawn the inits, commit_now or quiet gaps that the run must check gets
    // them in its last quarter, one every 20 words, so that every seed passes its own count check.
    if (words_in >= forced_from) begin
      if (host_traffic != 0 && inits < 2) begin
        host_write();
        request_init();
        forced_from = words_in + 20;
        return;
      end
      if (commit_wait < 0 && (immediate_commits < 1 || tap_checks < 5)) begin
        gap = QUIET + 10;
        now_due = (immediate_commits < 1);
        forced_from = words_in + 20;
        return;
      end
    end

    if (commit_wait < 0 && tokens_in_flight == 0 && $urandom_range(60) == 0) begin
      sh_mimo_taps = 4'($urandom_range(15));
      if (modes != 0) sh_format = 2'($urandom_range(2));
      commit_wait = 2;
    end
    if ($urandom_range(149) == 0) gap = QUIET + 10 + $urandom_range(20);
    else if ($urandom_range(4) != 0) drive_word();
    else if (host_traffic != 0 && $urandom_range(15) == 0) begin
      // host image write, then and now an init that is served by the next word
      host_write();
      if ($urandom_range(2) == 0) request_init();
    end
  endtask

  task automatic request_init();
    cfg_mimo_ctrl_init_spike = ($urandom_range(1) != 0);
    mimo_init <= 1'b1;
    push_cfg();
    ldbm_dpi_mimo_request_init(model);
    inits++;
  endtask

  task automatic host_write();
    bit [31:0] value;
    int filter;
    int tap;
    filter = $urandom_range(3);
    tap = $urandom_range(15);
    value = {16'(uniform(3000)), 16'(uniform(3000))};
    if (tap == 7 && (filter == 0 || filter == 3)) value[15:0] = 16'(7000 + $urandom_range(2000));
    cfg_mimo_tap_sel_filter <= 2'(filter);
    cfg_mimo_tap_sel_tap <= 4'(tap);
    cfg_mimo_tap_data <= value;
    mimo_tap_wr <= 1'b1;
    ldbm_dpi_mimo_host_write(model, filter, tap, int'(value));
    host_writes++;
  endtask

  initial begin
    bench = "mimo";
    out_sb = new("output", "token");
    out_sb.part_names = '{"x symbol", "y symbol"};
    if (!$value$plusargs("NAME=%s", name)) name = "mimom";
    if (!$value$plusargs("MODE=%d", mode)) mode = 1;
    if (!$value$plusargs("FORMAT=%d", format)) format = 0;
    if (!$value$plusargs("MODES=%d", modes)) modes = 0;
    if (!$value$plusargs("RDE_AT=%d", rde_at)) rde_at = 0;
    if (!$value$plusargs("CHECKS=%d", random_checks)) random_checks = 0;
    if (!$value$plusargs("HOST=%d", host_traffic)) host_traffic = 1;
    if (!$value$plusargs("START=%s", start)) start = "spike";
    starting = (start != "spike");
    if (!$value$plusargs("MIN_RESTARTS=%d", min_restarts)) min_restarts = 0;
    if (!$value$plusargs("MIN_SHIFTS=%d", min_shifts)) min_shifts = 0;
    if (!$value$plusargs("NOISE=%d", noise)) noise = 20;
    if (!$value$plusargs("R2=%d", r2_arg)) r2_arg = 524288;
    if (!$value$plusargs("SING_TOGGLE=%d", sing_toggle)) sing_toggle = 0;
    model = ldbm_dpi_mimo_new(LANES);
    sh_mimo_taps = 4'd15;
    cfg_eff_mimo_mode = 2'(mode);
    cfg_mimo_ctrl_mu_shift = 4'(mode == 3 ? 4 : 9);
    cfg_mimo_ctrl_init_spike = 1'b1;
    cfg_mimo_cma_r2 = 20'(r2_arg);
    sh_format = 2'(format);
    cfg_mimo_sing = 16'd4096;
    cfg_mimo_centre_thresh = 8'd16;
    cfg_mimo_centre_en = 1'b1;
    if (!$value$plusargs("SING=%d", sing_arg)) sing_arg = 4096;
    if (!$value$plusargs("CENTRE=%d", centre_arg)) centre_arg = 16;
    cfg_mimo_sing = 16'(sing_arg);
    cfg_mimo_centre_thresh = 8'(centre_arg);
    cfg_mimo_tap_sel_filter = '0;
    cfg_mimo_tap_sel_tap = '0;
    cfg_mimo_tap_data = '0;
    mimo_tap_wr = 1'b0;
    mimo_init = 1'b0;
    commit_now = 1'b0;
    mimo_valid_in = 1'b0;
    mimo_token_in = 1'b0;
    mup_dd_valid = 1'b0;
    commit_wait = -1;
    forced_from = 3 * WORDS / 4;
    mix = 0.4;
    release_reset(4);
    if (starting) begin
      @(negedge clk);
      start_taps();
      @(negedge clk);
      mimo_init <= 1'b0;
      starting = 1'b0;
    end
  end

  task automatic write_tap(int filter, int tap, int re);
    cfg_mimo_tap_sel_filter <= 2'(filter);
    cfg_mimo_tap_sel_tap <= 4'(tap);
    cfg_mimo_tap_data <= {16'd0, 16'(re)};
    mimo_tap_wr <= 1'b1;
    ldbm_dpi_mimo_host_write(model, filter, tap, int'({16'd0, 16'(re)}));
    @(negedge clk);
    mimo_tap_wr <= 1'b0;
  endtask

  // host taps of a start case, loaded by INIT before the first word
  task automatic start_taps();
    case (start)
      "late": begin
        write_tap(0, 11, 8192);
        write_tap(3, 11, 8192);
      end
      "early": begin
        write_tap(0, 3, 8192);
        write_tap(3, 3, 8192);
      end
      "sing0": begin
        write_tap(0, 7, 8192);
        write_tap(2, 7, 8192);
        write_tap(3, 7, 0);
      end
      "sing1": begin
        write_tap(0, 7, 8192);
        write_tap(2, 9, 8192);
        write_tap(3, 7, 0);
      end
      // rows equal at a quarter of the symbol rate, where taps 5 and 9 of yy cancel, but not at dc
      "band": begin
        write_tap(0, 7, 8192);
        write_tap(2, 7, 8192);
        write_tap(3, 5, 4096);
        write_tap(3, 9, 4096);
      end
      // rows proportional by a factor of ten, with tap sums near the top of the tap range
      "big": begin
        for (int tap = 3; tap <= 11; tap++) begin
          write_tap(0, tap, 20000);
          write_tap(1, tap, 4000);
          write_tap(2, tap, 2000);
          write_tap(3, tap, 400);
        end
      end
      // the same rows with the sign of yy turned, which are far from singular
      "big_clear": begin
        for (int tap = 3; tap <= 11; tap++) begin
          write_tap(0, tap, 20000);
          write_tap(1, tap, 4000);
          write_tap(2, tap, 2000);
          write_tap(3, tap, -400);
        end
      end
      // both outputs on x through taps of two LSB
      "tiny": begin
        write_tap(0, 7, 2);
        write_tap(2, 7, 2);
        write_tap(3, 7, 0);
      end
      default: $fatal(1, "unknown start %s", start);
    endcase
    cfg_mimo_ctrl_init_spike = 1'b0;
    mimo_init <= 1'b1;
    push_cfg();
    ldbm_dpi_mimo_request_init(model);
    inits++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (unit_live) begin
      check_output();
      check_tap();
      send_dd_error();
      if (pending_now) begin
        commit_now <= 1'b1;
        push_cfg();
        ldbm_dpi_mimo_commit_now(model);
        immediate_commits++;
        pending_now = 1'b0;
      end else drive();
      check_events();
      // a row takes the settings of the clock after its word leaves, driven one negedge later
      if (row_pending) begin
        ldbm_dpi_mimo_row_cfg(model, row_word, cfg_eff_mimo_mode, cfg_mimo_cma_r2);
        row_pending = 1'b0;
      end
      // the active format loads with the FORMAT sampled at the end of the clock in which the word leaves
      if (row_due) begin
        ldbm_dpi_mimo_leave(model, left_word, sh_format);
        row_word = left_word;
        row_pending = 1'b1;
        row_due = 1'b0;
      end
      if (words_in >= WORDS && out_sb.pending() == 0 && cycle - last_valid_cycle > QUIET)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    $display("mimo: %0d words, %0d commits by token, %0d by commit_now, %0d inits, %0d host writes, %0d tap readbacks",
             words_in, commits, immediate_commits, inits, host_writes, tap_checks);
    $display("mimo: %0d restarts, %0d drops, %0d repeats (model %0d %0d %0d), %0d mode changes",
             events_seen[0], events_seen[1], events_seen[2], ldbm_dpi_mimo_events(model, 1),
             ldbm_dpi_mimo_events(model, 2), ldbm_dpi_mimo_events(model, 3), mode_changes);
    if (commits < 3 || immediate_commits < 1 || (host_traffic != 0 && inits < 2) || tap_checks < 5)
      fail("too few commits, inits or readbacks");
    if (events_seen[0] != ldbm_dpi_mimo_events(model, 1) ||
        events_seen[1] != ldbm_dpi_mimo_events(model, 2) ||
        events_seen[2] != ldbm_dpi_mimo_events(model, 3))
      fail("check pulses differ from the model");
    if (events_seen[0] < min_restarts || events_seen[1] + events_seen[2] < min_shifts ||
        ((modes != 0 || rde_at > 0) && mode_changes < 1))
      fail("the case did not take its restarts, shifts or mode changes");
    if (words_out != words_in - 1)
      fail($sformatf("%0d words out for %0d words in", words_out, words_in));
    finish_run(name);
  endtask

endmodule
