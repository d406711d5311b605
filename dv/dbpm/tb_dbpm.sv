module tb_dbpm;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int WORDS = 2400;

  localparam int WORD_W = 20 * LANES;
  localparam int SECTIONS = 6;
  localparam int LATENCY = 126;
  localparam int MAX_CYCLES = 200000;

  import "DPI-C" function chandle ldbm_dpi_dbp_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_dbp_shadow(
    input chandle handle,
    input bit [5:0] bypass,
    input bit [5:0] taylor2,
    input bit [5:0] smooth_en,
    input bit [29:0] taps,
    input bit [95:0] gamma,
    input bit [179:0] smooth,
    input bit [1559:0] coef
  );
  import "DPI-C" function int ldbm_dpi_dbp_step(
    input chandle handle,
    input bit [WORD_W-1:0] x_in,
    input bit [WORD_W-1:0] y_in,
    input int token_in,
    output bit [WORD_W-1:0] x_out,
    output bit [WORD_W-1:0] y_out,
    output int token_out
  );
  import "DPI-C" function void ldbm_dpi_dbp_commit_now(input chandle handle);

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic commit_now;
  logic [5:0] sh_sec_ctrl_bypass;
  logic [5:0] sh_sec_ctrl_taylor2;
  logic [5:0] sh_sec_ctrl_smooth_en;
  logic [29:0] sh_sec_ctrl_taps;
  logic [95:0] sh_sec_gamma;
  logic [179:0] sh_sec_smooth;
  logic [1559:0] sh_sec_coef;
  logic [WORD_W-1:0] dbp_x_in;
  logic [WORD_W-1:0] dbp_y_in;
  logic dbp_valid_in;
  logic dbp_token_in;
  logic [WORD_W-1:0] dbp_x_out;
  logic [WORD_W-1:0] dbp_y_out;
  logic dbp_valid_out;
  logic dbp_token_out;

  ldb_dbp_chain #(
    .LANES(LANES)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .commit_now(commit_now),
    .sh_sec_ctrl_bypass(sh_sec_ctrl_bypass),
    .sh_sec_ctrl_taylor2(sh_sec_ctrl_taylor2),
    .sh_sec_ctrl_smooth_en(sh_sec_ctrl_smooth_en),
    .sh_sec_ctrl_taps(sh_sec_ctrl_taps),
    .sh_sec_gamma(sh_sec_gamma),
    .sh_sec_smooth(sh_sec_smooth),
    .sh_sec_coef(sh_sec_coef),
    .dbp_x_in(dbp_x_in),
    .dbp_y_in(dbp_y_in),
    .dbp_valid_in(dbp_valid_in),
    .dbp_token_in(dbp_token_in),
    .dbp_x_out(dbp_x_out),
    .dbp_y_out(dbp_y_out),
    .dbp_valid_out(dbp_valid_out),
    .dbp_token_out(dbp_token_out)
  );

  chandle model;
  int cycle;
  int words_in;
  int words_out;
  int tokens_in_flight;
  int commit_wait;
  int commits;
  int immediate_commits;
  int gap;
  int amplitude;
  int last_valid_cycle;
  bit pending_now;

  word_scoreboard #(
      .SAMPLES (LANES),
      .SAMPLE_W(20),
      .PARTS   (2)
  ) out_sb;

  function automatic bit [WORD_W-1:0] random_word(int limit);
    bit [WORD_W-1:0] word;
    bit [9:0] re;
    bit [9:0] im;
    for (int lane = 0; lane < LANES; lane++) begin
      re = 10'(uniform(limit));
      im = 10'(uniform(limit));
      if (limit == 511 && $urandom_range(7) == 0) begin
        re = ($urandom_range(1) != 0) ? 10'sd511 : -10'sd511;
        im = ($urandom_range(1) != 0) ? 10'sd511 : -10'sd511;
      end
      word[20*lane+:20] = {im, re};
    end
    return word;
  endfunction

  // nonlinear coefficients spread over the whole range of phase
  function automatic bit [15:0] random_gamma();
    case ($urandom_range(4))
      0: return 16'd0;
      1: return 16'($urandom_range(255));
      2: return 16'($urandom_range(4095));
      3: return 16'hffff;
      default: return 16'($urandom_range(65535));
    endcase
  endfunction

  task automatic new_shadow();
    for (int s = 0; s < SECTIONS; s++) begin
      sh_sec_ctrl_bypass[s] <= ($urandom_range(3) == 0);
      sh_sec_ctrl_taylor2[s] <= $urandom_range(1);
      sh_sec_ctrl_smooth_en[s] <= $urandom_range(1);
      sh_sec_ctrl_taps[5*s+:5] <= 5'($urandom_range(31));
      sh_sec_gamma[16*s+:16] <= random_gamma();
      if ($urandom_range(1) != 0) sh_sec_smooth[30*s+:30] <= 30'($urandom);
      else sh_sec_smooth[30*s+:30] <= {10'd64, 10'd128, 10'd128};
      for (int j = 0; j < 13; j++)
        sh_sec_coef[20*(13*s+j)+:20] <= ($urandom_range(5) == 0) ? 20'(0) : 20'($urandom);
    end
    commit_wait = 2;
  endtask

  task automatic push_model();
    ldbm_dpi_dbp_shadow(model, sh_sec_ctrl_bypass, sh_sec_ctrl_taylor2, sh_sec_ctrl_smooth_en,
                        sh_sec_ctrl_taps, sh_sec_gamma, sh_sec_smooth, sh_sec_coef);
  endtask

  task automatic drive_word();
    bit [WORD_W-1:0] x;
    bit [WORD_W-1:0] y;
    bit [WORD_W-1:0] x_out;
    bit [WORD_W-1:0] y_out;
    int token;
    int token_out;
    if (words_in % 200 == 0) amplitude = ($urandom_range(2) == 0) ? 511 : 64 + $urandom_range(300);
    x = random_word(amplitude);
    y = random_word(amplitude);
    token = (commit_wait == 0 && tokens_in_flight == 0 && words_in % 2 == 0) ? 1 : 0;
    if (token != 0) begin
      commit_wait = -1;
      tokens_in_flight++;
      commits++;
    end
    dbp_x_in <= x;
    dbp_y_in <= y;
    dbp_valid_in <= 1'b1;
    dbp_token_in <= token[0];
    push_model();
    if (ldbm_dpi_dbp_step(model, x, y, token, x_out, y_out, token_out) != 0)
      out_sb.push({y_out, x_out}, token_out[0], cycle + LATENCY);
    words_in++;
    last_valid_cycle = cycle;
  endtask

  task automatic check_output();
    if (dbp_valid_out !== 1'b1) return;
    void'(out_sb.compare({dbp_y_out, dbp_x_out}, dbp_token_out, cycle));
    if (dbp_token_out === 1'b1) tokens_in_flight--;
    words_out++;
  endtask

  // commit_now needs an empty pipeline, so it follows a long gap
  task automatic drive();
    dbp_valid_in <= 1'b0;
    dbp_token_in <= $urandom_range(1);
    dbp_x_in <= random_word(511);
    dbp_y_in <= random_word(511);
    commit_now <= 1'b0;
    if (words_in >= WORDS) return;
    if (commit_wait > 0) commit_wait--;

    if (gap > 0) begin
      gap--;
      if (gap == 0 && tokens_in_flight == 0 && commit_wait < 0 && $urandom_range(3) != 0) begin
        new_shadow();
        commit_wait = -1;
        pending_now = 1'b1;
      end
      return;
    end

    if (commit_wait < 0 && tokens_in_flight == 0 && $urandom_range(60) == 0) new_shadow();
    if ($urandom_range(149) == 0) gap = LATENCY + 10 + $urandom_range(40);
    else if ($urandom_range(4) != 0) drive_word();
  endtask

  initial begin
    bench = "dbp";
    out_sb = new("output", "token");
    out_sb.part_names = '{"x", "y"};
    model = ldbm_dpi_dbp_new(LANES);
    commit_now = 1'b0;
    sh_sec_ctrl_bypass = '1;
    sh_sec_ctrl_taylor2 = '0;
    sh_sec_ctrl_smooth_en = '0;
    sh_sec_ctrl_taps = {6{5'd25}};
    sh_sec_gamma = '0;
    sh_sec_smooth = {6{30'd512}};
    sh_sec_coef = '0;
    for (int s = 0; s < SECTIONS; s++) sh_sec_coef[20*13*s+:20] = 20'd256;
    dbp_x_in = '0;
    dbp_y_in = '0;
    dbp_valid_in = 1'b0;
    dbp_token_in = 1'b0;
    commit_wait = -1;
    release_reset(4);
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_output();
      if (pending_now) begin
        commit_now <= 1'b1;
        push_model();
        ldbm_dpi_dbp_commit_now(model);
        immediate_commits++;
        pending_now = 1'b0;
      end else drive();
      if (words_in >= WORDS && out_sb.pending() == 0 && cycle - last_valid_cycle > 2 * LATENCY)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    if (commits < 5 || immediate_commits < 1)
      fail($sformatf("only %0d commits and %0d immediate commits", commits, immediate_commits));
    if (words_out != words_in - 12)
      fail($sformatf("%0d words out for %0d words in", words_out, words_in));
    $display("dbp: %0d words, %0d commits by token, %0d by commit_now", words_in, commits,
             immediate_commits);
    finish_run(LANES == 16 ? "dbpm" : $sformatf("dbpm_l%0d", LANES));
  endtask

endmodule
