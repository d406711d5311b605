`timescale 1ns / 1ps

module tb_pmon;

  parameter int LANES = 16;

  localparam int SYMS = LANES / 2;
  localparam int LOG2_SYMS = $clog2(SYMS);
  localparam int BUS_W = 24 * SYMS;
  localparam int SUMS_SEEN = 7 + LOG2_SYMS;
  localparam int FLAG_AFTER_SUMS = 3;
  localparam int WINDOW_LOG2_MAX = 24;
  localparam longint SIG_LIMIT = 64'd411041792;
  localparam longint ERR_LIMIT = 64'd1207959552;

  localparam logic [13:0] WORD_CTRL = 14'h0300;
  localparam logic [13:0] WORD_SIG_X = 14'h0301;
  localparam logic [13:0] WORD_ERR_X = 14'h0302;
  localparam logic [13:0] WORD_SIG_Y = 14'h0303;
  localparam logic [13:0] WORD_ERR_Y = 14'h0304;
  localparam logic [13:0] WORD_SNR_MIN = 14'h0305;
  localparam logic [13:0] WORD_SCAN_EST = 14'h0306;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // stimulus
  logic [BUS_W-1:0] x_in = '0;
  logic [BUS_W-1:0] y_in = '0;
  logic valid_in = 1'b0;
  logic token_in = 1'b0;
  logic commit_now = 1'b0;
  logic [1:0] sh_format = 2'd0;
  logic reg_write = 1'b0;
  logic reg_read = 1'b0;
  logic [13:0] reg_word = '0;
  logic [31:0] reg_data = '0;
  logic [15:0] scan_est = 16'h8123;

  wire [31:0] sig_x, err_x, sig_y, err_y;
  wire snr_low;
  wire [4:0] log2_symbols;
  wire [15:0] snr_min;
  wire read_hit, read_only;
  wire [31:0] read_value;
  wire ctrl_write = reg_write && (reg_word == WORD_CTRL);

  ldb_pmon #(
      .LANES(LANES)
  ) u_pmon (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .commit_now                (commit_now),
      .sh_format                 (sh_format),
      .cfg_pmon_ctrl_log2_symbols(log2_symbols),
      .pmon_ctrl_wr              (ctrl_write),
      .cfg_pmon_snr_min          (snr_min),
      .pmon_x_in                 (x_in),
      .pmon_y_in                 (y_in),
      .pmon_valid_in             (valid_in),
      .pmon_token_in             (token_in),
      .st_pmon_sig_x             (sig_x),
      .st_pmon_err_x             (err_x),
      .st_pmon_sig_y             (sig_y),
      .st_pmon_err_y             (err_y),
      .pmon_snr_low              (snr_low)
  );

  ldb_regs_monitor u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .write            (reg_write),
      .read             (reg_read),
      .word             (reg_word),
      .write_word       (reg_word),
      .merged           (reg_data),
      .st_pmon_sig_x    (sig_x),
      .st_pmon_err_x    (err_x),
      .st_pmon_sig_y    (sig_y),
      .st_pmon_err_y    (err_y),
      .eff_scan_est     (scan_est),
      .st_cap_busy      (1'b0),
      .st_cap_done      (1'b0),
      .st_cap_data      (24'd0),
      .pmon_log2_symbols(log2_symbols),
      .pmon_snr_min     (snr_min),
      .seq_to_signal    (),
      .seq_to_scan      (),
      .seq_to_timing    (),
      .seq_to_cma       (),
      .seq_to_freq      (),
      .seq_to_radius    (),
      .seq_to_dd        (),
      .seq_slip_max     (),
      .seq_tr_err_max   (),
      .cap_tap          (),
      .cap_pol          (),
      .cap_trig         (),
      .cap_word         (),
      .cap_lane         (),
      .read_hit         (read_hit),
      .read_only        (read_only),
      .read_value       (read_value)
  );

  // reference model, written from the monitor page
  typedef struct {
    longint cycle;
    longint sig_x;
    longint err_x;
    longint sig_y;
    longint err_y;
  } load_t;

  typedef struct {
    longint cycle;
    bit value;
  } flag_t;

  string name = "pmon";
  string test_case = "main";
  longint cycle = 0;
  longint checks = 0;
  int errors = 0;

  load_t loads[$];
  flag_t flag_events[$];

  longint vis_sig_x, vis_err_x, vis_sig_y, vis_err_y;
  bit vis_flag;
  longint held_x, held_y;
  int model_log2;
  int model_ratio;
  int ratio_in_clock;
  int model_format;
  bit window_open;
  bit restart_pending;
  bit commit_now_pending;
  bit write_pending;
  longint last_load_cycle = -1;
  int window_log2;
  longint window_symbols;
  longint acc_sig_x, acc_err_x, acc_sig_y, acc_err_y;

  // coverage of the cases that the run must reach
  int windows_by_log2[0:31];
  int token_windows;
  int commit_now_windows;
  int update_clock_reads;
  int after_update_reads;
  int flag_rises;
  int flag_falls;
  int resets_in_traffic;
  int gap_windows;
  bit gap_in_window;
  int formats_seen[0:2];
  int restarts_by_write;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $error("%s: %s (clock %0d)", name, what, cycle);
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic void model_reset();
    loads.delete();
    flag_events.delete();
    vis_sig_x = 0;
    vis_err_x = 0;
    vis_sig_y = 0;
    vis_err_y = 0;
    vis_flag = 0;
    held_x = 0;
    held_y = 0;
    model_log2 = 12;
    model_ratio = 1024;
    ratio_in_clock = 1024;
    model_format = 0;
    window_open = 0;
    restart_pending = 0;
  endfunction

  // nearest level of the format, a tie going to the level above
  function automatic int decide(input int value, input int format);
    int grid;
    int half_levels;
    int best;
    longint best_distance;
    grid = (format == 0) ? 512 : (format == 1) ? 256 : 128;
    half_levels = (format == 0) ? 1 : (format == 1) ? 2 : 4;
    best = 0;
    best_distance = -1;
    for (int k = -half_levels; k < half_levels; k++) begin
      int level;
      longint distance;
      level = (2 * k + 1) * grid;
      distance = (value - level) * (value - level);
      if (best_distance < 0 || distance <= best_distance) begin
        best = level;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  function automatic void add_word(input logic [BUS_W-1:0] word, input int format,
                                   inout longint sig, inout longint err);
    for (int s = 0; s < SYMS; s++) begin
      int zi, zq, ai, aq;
      zi = $signed(word[24*s+:12]);
      zq = $signed(word[24*s+12+:12]);
      ai = decide(zi, format);
      aq = decide(zq, format);
      sig += ai * ai + aq * aq;
      err += (zi - ai) * (zi - ai) + (zq - aq) * (zq - aq);
    end
  endfunction

  function automatic longint scale(input longint sum, input int log2);
    return (sum * 256) >> log2;
  endfunction

  function automatic int window_length(input int request);
    if (request < LOG2_SYMS) return LOG2_SYMS;
    if (request > WINDOW_LOG2_MAX) return WINDOW_LOG2_MAX;
    return request;
  endfunction

  // one clock of the model, with the inputs of this clock
  function automatic void model_clock();
    ratio_in_clock = model_ratio;
    if (valid_in) begin
      int format;
      bit first;
      format = token_in ? int'(sh_format) : model_format;
      first  = restart_pending || token_in || !window_open;
      if (first) begin
        window_log2 = window_length(model_log2);
        window_symbols = 0;
        acc_sig_x = 0;
        acc_err_x = 0;
        acc_sig_y = 0;
        acc_err_y = 0;
        window_open = 1;
        gap_in_window = 0;
        if (token_in) token_windows++;
        if (restart_pending && commit_now_pending) commit_now_windows++;
        if (restart_pending && write_pending) restarts_by_write++;
      end
      formats_seen[format]++;
      add_word(x_in, format, acc_sig_x, acc_err_x);
      add_word(y_in, format, acc_sig_y, acc_err_y);
      window_symbols += SYMS;
      if (window_symbols == (64'd1 << window_log2)) begin
        load_t load;
        load.cycle = cycle + SUMS_SEEN;
        load.sig_x = scale(acc_sig_x, window_log2);
        load.err_x = scale(acc_err_x, window_log2);
        load.sig_y = scale(acc_sig_y, window_log2);
        load.err_y = scale(acc_err_y, window_log2);
        loads.push_back(load);
        window_open = 0;
        windows_by_log2[window_log2]++;
        if (gap_in_window) gap_windows++;
      end
    end else if (window_open) begin
      gap_in_window = 1;
    end

    if (reg_read && reg_word == WORD_SIG_X) held_x = vis_err_x;
    if (reg_read && reg_word == WORD_SIG_Y) held_y = vis_err_y;

    if (ctrl_write || commit_now) begin
      restart_pending = 1;
      commit_now_pending = commit_now_pending || commit_now;
      write_pending = write_pending || ctrl_write;
    end else if (valid_in) begin
      restart_pending = 0;
      commit_now_pending = 0;
      write_pending = 0;
    end

    if (commit_now || (valid_in && token_in)) model_format = sh_format;
    if (reg_write && reg_word == WORD_CTRL) model_log2 = reg_data[4:0];
    if (reg_write && reg_word == WORD_SNR_MIN) model_ratio = reg_data[15:0];
  endfunction

  // values seen from the start of this clock
  function automatic void model_visible();
    while (loads.size() > 0 && loads[0].cycle == cycle) begin
      flag_t flag;
      vis_sig_x = loads[0].sig_x;
      vis_err_x = loads[0].err_x;
      vis_sig_y = loads[0].sig_y;
      vis_err_y = loads[0].err_y;
      flag.cycle = cycle + FLAG_AFTER_SUMS;
      flag.value = (vis_sig_x * 256 < vis_err_x * ratio_in_clock) ||
          (vis_sig_y * 256 < vis_err_y * ratio_in_clock);
      flag_events.push_back(flag);
      last_load_cycle = cycle;
      void'(loads.pop_front());
    end
    while (flag_events.size() > 0 && flag_events[0].cycle == cycle) begin
      if (flag_events[0].value && !vis_flag) flag_rises++;
      if (!flag_events[0].value && vis_flag) flag_falls++;
      vis_flag = flag_events[0].value;
      void'(flag_events.pop_front());
    end
  endfunction

  function automatic void compare_outputs();
    check(sig_x === vis_sig_x[31:0], $sformatf("PMON_SIG_X %0d, expected %0d", sig_x, vis_sig_x));
    check(err_x === vis_err_x[31:0], $sformatf("PMON_ERR_X %0d, expected %0d", err_x, vis_err_x));
    check(sig_y === vis_sig_y[31:0], $sformatf("PMON_SIG_Y %0d, expected %0d", sig_y, vis_sig_y));
    check(err_y === vis_err_y[31:0], $sformatf("PMON_ERR_Y %0d, expected %0d", err_y, vis_err_y));
    check(snr_low === vis_flag, $sformatf("pmon_snr_low %0b, expected %0b", snr_low, vis_flag));
    if (vis_sig_x > SIG_LIMIT || vis_sig_y > SIG_LIMIT || vis_err_x > ERR_LIMIT || vis_err_y > ERR_LIMIT)
      fail("model sum beyond the range of the page");
    if (reg_read) begin
      longint expected;
      case (reg_word)
        WORD_SIG_X: expected = vis_sig_x;
        WORD_ERR_X: expected = held_x;
        WORD_SIG_Y: expected = vis_sig_y;
        WORD_ERR_Y: expected = held_y;
        WORD_CTRL: expected = model_log2;
        WORD_SNR_MIN: expected = model_ratio;
        default: expected = {48'd0, scan_est};
      endcase
      check(read_hit && read_value === expected[31:0], $sformatf(
            "read of word 0x%0h gave 0x%0h, expected 0x%0h", reg_word, read_value, expected));
      if (reg_word == WORD_SIG_X || reg_word == WORD_SIG_Y || reg_word == WORD_ERR_X ||
          reg_word == WORD_ERR_Y || reg_word == WORD_SCAN_EST)
        check(read_only, "monitor sum or scan estimate not read-only");
    end
  endfunction

  // the clock: compare, step the model, take the edge
  task automatic tick();
    #0.5;
    if (rst_n) compare_outputs();
    else begin
      check(sig_x == 0 && err_x == 0 && sig_y == 0 && err_y == 0 && !snr_low, "outputs in reset");
    end
    if (rst_n) model_clock();
    @(posedge clk);
    cycle++;
    #0.1;
    valid_in   = 1'b0;
    token_in   = 1'b0;
    commit_now = 1'b0;
    reg_write  = 1'b0;
    reg_read   = 1'b0;
    if (rst_n) model_visible();
  endtask

  // symbols
  int noise_sigma = 40;
  int wild_percent = 0;
  int symbol_format = 0;

  function automatic int gauss(input int sigma);
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += $urandom_range(0, 2000) - 1000;
    return (sum * sigma) / 1155;
  endfunction

  function automatic int random_axis(input int format);
    int grid, levels, value;
    if ($urandom_range(0, 99) < wild_percent) begin
      case ($urandom_range(
          0, 3
      ))
        0: return -2048;
        1: return 2047;
        default: return int'($urandom_range(0, 4095)) - 2048;
      endcase
    end
    grid   = (format == 0) ? 512 : (format == 1) ? 256 : 128;
    levels = (format == 0) ? 2 : (format == 1) ? 4 : 8;
    value  = (2 * int'($urandom_range(0, levels - 1)) - levels + 1) * grid + gauss(noise_sigma);
    if (value > 2047) value = 2047;
    if (value < -2048) value = -2048;
    return value;
  endfunction

  function automatic logic [BUS_W-1:0] random_word(input int format);
    logic [BUS_W-1:0] word;
    for (int s = 0; s < SYMS; s++) begin
      word[24*s+:12] = 12'(random_axis(format));
      word[24*s+12+:12] = 12'(random_axis(format));
    end
    return word;
  endfunction

  // register access in this clock
  task automatic reg_access_write(input logic [13:0] word, input int value);
    reg_write = 1'b1;
    reg_word  = word;
    reg_data  = value;
  endtask

  task automatic reg_access_read(input logic [13:0] word);
    reg_read = 1'b1;
    reg_word = word;
  endtask

  // reads placed at random, and around each load of the sums
  int read_percent = 6;

  bit ratio_poke = 0;
  int ratio_writes_at_load;
  int ratio_writes_after_load;

  task automatic maybe_read();
    if (reg_write) return;
    if (ratio_poke && $urandom_range(0, 1) != 0) begin
      if (loads.size() > 0 && loads[0].cycle == cycle + 1) begin
        reg_access_write(WORD_SNR_MIN, ($urandom_range(0, 1) != 0) ? 1000 : 20000);
        ratio_writes_at_load++;
        return;
      end else if (last_load_cycle == cycle) begin
        reg_access_write(WORD_SNR_MIN, ($urandom_range(0, 1) != 0) ? 1000 : 20000);
        ratio_writes_after_load++;
        return;
      end
    end
    if (loads.size() > 0 && loads[0].cycle == cycle + 1) begin
      reg_access_read(($urandom_range(0, 1) != 0) ? WORD_SIG_X : WORD_SIG_Y);
      update_clock_reads++;
    end else if (last_load_cycle == cycle) begin
      reg_access_read(($urandom_range(0, 1) != 0) ? WORD_SIG_X : WORD_SIG_Y);
      after_update_reads++;
    end else if ($urandom_range(0, 99) < read_percent) begin
      case ($urandom_range(
          0, 6
      ))
        0: reg_access_read(WORD_SIG_X);
        1: reg_access_read(WORD_ERR_X);
        2: reg_access_read(WORD_SIG_Y);
        3: reg_access_read(WORD_ERR_Y);
        4: reg_access_read(WORD_CTRL);
        5: reg_access_read(WORD_SNR_MIN);
        default: reg_access_read(WORD_SCAN_EST);
      endcase
    end
  endtask

  // traffic of valid words with a gap probability
  task automatic traffic(input int clocks, input int gap_percent);
    for (int i = 0; i < clocks; i++) begin
      if ($urandom_range(0, 99) >= gap_percent) begin
        valid_in = 1'b1;
        x_in = random_word(symbol_format);
        y_in = random_word(symbol_format);
      end else begin
        x_in = random_word(symbol_format);
        y_in = random_word(symbol_format);
      end
      maybe_read();
      tick();
    end
  endtask

  task automatic write_register(input logic [13:0] word, input int value);
    reg_access_write(word, value);
    tick();
  endtask

  // a window's worth of words, repeated exactly for the threshold cases
  logic [BUS_W-1:0] saved_x[$];
  logic [BUS_W-1:0] saved_y[$];

  task automatic replay(input int gap_percent);
    int index;
    index = 0;
    while (index < saved_x.size()) begin
      if ($urandom_range(0, 99) >= gap_percent) begin
        valid_in = 1'b1;
        x_in = saved_x[index];
        y_in = saved_y[index];
        index++;
      end
      maybe_read();
      tick();
    end
  endtask

  task automatic drain();
    for (int i = 0; i < SUMS_SEEN + FLAG_AFTER_SUMS + 2; i++) tick();
  endtask

  task automatic reset_clocks(input int clocks);
    rst_n = 1'b0;
    model_reset();
    commit_now_pending = 0;
    write_pending = 0;
    for (int i = 0; i < clocks; i++) tick();
    rst_n = 1'b1;
  endtask

  // format change by commit_now in a gap
  task automatic set_format(input int format);
    tick();
    sh_format  = 2'(format);
    commit_now = 1'b1;
    tick();
    symbol_format = format;
  endtask

  // threshold on both sides: one window replayed with RATIO just above and at the measured SNR
  task automatic threshold_case(input int log2, input int format, input int sigma);
    longint rx, ry, r0;
    set_format(format);
    noise_sigma = sigma;
    write_register(WORD_CTRL, log2);
    saved_x.delete();
    saved_y.delete();
    for (int i = 0; i < (1 << (window_length(log2) - LOG2_SYMS)); i++) begin
      saved_x.push_back(random_word(format));
      saved_y.push_back(random_word(format));
    end
    replay(20);
    drain();
    if (vis_err_x == 0 || vis_err_y == 0) begin
      fail("threshold case without noise");
      return;
    end
    rx = vis_sig_x * 256 / vis_err_x;
    ry = vis_sig_y * 256 / vis_err_y;
    r0 = (rx < ry) ? rx : ry;
    if (r0 + 1 > 65535) begin
      fail("threshold case SNR beyond RATIO");
      return;
    end
    write_register(WORD_SNR_MIN, int'(r0 + 1));
    write_register(WORD_CTRL, log2);
    replay(20);
    drain();
    check(vis_flag == 1, "model flag not set one step above the measured SNR");
    write_register(WORD_SNR_MIN, int'(r0));
    write_register(WORD_CTRL, log2);
    replay(20);
    drain();
    check(vis_flag == 0, "model flag set at the measured SNR");
  endtask

  // SIG*256 equal to ERR*RATIO: QPSK with an error of 128 on one axis gives RATIO 8192 exactly
  task automatic threshold_exact();
    logic [BUS_W-1:0] word;
    for (int s = 0; s < SYMS; s++) begin
      word[24*s+:12] = (s % 2 == 0) ? 12'sd640 : -12'sd640;
      word[24*s+12+:12] = (s % 3 == 0) ? 12'sd512 : -12'sd512;
    end
    write_register(WORD_CTRL, LOG2_SYMS + 1);
    saved_x.delete();
    saved_y.delete();
    for (int i = 0; i < 2; i++) begin
      saved_x.push_back(word);
      saved_y.push_back(word);
    end
    foreach (ratio_steps[i]) begin
      write_register(WORD_SNR_MIN, ratio_steps[i]);
      write_register(WORD_CTRL, LOG2_SYMS + 1);
      replay(30);
      drain();
      check(vis_sig_x * 256 == vis_err_x * 8192, $sformatf(
            "exact threshold case is not exact (%0d, %0d)", vis_sig_x, vis_err_x));
      check(vis_flag == (ratio_steps[i] > 8192), "model flag at the exact threshold");
    end
  endtask

  int ratio_steps[4] = '{8193, 8192, 8193, 8191};

  initial begin
    int sizes[7];
    if ($value$plusargs("NAME=%s", name));
    if ($value$plusargs("CASE=%s", test_case));
    model_reset();
    commit_now_pending = 0;
    write_pending = 0;
    repeat (3) @(posedge clk);
    #0.1;
    reset_clocks(2);

    if (test_case == "max") begin
      // the largest window with the largest error of every symbol
      wild_percent = 0;
      write_register(WORD_CTRL, 31);
      for (longint i = 0; i < (64'd1 << (WINDOW_LOG2_MAX - LOG2_SYMS)); i++) begin
        valid_in = 1'b1;
        x_in = {SYMS{12'h800, 12'h800}};
        y_in = {SYMS{12'h7FF, 12'h800}};
        tick();
      end
      drain();
      check(windows_by_log2[WINDOW_LOG2_MAX] == 1, "largest window did not end");
      check(vis_err_x == ERR_LIMIT, "largest error sum is not the page's limit");
      if (errors == 0 && checks > 0) $display("PASS %s checks=%0d", name, checks);
      else $display("FAIL %s checks=%0d errors=%0d", name, checks, errors);
      $finish;
    end

    // reset values, QPSK, gaps
    symbol_format = 0;
    noise_sigma   = 60;
    traffic(3 * (1 << (12 - LOG2_SYMS)) + 40, 25);

    // window sizes, each restarted by a write, some writes in the clock of a word
    sizes = '{0, LOG2_SYMS, LOG2_SYMS + 1, LOG2_SYMS + 2, 6, 8, 10};
    foreach (sizes[i]) begin
      symbol_format = i % 3;
      noise_sigma   = 20 + 15 * i;
      wild_percent  = (i == 2) ? 10 : 0;
      if (i % 2 == 1) begin
        valid_in = 1'b1;
        x_in = random_word(symbol_format);
        y_in = random_word(symbol_format);
      end
      write_register(WORD_CTRL, sizes[i]);
      traffic(4 * (1 << (window_length(sizes[i]) - LOG2_SYMS)) + 20, 15 + 5 * i);
    end
    wild_percent = 0;

    // long gaps inside windows
    write_register(WORD_CTRL, LOG2_SYMS + 3);
    for (int i = 0; i < 12; i++) begin
      traffic(5, 0);
      traffic(40, 100);
    end

    // format changes with the token, and by commit_now in a gap
    write_register(WORD_CTRL, LOG2_SYMS + 4);
    for (int f = 0; f < 6; f++) begin
      traffic(7 + f, 10);
      sh_format = 2'((f + 1) % 3);
      valid_in = 1'b1;
      token_in = 1'b1;
      symbol_format = (f + 1) % 3;
      x_in = random_word(symbol_format);
      y_in = random_word(symbol_format);
      tick();
      traffic(40, 20);
    end
    for (int f = 0; f < 3; f++) begin
      traffic(5, 100);
      sh_format  = 2'(f);
      commit_now = 1'b1;
      tick();
      symbol_format = f;
      traffic(60, 10);
    end

    // the flag on both sides of the threshold, both polarizations
    threshold_case(LOG2_SYMS + 2, 0, 200);
    threshold_case(LOG2_SYMS + 3, 1, 60);
    threshold_case(5, 2, 60);
    set_format(0);
    threshold_exact();
    write_register(WORD_SNR_MIN, 1024);

    // reset values against low and high SNR
    write_register(WORD_CTRL, LOG2_SYMS + 2);
    symbol_format = 0;
    wild_percent  = 100;
    traffic(40, 10);
    wild_percent = 0;
    noise_sigma  = 30;
    traffic(40, 10);

    // RATIO written in the clock the sums load and in the clock after
    write_register(WORD_CTRL, LOG2_SYMS + 1);
    set_format(0);
    noise_sigma = 110;
    ratio_poke  = 1;
    traffic(400, 10);
    ratio_poke = 0;
    write_register(WORD_SNR_MIN, 1024);

    // reset in the middle of a window, and a window length above the range
    write_register(WORD_CTRL, LOG2_SYMS + 4);
    traffic(9, 0);
    valid_in = 1'b1;
    x_in = random_word(0);
    y_in = random_word(0);
    #0.4;
    resets_in_traffic++;
    reset_clocks(2);
    traffic(3 * (1 << (12 - LOG2_SYMS)) + 40, 20);
    write_register(WORD_CTRL, 30);
    traffic(50, 10);
    write_register(WORD_CTRL, LOG2_SYMS);
    traffic(30, 10);
    drain();

    // the run must have reached every case it is meant to show
    check(token_windows >= 6, "fewer windows started by the token than commits");
    check(commit_now_windows >= 3, "no window started after commit_now");
    check(restarts_by_write > 0, "no window restarted by a PMON_CTRL write");
    check(update_clock_reads > 0, "no read in the clock before the sums load");
    check(after_update_reads > 0, "no read in the first clock of new sums");
    check(flag_rises > 0 && flag_falls > 0, "the flag did not change both ways");
    check(gap_windows > 0, "no window spanning a gap");
    check(ratio_writes_at_load > 0 && ratio_writes_after_load > 0, "no RATIO write next to a load");
    check(resets_in_traffic > 0, "no reset under traffic");
    check(formats_seen[0] > 0 && formats_seen[1] > 0 && formats_seen[2] > 0,
          "a format was not used");
    foreach (sizes[i]) begin
      check(windows_by_log2[window_length(sizes[i])] > 0, $sformatf(
            "no window of 2^%0d symbols", window_length(sizes[i])));
    end
    $display(
        "%s: windows by length %p, token %0d, commit_now %0d, reads at the load %0d/%0d, flag %0d up %0d down",
        name, windows_by_log2, token_windows, commit_now_windows, update_clock_reads,
        after_update_reads, flag_rises, flag_falls);

    if (errors == 0 && checks > 0) $display("PASS %s checks=%0d", name, checks);
    else $display("FAIL %s checks=%0d errors=%0d", name, checks, errors);
    $finish;
  end

endmodule
