module tb_cprm;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int WORDS = 2000;

  localparam int SYMS = LANES / 2;
  localparam int UPD = (LANES / 4 < 16) ? LANES / 4 : 16;
  localparam int SYM_W = 24 * SYMS;
  localparam int ROT_BUS_W = 26 * UPD;
  localparam int ERR_W = 24 * UPD;
  localparam int LATENCY = 49;
  localparam int ERR_LATENCY = 6;
  localparam int FT_LATENCY = 18;
  localparam int QUIET = 40;
  localparam int MAX_CYCLES = 100000;

  import "DPI-C" function chandle ldbm_dpi_cpr_new(
    input int lanes,
    input int upd
  );
  import "DPI-C" function void ldbm_dpi_cpr_cfg(
    input chandle handle,
    input int cpr_en,
    input int format,
    input int m1
  );
  import "DPI-C" function int ldbm_dpi_cpr_step(
    input chandle handle,
    input bit [SYM_W-1:0] x_in,
    input bit [SYM_W-1:0] y_in,
    input bit [ROT_BUS_W-1:0] rot_in,
    input int token_in,
    output bit [SYM_W-1:0] x_out,
    output bit [SYM_W-1:0] y_out,
    output int token_out,
    output bit [ERR_W-1:0] err_x,
    output bit [ERR_W-1:0] err_y
  );
  import "DPI-C" function void ldbm_dpi_cpr_commit_now(input chandle handle);
  import "DPI-C" function int ldbm_dpi_cpr_phase(
    input chandle handle,
    input int pol
  );
  import "DPI-C" function int ldbm_dpi_cpr_ft_inc(input chandle handle);
  import "DPI-C" function int ldbm_dpi_cpr_ft_valid(input chandle handle);
  import "DPI-C" function void ldbm_dpi_cpr_slip_thresh(
    input chandle handle,
    input int thresh
  );
  import "DPI-C" function int ldbm_dpi_cpr_slips(
    input chandle handle,
    input int pol
  );

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic commit_now;
  logic [2:0] sh_cpr_win;
  logic [1:0] sh_format;
  logic cfg_eff_cpr_en;
  logic [15:0] cfg_cpr_slip;
  logic [8:0] inc_slip_x;
  logic [8:0] inc_slip_y;
  logic [SYM_W-1:0] cpr_x_in;
  logic [SYM_W-1:0] cpr_y_in;
  logic [ROT_BUS_W-1:0] cpr_rot_in;
  logic cpr_valid_in;
  logic cpr_token_in;
  logic [SYM_W-1:0] cpr_x_out;
  logic [SYM_W-1:0] cpr_y_out;
  logic cpr_valid_out;
  logic cpr_token_out;
  logic [ERR_W-1:0] cpr_err_x;
  logic [ERR_W-1:0] cpr_err_y;
  logic cpr_err_valid;
  logic [15:0] st_cpr_phase_x;
  logic [15:0] st_cpr_phase_y;
  logic [9:0] cpr_ft_inc;
  logic cpr_ft_valid;

  ldb_cpr #(
    .LANES(LANES)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .commit_now(commit_now),
    .sh_cpr_win(sh_cpr_win),
    .sh_format(sh_format),
    .cfg_eff_cpr_en(cfg_eff_cpr_en),
    .cfg_cpr_slip(cfg_cpr_slip),
    .cpr_x_in(cpr_x_in),
    .cpr_y_in(cpr_y_in),
    .cpr_rot_in(cpr_rot_in),
    .cpr_valid_in(cpr_valid_in),
    .cpr_token_in(cpr_token_in),
    .cpr_x_out(cpr_x_out),
    .cpr_y_out(cpr_y_out),
    .cpr_valid_out(cpr_valid_out),
    .cpr_token_out(cpr_token_out),
    .cpr_err_x(cpr_err_x),
    .cpr_err_y(cpr_err_y),
    .cpr_err_valid(cpr_err_valid),
    .st_cpr_phase_x(st_cpr_phase_x),
    .st_cpr_phase_y(st_cpr_phase_y),
    .inc_slip_x(inc_slip_x),
    .inc_slip_y(inc_slip_y),
    .cpr_ft_inc(cpr_ft_inc),
    .cpr_ft_valid(cpr_ft_valid)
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
  int gap;
  int last_valid_cycle;
  bit pending_now;
  int cpr_enable;
  real carrier;
  real drift;
  real noise;
  int noise_level;
  int phase_checks;
  int fixed_format;
  int fixed_window;
  int jump_rate;
  int slips_seen;
  int thresh_changes;
  int increments;
  int rising;
  int falling;
  logic [9:0] held_increment;

  // side bits slip_y, slip_x and token
  word_scoreboard #(
      .SAMPLES (SYMS),
      .SAMPLE_W(24),
      .PARTS   (2),
      .SIDE_W  (19)
  ) out_sb;

  word_scoreboard #(
      .SAMPLES (UPD),
      .SAMPLE_W(24),
      .PARTS   (2)
  ) err_sb;

  word_scoreboard #(
      .SAMPLES (1),
      .SAMPLE_W(10)
  ) ft_sb;

  function automatic bit [11:0] part(real value);
    int rounded;
    rounded = int'($floor(value + 0.5));
    if (rounded > 2047) rounded = 2047;
    if (rounded < -2048) rounded = -2048;
    return 12'(rounded);
  endfunction

  // symbols of the active format, turned by the carrier and with noise
  function automatic bit [SYM_W-1:0] make_word(int format);
    bit [SYM_W-1:0] word;
    int levels;
    int grid;
    real re;
    real im;
    levels = (format == 0) ? 1 : ((format == 1) ? 2 : 4);
    grid = (format == 0) ? 512 : ((format == 1) ? 256 : 128);
    for (int s = 0; s < SYMS; s++) begin
      re = real'((2 * int'($urandom_range(2 * levels - 1)) - 2 * levels + 1) * grid);
      im = real'((2 * int'($urandom_range(2 * levels - 1)) - 2 * levels + 1) * grid);
      re = re + noise * real'(uniform(1000)) / 1000.0;
      im = im + noise * real'(uniform(1000)) / 1000.0;
      word[24*s+:12] = part(re * $cos(carrier) - im * $sin(carrier));
      word[24*s+12+:12] = part(re * $sin(carrier) + im * $cos(carrier));
      if ($urandom_range(199) == 0) word[24*s+:24] = 24'($urandom);
    end
    return word;
  endfunction

  function automatic bit [ROT_BUS_W-1:0] make_rotation();
    bit [ROT_BUS_W-1:0] rot;
    real angle;
    for (int u = 0; u < UPD; u++) begin
      angle = 6.283185307179586 * real'($urandom_range(1023)) / 1024.0;
      rot[26*u+:13] = 13'(int'($floor(2048.0 * $cos(angle) + 0.5)));
      rot[26*u+13+:13] = 13'(int'($floor(2048.0 * $sin(angle) + 0.5)));
      if ($urandom_range(30) == 0) rot[26*u+:26] = 26'($urandom);
    end
    return rot;
  endfunction

  task automatic new_shadow();
    sh_format = (fixed_format >= 0) ? 2'(fixed_format) : 2'($urandom_range(2));
    sh_cpr_win = (fixed_window >= 0) ? 3'(fixed_window) : 3'($urandom_range(7));
    commit_wait = 2;
  endtask

  task automatic drive_word();
    bit [SYM_W-1:0] x;
    bit [SYM_W-1:0] y;
    bit [ROT_BUS_W-1:0] rot;
    bit [SYM_W-1:0] x_out;
    bit [SYM_W-1:0] y_out;
    bit [ERR_W-1:0] err_x;
    bit [ERR_W-1:0] err_y;
    int token;
    int token_out;
    carrier += drift;
    if ($urandom_range(jump_rate) == 0) carrier += ($urandom_range(1) != 0) ? 0.82 : -0.82;
    x = make_word(sh_format);
    y = make_word(sh_format);
    rot = make_rotation();
    token = (commit_wait == 0 && tokens_in_flight == 0 && words_in % 2 == 0) ? 1 : 0;
    if (token != 0) begin
      commit_wait = -1;
      tokens_in_flight++;
      commits++;
    end
    cpr_x_in <= x;
    cpr_y_in <= y;
    cpr_rot_in <= rot;
    cpr_valid_in <= 1'b1;
    cpr_token_in <= token[0];
    ldbm_dpi_cpr_cfg(model, cpr_enable, sh_format, sh_cpr_win);
    ldbm_dpi_cpr_slip_thresh(model, cfg_cpr_slip);
    if (ldbm_dpi_cpr_step(model, x, y, rot, token, x_out, y_out, token_out, err_x, err_y) != 0) begin
      out_sb.push({y_out, x_out},
                  {9'(ldbm_dpi_cpr_slips(model, 1)), 9'(ldbm_dpi_cpr_slips(model, 0)), token_out[0]},
                  cycle + LATENCY);
      err_sb.push({err_y, err_x}, 1'b0, cycle + LATENCY + ERR_LATENCY);
    end
    if (ldbm_dpi_cpr_ft_valid(model) != 0)
      ft_sb.push(10'(ldbm_dpi_cpr_ft_inc(model)), 1'b0, cycle + FT_LATENCY);
    words_in++;
    last_valid_cycle = cycle;
  endtask

  task automatic check_output();
    bit expected_word;
    if (cpr_valid_out !== 1'b1) begin
      if (inc_slip_x !== 9'd0 || inc_slip_y !== 9'd0)
        fail($sformatf("slip increments %0d %0d without an output word in cycle %0d", inc_slip_x,
                       inc_slip_y, cycle));
      return;
    end
    expected_word = out_sb.pending() != 0;
    void'(out_sb.compare({cpr_y_out, cpr_x_out}, {inc_slip_y, inc_slip_x, cpr_token_out}, cycle));
    if (expected_word) slips_seen += int'(out_sb.last.side[18:10]) + int'(out_sb.last.side[9:1]);
    if (cpr_token_out === 1'b1) tokens_in_flight--;
    words_out++;
  endtask

  task automatic check_error();
    if (cpr_err_valid !== 1'b1) return;
    void'(err_sb.compare({cpr_err_y, cpr_err_x}, 1'b0, cycle));
  endtask

  // the increment holds its value between words
  task automatic check_increment();
    if (cpr_ft_valid !== 1'b1) begin
      checks++;
      if (cpr_ft_inc !== held_increment)
        fail($sformatf("increment changed to %0d without cpr_ft_valid in cycle %0d", $signed(cpr_ft_inc),
                       cycle));
      return;
    end
    void'(ft_sb.compare(cpr_ft_inc, 1'b0, cycle));
    held_increment = cpr_ft_inc;
    increments++;
    if ($signed(cpr_ft_inc) > 0) rising++;
    if ($signed(cpr_ft_inc) < 0) falling++;
  endtask

  // carried phases are compared once the pipeline is empty
  task automatic check_phase();
    if (cycle - last_valid_cycle != QUIET - 2 || words_in < 2) return;
    checks++;
    phase_checks++;
    if (st_cpr_phase_x !== 16'(ldbm_dpi_cpr_phase(model, 0)) ||
        st_cpr_phase_y !== 16'(ldbm_dpi_cpr_phase(model, 1)))
      fail($sformatf("carried phases %h %h in cycle %0d, expected %h %h", st_cpr_phase_x,
                     st_cpr_phase_y, cycle, 16'(ldbm_dpi_cpr_phase(model, 0)),
                     16'(ldbm_dpi_cpr_phase(model, 1))));
  endtask

  task automatic drive();
    cpr_valid_in <= 1'b0;
    cpr_token_in <= $urandom_range(1);
    cpr_x_in <= {SYMS{$urandom}};
    cpr_y_in <= {SYMS{$urandom}};
    cpr_rot_in <= {UPD{$urandom}};
    commit_now <= 1'b0;
    if (words_in >= WORDS) return;
    if (commit_wait > 0) commit_wait--;

    if (gap > 0) begin
      gap--;
      // THRESH of a word is taken 13 clocks after the word behind it, so a change late in a gap of
      // at least QUIET clocks reaches only the words after the last one before the gap
      if (gap == 1 && $urandom_range(1) == 0) begin
        case ($urandom_range(3))
          0: cfg_cpr_slip = 16'd0;
          1: cfg_cpr_slip = 16'h1c00;
          2: cfg_cpr_slip = 16'h2001 + 16'($urandom_range(4000));
          default: cfg_cpr_slip = 16'($urandom_range(16'h2000));
        endcase
        thresh_changes++;
      end
      if (gap == 0 && tokens_in_flight == 0 && commit_wait < 0 && $urandom_range(2) == 0) begin
        new_shadow();
        commit_wait = -1;
        pending_now = 1'b1;
      end
      return;
    end

    if (commit_wait < 0 && tokens_in_flight == 0 && $urandom_range(60) == 0) new_shadow();
    if ($urandom_range(119) == 0) gap = QUIET + $urandom_range(40);
    else if ($urandom_range(4) != 0) drive_word();
  endtask

  initial begin
    if (!$value$plusargs("NAME=%s", name)) name = "cprm";
    if (!$value$plusargs("CPR_EN=%d", cpr_enable)) cpr_enable = 1;
    if (!$value$plusargs("FORMAT=%d", fixed_format)) fixed_format = -1;
    if (!$value$plusargs("M1=%d", fixed_window)) fixed_window = -1;
    if (!$value$plusargs("JUMPS=%d", jump_rate)) jump_rate = 150;
    if (!$value$plusargs("NOISE=%d", noise_level)) noise_level = 60;
    bench = "cpr";
    out_sb = new("output", "slips and token");
    out_sb.part_names = '{"x symbol", "y symbol"};
    err_sb = new("error", "none");
    err_sb.part_names = '{"x symbol", "y symbol"};
    ft_sb = new("increment", "none");
    held_increment = '0;
    model = ldbm_dpi_cpr_new(LANES, UPD);
    cfg_eff_cpr_en = cpr_enable[0];
    sh_format = (fixed_format >= 0) ? 2'(fixed_format) : 2'd0;
    sh_cpr_win = 3'd7;
    cfg_cpr_slip = 16'h1c00;
    commit_now = 1'b0;
    cpr_valid_in = 1'b0;
    cpr_token_in = 1'b0;
    commit_wait = -1;
    carrier = 0.3;
    drift = 0.01;
    noise = real'(noise_level);
    release_reset(4);
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_output();
      check_error();
      check_increment();
      check_phase();
      if (pending_now) begin
        commit_now <= 1'b1;
        ldbm_dpi_cpr_cfg(model, cpr_enable, sh_format, sh_cpr_win);
        ldbm_dpi_cpr_commit_now(model);
        immediate_commits++;
        pending_now = 1'b0;
      end else drive();
      if (words_in >= WORDS && err_sb.pending() == 0 && ft_sb.pending() == 0 &&
          cycle - last_valid_cycle > QUIET)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    $display("cpr: %0d words, %0d commits by token, %0d by commit_now, %0d phase readbacks, %0d slips, %0d threshold changes, %0d increments (%0d up, %0d down)",
             words_in, commits, immediate_commits, phase_checks, slips_seen, thresh_changes, increments,
             rising, falling);
    if (commits < 5 || immediate_commits < 1 || slips_seen < 1 || thresh_changes < 1)
      fail("too few commits, slips or threshold changes");
    if (increments != words_in - 1 || rising == 0 || falling == 0)
      fail($sformatf("%0d increments for %0d input words, %0d up and %0d down", increments, words_in,
                     rising, falling));
    if (words_out != words_in - 2)
      fail($sformatf("%0d words out for %0d words in", words_out, words_in));
    finish_run(name);
  endtask

endmodule
