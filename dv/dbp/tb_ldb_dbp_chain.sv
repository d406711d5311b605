`timescale 1ns / 1ps

module tb_ldb_dbp_chain;

  parameter integer LANES = 16;
  localparam integer SMP_W = 10;
  localparam integer BUS_W = 2 * SMP_W * LANES;
  localparam integer SECTIONS = 6;
  localparam integer HALF_TAPS = 13;
  localparam integer CHAIN_CLOCKS = 126;
  localparam integer CHAIN_WORDS = 12;
  localparam integer DRAIN_CLOCKS = CHAIN_CLOCKS + 16;
  localparam integer MAX_WORDS = 200000;
  localparam longint WATCHDOG_CLOCKS = 400000;
  localparam integer MAX_ERRORS = 20;

  localparam integer COUNT_POWER_CLIP = 0;
  localparam integer COUNT_SMOOTH_CLIP = 1;
  localparam integer COUNT_PHASE_AT_MAX = 2;
  localparam integer COUNT_PHASE_CLIP = 3;
  localparam integer COUNT_NL_SAT = 4;
  localparam integer COUNT_FIR_SAT = 5;
  localparam integer COUNT_TAYLOR2_SAMPLES = 6;
  localparam integer COUNT_SMOOTH_WORDS = 7;

  import "DPI-C" function void dbp_golden_reset(input int lane_count);
  import "DPI-C" function void dbp_golden_shadow(
    input int section,
    input int bypass,
    input int taylor2,
    input int smooth_en,
    input int taps,
    input int gamma,
    input int smooth
  );
  import "DPI-C" function void dbp_golden_coef(
    input int section,
    input int tap,
    input int re,
    input int im
  );
  import "DPI-C" function void dbp_golden_commit_now();
  import "DPI-C" function void dbp_golden_in_sample(
    input int lane,
    input int xi,
    input int xq,
    input int yi,
    input int yq
  );
  import "DPI-C" function int dbp_golden_push(input int token);
  import "DPI-C" function int dbp_golden_out_count();
  import "DPI-C" function int dbp_golden_out(
    input int lane,
    input int part
  );
  import "DPI-C" function void dbp_golden_pop();
  import "DPI-C" function int dbp_golden_count(input int kind);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic commit_now = 1'b0;
  logic [SECTIONS-1:0] sh_bypass = '1;
  logic [SECTIONS-1:0] sh_taylor2 = '0;
  logic [SECTIONS-1:0] sh_smooth_en = '0;
  logic [SECTIONS*5-1:0] sh_taps = {SECTIONS{5'd25}};
  logic [SECTIONS*16-1:0] sh_gamma = '0;
  logic [SECTIONS*30-1:0] sh_smooth = {SECTIONS{30'd512}};
  logic [SECTIONS*HALF_TAPS*20-1:0] sh_coef;
  logic [BUS_W-1:0] x_in = '0;
  logic [BUS_W-1:0] y_in = '0;
  logic valid_in = 1'b0;
  logic token_in = 1'b0;
  wire [BUS_W-1:0] x_out;
  wire [BUS_W-1:0] y_out;
  wire valid_out;
  wire token_out;

  ldb_dbp_chain #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .commit_now(commit_now),
      .sh_sec_ctrl_bypass(sh_bypass),
      .sh_sec_ctrl_taylor2(sh_taylor2),
      .sh_sec_ctrl_smooth_en(sh_smooth_en),
      .sh_sec_ctrl_taps(sh_taps),
      .sh_sec_gamma(sh_gamma),
      .sh_sec_smooth(sh_smooth),
      .sh_sec_coef(sh_coef),
      .dbp_x_in(x_in),
      .dbp_y_in(y_in),
      .dbp_valid_in(valid_in),
      .dbp_token_in(token_in),
      .dbp_x_out(x_out),
      .dbp_y_out(y_out),
      .dbp_valid_out(valid_out),
      .dbp_token_out(token_out)
  );

  always #1 clk = ~clk;

  string mode;
  string test_name;
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int words_in = 0;
  int words_out = 0;
  int commits = 0;
  int immediate_commits = 0;
  int dropped_tokens = 0;
  int token_in_flight = 0;
  int resets_done = 0;
  int arrival[];
  int taps_seen[SECTIONS][32];
  int bypass_seen[64];

  // knobs set per mode
  int commits_wanted;
  int valid_percent;
  int commit_gap_words;
  int stall_percent;
  int gamma_max;
  int bypass_percent;
  int full_scale_percent;

  initial arrival = new[MAX_WORDS];

  // clock count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks, mode %s", cycle, mode);
  end

  // scoreboard
  always @(posedge clk) begin
    if (rst_n && valid_in) begin
      arrival[words_in] = int'(cycle);
      words_in = words_in + 1;
    end
    if (rst_n && valid_out) compare_word();
    if (!rst_n && valid_out) report("valid output during reset");
  end

  function automatic int field(input logic [BUS_W-1:0] bus, input int lane, input int part);
    logic signed [SMP_W-1:0] value;
    value = bus[2*SMP_W*lane+SMP_W*part+:SMP_W];
    return int'(value);
  endfunction

  task automatic report(input string what);
    errors = errors + 1;
    if (errors <= MAX_ERRORS) $error("%s", what);
    if (errors == MAX_ERRORS) $fatal(1, "too many mismatches");
  endtask

  task automatic compare_word();
    int expected;
    int got;
    int source;
    if (dbp_golden_out_count() == 0) begin
      report($sformatf("output word %0d has no expected word", words_out));
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 4; part++) begin
        expected = dbp_golden_out(lane, part);
        got = (part < 2) ? field(x_out, lane, part) : field(y_out, lane, part - 2);
        checks = checks + 1;
        if (got !== expected)
          report($sformatf(
                 "word %0d lane %0d part %0d: got %0d expected %0d",
                 words_out,
                 lane,
                 part,
                 got,
                 expected
                 ));
      end
    end
    expected = dbp_golden_out(0, 4);
    checks   = checks + 1;
    if (int'(token_out) != expected)
      report($sformatf("word %0d: token %0d expected %0d", words_out, token_out, expected));
    source = words_out + CHAIN_WORDS;
    checks = checks + 1;
    if (source >= words_in || int'(cycle) - arrival[source] != CHAIN_CLOCKS)
      report($sformatf(
             "word %0d: latency %0d clocks after word %0d, expected %0d",
             words_out,
             int'(cycle) - arrival[source],
             source,
             CHAIN_CLOCKS
             ));
    if (token_out) token_in_flight = 0;
    dbp_golden_pop();
    words_out = words_out + 1;
  endtask

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int chance(input int percent);
    return int'(int'($urandom_range(99)) < percent);
  endfunction

  function automatic int taps_in_effect(input int taps);
    int odd;
    odd = taps | 1;
    return (odd < 5) ? 5 : (odd > 25) ? 25 : odd;
  endfunction

  function automatic int full_scale_coef();
    case ($urandom_range(
        3
    ))
      0: return -512;
      1: return 511;
      2: return -511;
      default: return pick(-512, 511);
    endcase
  endfunction

  // shadow settings of one section
  task automatic set_section(input int section, input int bypass, input int taylor2,
                             input int smooth_en, input int taps, input int gamma, input int c0,
                             input int c1, input int c2, input int full_scale);
    int re;
    int im;
    sh_bypass[section] = bypass[0];
    sh_taylor2[section] = taylor2[0];
    sh_smooth_en[section] = smooth_en[0];
    sh_taps[5*section+:5] = taps[4:0];
    sh_gamma[16*section+:16] = gamma[15:0];
    sh_smooth[30*section+:30] = {c2[9:0], c1[9:0], c0[9:0]};
    dbp_golden_shadow(section, bypass, taylor2, smooth_en, taps, gamma, int'({
                      c2[9:0], c1[9:0], c0[9:0]}));
    for (int tap = 0; tap < HALF_TAPS; tap++) begin
      if (full_scale != 0) begin
        re = full_scale_coef();
        im = full_scale_coef();
      end else if (tap == 0) begin
        re = pick(200, 300);
        im = pick(-60, 60);
      end else begin
        re = pick(-90, 90) / (tap + 1);
        im = pick(-120, 120) / (tap + 1);
      end
      sh_coef[(HALF_TAPS*section+tap)*20+:20] = {im[9:0], re[9:0]};
      dbp_golden_coef(section, tap, re, im);
    end
  endtask

  task automatic randomize_shadow(input int index);
    int bypass_word;
    int smooth_on;
    int c0;
    int c1;
    int c2;
    int taps;
    int gamma;
    bypass_word = 0;
    for (int section = 0; section < SECTIONS; section++)
      if (chance(bypass_percent)) bypass_word = bypass_word | (1 << section);
    if (mode == "bypass") bypass_word = index % 64;
    bypass_seen[bypass_word] = bypass_seen[bypass_word] + 1;
    for (int section = 0; section < SECTIONS; section++) begin
      smooth_on = chance(50);
      if (chance(20)) begin
        c0 = pick(0, 1023);
        c1 = pick(0, 1023);
        c2 = pick(0, 1023);
      end else begin
        c1 = pick(0, 128);
        c2 = pick(0, 64);
        c0 = 512 - 2 * c1 - 2 * c2;
      end
      if (mode == "taps") taps = (index + 5 * section) % 32;
      else taps = pick(0, 31);
      taps_seen[section][taps_in_effect(taps)] = taps_seen[section][taps_in_effect(taps)] + 1;
      gamma = chance(10) ? 65535 : pick(0, gamma_max);
      set_section(section, (bypass_word >> section) & 1, chance(50), smooth_on, taps, gamma, c0, c1,
                  c2, (mode == "taps") ? chance(70) : chance(15));
    end
  endtask

  // the phase of a full-scale constant-power word is F = 4095 exactly at gamma 16444
  // and F = 4096 before the clip at gamma 16447
  task automatic limit_shadow(input int gamma);
    for (int section = 0; section < SECTIONS; section++)
      set_section(section, 0, section % 2, 0, 25, gamma, 512, 0, 0, 0);
  endtask

  task automatic drive_word(input int token, input int full_scale);
    int sample[4];
    int amplitude;
    amplitude = (full_scale != 0) ? 511 : pick(20, 511);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 4; part++) begin
        if (full_scale != 0) sample[part] = chance(50) ? 511 : -511;
        else sample[part] = pick(-amplitude, amplitude);
      end
      x_in[2*SMP_W*lane+:2*SMP_W] = {sample[1][9:0], sample[0][9:0]};
      y_in[2*SMP_W*lane+:2*SMP_W] = {sample[3][9:0], sample[2][9:0]};
      dbp_golden_in_sample(lane, sample[0], sample[1], sample[2], sample[3]);
    end
    valid_in = 1'b1;
    token_in = token[0];
    void'(dbp_golden_push(token));
  endtask

  task automatic idle_clock();
    @(negedge clk);
    valid_in   = 1'b0;
    token_in   = 1'b0;
    commit_now = 1'b0;
  endtask

  task automatic traffic_clock(input int token, input int full_scale);
    @(negedge clk);
    commit_now = 1'b0;
    if (token != 0 || chance(valid_percent)) drive_word(token, full_scale);
    else begin
      valid_in = 1'b0;
      token_in = 1'b0;
    end
  endtask

  // an input stall, then every active copy loaded at once
  task automatic stall_and_commit_now(input int change_settings);
    int was_in_flight;
    repeat (DRAIN_CLOCKS) idle_clock();
    was_in_flight = token_in_flight;
    if (change_settings != 0) randomize_shadow(commits);
    @(negedge clk);
    commit_now = 1'b1;
    dbp_golden_commit_now();
    immediate_commits = immediate_commits + 1;
    if (was_in_flight != 0) dropped_tokens = dropped_tokens + 1;
    token_in_flight = 0;
    idle_clock();
  endtask

  // reset in mid-traffic, with a word in the first clock after it
  task automatic reset_under_traffic();
    repeat (pick(0, 40)) traffic_clock(0, 0);
    @(negedge clk);
    rst_n = 1'b0;
    valid_in = 1'b0;
    token_in = 1'b0;
    commit_now = 1'b0;
    sh_bypass = '1;
    sh_taylor2 = '0;
    sh_smooth_en = '0;
    sh_taps = {SECTIONS{5'd25}};
    sh_gamma = '0;
    sh_smooth = {SECTIONS{30'd512}};
    for (int section = 0; section < SECTIONS; section++)
      for (int tap = 0; tap < HALF_TAPS; tap++)
        sh_coef[(HALF_TAPS*section+tap)*20+:20] = (tap == 0) ? 20'd256 : 20'd0;
    dbp_golden_reset(LANES);
    words_in = 0;
    words_out = 0;
    token_in_flight = 0;
    resets_done = resets_done + 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_word(0, 0);
  endtask

  task automatic commit_under_traffic(input int full_scale);
    int gap;
    gap = pick(0, commit_gap_words);
    while (gap > 0) begin
      traffic_clock(0, full_scale);
      if (valid_in) gap = gap - 1;
    end
    traffic_clock(1, full_scale);
    token_in_flight = 1;
    commits = commits + 1;
  endtask

  task automatic wait_token_out(input int full_scale);
    while (token_in_flight != 0) traffic_clock(0, full_scale);
  endtask

  task automatic set_mode();
    commits_wanted = 24;
    valid_percent = 80;
    commit_gap_words = 16;
    stall_percent = 0;
    gamma_max = 4000;
    bypass_percent = 20;
    full_scale_percent = 5;
    case (mode)
      "taps": begin
        commits_wanted = 34;
      end
      "taylor": begin
        commits_wanted = 30;
        gamma_max = 65535;
        bypass_percent = 10;
        full_scale_percent = 20;
      end
      "commit": begin
        commits_wanted = 40;
        valid_percent = 60;
        commit_gap_words = 4;
        stall_percent = 25;
        gamma_max = 20000;
      end
      "bypass": begin
        commits_wanted = 66;
        commit_gap_words = 4;
        gamma_max = 8000;
      end
      "reset": begin
        commits_wanted = 12;
        stall_percent  = 10;
      end
      default: $fatal(1, "unknown mode '%s'", mode);
    endcase
  endtask

  task automatic check_coverage(input bit condition, input string what);
    checks = checks + 1;
    if (condition == 0) report($sformatf("coverage not reached: %s", what));
  endtask

  task automatic final_checks();
    check_coverage(words_out > 0 && dbp_golden_out_count() == 0, $sformatf(
                   "all %0d expected words seen", words_out));
    check_coverage(commits >= commits_wanted, "commits under traffic");
    case (mode)
      "taps": begin
        for (int section = 0; section < SECTIONS; section++)
        for (int taps = 5; taps <= 25; taps = taps + 2)
        check_coverage(taps_seen[section][taps] > 0, $sformatf("section %0d taps %0d", section, taps
                       ));
        check_coverage(dbp_golden_count(COUNT_FIR_SAT) > 0, "FIR output saturation");
      end
      "taylor": begin
        check_coverage(dbp_golden_count(COUNT_PHASE_AT_MAX) > 0, "phase exactly at 4095");
        check_coverage(dbp_golden_count(COUNT_PHASE_CLIP) > 0, "phase clipped");
        check_coverage(dbp_golden_count(COUNT_TAYLOR2_SAMPLES) > 0, "second order");
        check_coverage(dbp_golden_count(COUNT_SMOOTH_WORDS) > 0, "smoothing on");
        check_coverage(dbp_golden_count(COUNT_SMOOTH_CLIP) > 0, "smoothed power clipped");
        check_coverage(dbp_golden_count(COUNT_NL_SAT) > 0, "rotation saturation");
      end
      "commit": begin
        check_coverage(immediate_commits > 0, "commit_now");
        check_coverage(dropped_tokens > 0, "token dropped by commit_now");
        check_coverage(dbp_golden_count(COUNT_SMOOTH_WORDS) > 0, "smoothing on");
      end
      "reset": begin
        check_coverage(resets_done == 2, "two resets under traffic");
      end
      "bypass": begin
        for (int combination = 0; combination < 64; combination++)
        check_coverage(bypass_seen[combination] > 0, $sformatf("bypass combination %0d", combination
                       ));
      end
      default: ;
    endcase
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "commit";
    if (!$value$plusargs("name=%s", test_name)) test_name = {"dbp_", mode};
    set_mode();
    dbp_golden_reset(LANES);
    for (int section = 0; section < SECTIONS; section++)
    for (int tap = 0; tap < HALF_TAPS; tap++)
    sh_coef[(HALF_TAPS*section+tap)*20+:20] = (tap == 0) ? 20'd256 : 20'd0;

    // a real edge, so the asynchronous reset acts before the first clock
    #0.25 rst_n = 1'b0;
    repeat (4) idle_clock();
    rst_n = 1'b1;

    // reset settings first in one mode, settings loaded by commit_now before any word in the others
    if (mode == "taps") begin
      repeat (40) traffic_clock(0, 0);
    end else begin
      randomize_shadow(0);
      for (int section = 0; section < SECTIONS; section++) sh_bypass[section] = 1'b0;
      for (int section = 0; section < SECTIONS; section++)
      dbp_golden_shadow(section, 0, int'(sh_taylor2[section]), int'(sh_smooth_en[section]),
                        int'(sh_taps[5*section+:5]), int'(sh_gamma[16*section+:16]),
                        int'(sh_smooth[30*section+:30]));
      @(negedge clk);
      commit_now = 1'b1;
      dbp_golden_commit_now();
      idle_clock();
      repeat (40) traffic_clock(0, 0);
    end

    while (commits < commits_wanted) begin
      if (mode == "taylor" && commits == 2) limit_shadow(16444);
      else if (mode == "taylor" && commits == 3) limit_shadow(16447);
      else randomize_shadow(commits);
      commit_under_traffic(int'(chance(full_scale_percent
                           ) != 0 || (mode == "taylor" && commits < 4)));
      if (mode == "reset" && (commits == 4 || commits == 8)) reset_under_traffic();
      else if (chance(stall_percent)) begin
        repeat (pick(0, 30)) traffic_clock(0, 0);
        stall_and_commit_now(1);
      end else wait_token_out(0);
    end

    // drain
    repeat (CHAIN_WORDS + 4) traffic_clock(0, 0);
    repeat (DRAIN_CLOCKS) idle_clock();
    final_checks();

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS %s checks=%0d", test_name, checks);
    $finish;
  end

endmodule
