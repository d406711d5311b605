module tb_ingm;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int WORDS = 2400;

  localparam int ADC_W = 8 * LANES;
  localparam int WORD_W = 20 * LANES;
  localparam int L2 = $clog2(LANES);
  localparam int LATENCY = 9;
  localparam int CLIP_LATENCY = L2 + 1;
  localparam int POWER_LATENCY = L2 + 8;
  localparam int MAX_CYCLES = 100000;
  localparam int DC_DELAY = 13;

  import "DPI-C" function chandle ldbm_dpi_ing_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_ing_cfg(
    input chandle handle,
    input int dc_en,
    input int iq_en,
    input int iq_adapt,
    input int dc_shift,
    input int iq_shift,
    input int clip_freeze,
    input int log2_words,
    input int los_thresh,
    input int los_words,
    input bit [27:0] host_x,
    input bit [27:0] host_y
  );
  import "DPI-C" function void ldbm_dpi_ing_shadow(
    input chandle handle,
    input bit [14:0] skew_int,
    input bit [383:0] skew_coef
  );
  import "DPI-C" function int ldbm_dpi_ing_step(
    input chandle handle,
    input bit [ADC_W-1:0] xi,
    input bit [ADC_W-1:0] xq,
    input bit [ADC_W-1:0] yi,
    input bit [ADC_W-1:0] yq,
    input int token,
    output bit [WORD_W-1:0] x_out,
    output bit [WORD_W-1:0] y_out,
    output int token_out,
    output int clip[4],
    output int power_ready,
    output bit [79:0] power,
    output int los
  );
  import "DPI-C" function void ldbm_dpi_ing_commit_now(input chandle handle);
  import "DPI-C" function void ldbm_dpi_ing_iq_shift(
    input chandle handle,
    input int word,
    input int shift
  );
  import "DPI-C" function void ldbm_dpi_ing_idle(input chandle handle);
  import "DPI-C" function void ldbm_dpi_ing_dc(
    input chandle handle,
    input int back,
    output bit [63:0] dc
  );

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic [ADC_W-1:0] ing_xi_in;
  logic [ADC_W-1:0] ing_xq_in;
  logic [ADC_W-1:0] ing_yi_in;
  logic [ADC_W-1:0] ing_yq_in;
  logic ing_valid_in;
  logic ing_token_in;
  logic commit_now;
  logic [14:0] sh_ing_skew_int;
  logic [383:0] sh_ing_skew_coef;
  logic cfg_ing_ctrl_dc_en;
  logic cfg_ing_ctrl_iq_en;
  logic cfg_ing_ctrl_iq_adapt;
  logic [3:0] cfg_ing_ctrl_dc_shift;
  logic [3:0] cfg_ing_ctrl_iq_shift;
  logic [7:0] cfg_ing_ctrl_clip_freeze;
  logic [3:0] cfg_ing_pwr_win_log2_words;
  logic [15:0] cfg_ing_los_thresh;
  logic [15:0] cfg_ing_los_words;
  logic [27:0] cfg_ing_iq_host_x;
  logic [27:0] cfg_ing_iq_host_y;
  logic [WORD_W-1:0] ing_x_out;
  logic [WORD_W-1:0] ing_y_out;
  logic ing_valid_out;
  logic ing_token_out;
  logic [27:0] st_ing_iq_x;
  logic [27:0] st_ing_iq_y;
  logic [79:0] st_ing_power;
  logic [63:0] st_ing_dc;
  logic st_los;
  logic [L2:0] inc_clip_xi;
  logic [L2:0] inc_clip_xq;
  logic [L2:0] inc_clip_yi;
  logic [L2:0] inc_clip_yq;

  ldb_ingress #(
    .LANES(LANES)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .ing_xi_in(ing_xi_in),
    .ing_xq_in(ing_xq_in),
    .ing_yi_in(ing_yi_in),
    .ing_yq_in(ing_yq_in),
    .ing_valid_in(ing_valid_in),
    .ing_token_in(ing_token_in),
    .commit_now(commit_now),
    .sh_ing_skew_int(sh_ing_skew_int),
    .sh_ing_skew_coef(sh_ing_skew_coef),
    .cfg_ing_ctrl_dc_en(cfg_ing_ctrl_dc_en),
    .cfg_ing_ctrl_iq_en(cfg_ing_ctrl_iq_en),
    .cfg_ing_ctrl_iq_adapt(cfg_ing_ctrl_iq_adapt),
    .cfg_ing_ctrl_dc_shift(cfg_ing_ctrl_dc_shift),
    .cfg_ing_ctrl_iq_shift(cfg_ing_ctrl_iq_shift),
    .cfg_ing_ctrl_clip_freeze(cfg_ing_ctrl_clip_freeze),
    .cfg_ing_pwr_win_log2_words(cfg_ing_pwr_win_log2_words),
    .cfg_ing_los_thresh(cfg_ing_los_thresh),
    .cfg_ing_los_words(cfg_ing_los_words),
    .cfg_ing_iq_host_x(cfg_ing_iq_host_x),
    .cfg_ing_iq_host_y(cfg_ing_iq_host_y),
    .ing_x_out(ing_x_out),
    .ing_y_out(ing_y_out),
    .ing_valid_out(ing_valid_out),
    .ing_token_out(ing_token_out),
    .st_ing_iq_x(st_ing_iq_x),
    .st_ing_iq_y(st_ing_iq_y),
    .st_ing_power(st_ing_power),
    .st_ing_dc(st_ing_dc),
    .st_los(st_los),
    .inc_clip_xi(inc_clip_xi),
    .inc_clip_xq(inc_clip_xq),
    .inc_clip_yi(inc_clip_yi),
    .inc_clip_yq(inc_clip_yq)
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
  bit dc_pending;
  bit toggle_case;
  int iq_toggles;
  bit settings_case;
  int settings_changes;
  bit shift_walk_case;
  int shift_words;
  int shift_isolated;
  bit [3:0] shift_before;
  bit [3:0] shift_prior;
  bit [3:0] shift_at_word;
  bit word_pending;

  // signal segment
  int seg_left;
  int seg_amp;
  int seg_clip;
  int seg_dc[4];
  int seg_gain;
  int seg_skew;

  word_scoreboard #(
      .SAMPLES (LANES),
      .SAMPLE_W(20),
      .PARTS   (2)
  ) out_sb;
  int clip_q[$];
  int clip_cycle_q[$];
  bit [79:0] power_q[$];
  int los_q[$];
  int window_end_q[$];
  int power_checks;
  int power_skipped;
  int dc_checks;
  int los_windows;

  function automatic bit [7:0] adc(int value);
    if (value > 127) return 8'sd127;
    if (value < -128) return 8'h80;
    return 8'(value);
  endfunction

  task automatic new_segment();
    seg_left = 20 + $urandom_range(60);
    case ($urandom_range(5))
      0: seg_amp = 3;
      1: seg_amp = 20;
      2: seg_amp = 60;
      3: seg_amp = 200;
      default: seg_amp = 100;
    endcase
    seg_clip = ($urandom_range(3) == 0) ? 1 : 0;
    for (int k = 0; k < 4; k++) seg_dc[k] = uniform(25);
    if (seg_amp == 3) begin
      seg_left = 120 + $urandom_range(60);
      seg_clip = 0;
      for (int k = 0; k < 4; k++) seg_dc[k] = uniform(2);
    end
    seg_gain = 80 + $urandom_range(40);
    seg_skew = uniform(30);
  endtask

  task automatic make_adc(output bit [ADC_W-1:0] xi, output bit [ADC_W-1:0] xq,
                          output bit [ADC_W-1:0] yi, output bit [ADC_W-1:0] yq);
    int i_value;
    int q_value;
    for (int lane = 0; lane < LANES; lane++) begin
      i_value = uniform(seg_amp);
      q_value = uniform(seg_amp);
      xi[8*lane+:8] = adc(i_value + seg_dc[0]);
      xq[8*lane+:8] = adc((q_value * seg_gain + i_value * seg_skew) / 100 + seg_dc[1]);
      i_value = uniform(seg_amp);
      q_value = uniform(seg_amp);
      yi[8*lane+:8] = adc(i_value + seg_dc[2]);
      yq[8*lane+:8] = adc((q_value * seg_gain - i_value * seg_skew) / 100 + seg_dc[3]);
      if (seg_clip != 0 && $urandom_range(3) == 0) xi[8*lane+:8] = ($urandom_range(1) != 0) ? 8'sd127 : 8'h80;
    end
  endtask

  task automatic new_shadow();
    for (int k = 0; k < 4; k++) begin
      sh_ing_skew_int[4*k+:4] <= {1'b0, 3'($urandom_range(7))};
      for (int j = 0; j < 8; j++)
        if ($urandom_range(2) == 0) sh_ing_skew_coef[12*(8*k+j)+:12] <= 12'($urandom);
        else sh_ing_skew_coef[12*(8*k+j)+:12] <= (j == 3) ? 12'(900 + $urandom_range(200)) :
            12'(uniform(150));
    end
    commit_wait = 2;
  endtask

  task automatic push_model();
    ldbm_dpi_ing_cfg(model, cfg_ing_ctrl_dc_en, cfg_ing_ctrl_iq_en, cfg_ing_ctrl_iq_adapt,
                     cfg_ing_ctrl_dc_shift, cfg_ing_ctrl_iq_shift, cfg_ing_ctrl_clip_freeze,
                     cfg_ing_pwr_win_log2_words, cfg_ing_los_thresh, cfg_ing_los_words,
                     cfg_ing_iq_host_x, cfg_ing_iq_host_y);
    ldbm_dpi_ing_shadow(model, sh_ing_skew_int, sh_ing_skew_coef);
  endtask

  task automatic drive_word();
    bit [ADC_W-1:0] xi;
    bit [ADC_W-1:0] xq;
    bit [ADC_W-1:0] yi;
    bit [ADC_W-1:0] yq;
    bit [WORD_W-1:0] x_out;
    bit [WORD_W-1:0] y_out;
    bit [79:0] power;
    int clip[4];
    int power_ready;
    int los;
    int token;
    int token_out;
    if (seg_left == 0) new_segment();
    seg_left--;
    make_adc(xi, xq, yi, yq);
    token = (commit_wait == 0 && tokens_in_flight == 0 && words_in % 2 == 0) ? 1 : 0;
    if (token != 0) begin
      commit_wait = -1;
      tokens_in_flight++;
      commits++;
    end
    ing_xi_in <= xi;
    ing_xq_in <= xq;
    ing_yi_in <= yi;
    ing_yq_in <= yq;
    ing_valid_in <= 1'b1;
    ing_token_in <= token[0];
    push_model();
    if (ldbm_dpi_ing_step(
            model, xi, xq, yi, yq, token, x_out, y_out, token_out, clip, power_ready, power, los
        ) != 0)
      out_sb.push({y_out, x_out}, token_out[0], cycle + LATENCY);
    for (int k = 0; k < 4; k++) clip_q.push_back(clip[k]);
    clip_cycle_q.push_back(cycle + CLIP_LATENCY);
    if (power_ready != 0) begin
      power_q.push_back(power);
      los_q.push_back(los);
      window_end_q.push_back(cycle);
    end
    words_in++;
    last_valid_cycle = cycle;
  endtask

  task automatic check_output();
    if (ing_valid_out !== 1'b1) return;
    void'(out_sb.compare({ing_y_out, ing_x_out}, ing_token_out, cycle));
    if (ing_token_out === 1'b1) tokens_in_flight--;
    words_out++;
  endtask

  task automatic check_clip();
    int expected[4];
    for (int k = 0; k < 4; k++) expected[k] = 0;
    if (clip_cycle_q.size() != 0 && clip_cycle_q[0] == cycle) begin
      for (int k = 0; k < 4; k++) expected[k] = clip_q.pop_front();
      void'(clip_cycle_q.pop_front());
    end
    checks++;
    if (inc_clip_xi !== expected[0][L2:0] || inc_clip_xq !== expected[1][L2:0] ||
        inc_clip_yi !== expected[2][L2:0] || inc_clip_yq !== expected[3][L2:0])
      fail($sformatf("clip counts %0d %0d %0d %0d in cycle %0d, expected %0d %0d %0d %0d",
                     inc_clip_xi, inc_clip_xq, inc_clip_yi, inc_clip_yq, cycle, expected[0],
                     expected[1], expected[2], expected[3]));
  endtask

  // a window is compared when no later window ended before its check clock
  task automatic check_power();
    if (window_end_q.size() == 0 || window_end_q[0] + POWER_LATENCY != cycle) return;
    if (window_end_q.size() > 1 && window_end_q[1] < cycle) power_skipped++;
    else begin
      checks++;
      power_checks++;
      los_windows += los_q[0];
      if (st_ing_power !== power_q[0] || st_los !== los_q[0][0])
        fail($sformatf("power %h los %0d in cycle %0d, expected %h los %0d", st_ing_power,
                       st_los, cycle, power_q[0], los_q[0]));
    end
    void'(power_q.pop_front());
    void'(los_q.pop_front());
    void'(window_end_q.pop_front());
  endtask

  // in a gap the readback is the state the next word uses, after words 0 to n - D_DC + 1
  task automatic check_dc();
    bit [63:0] dc;
    ldbm_dpi_ing_dc(model, DC_DELAY - 1, dc);
    checks++;
    dc_checks++;
    if (st_ing_dc !== dc) fail($sformatf("dc readback %h in cycle %0d, expected %h", st_ing_dc, cycle, dc));
  endtask

  task automatic drive();
    bit [ADC_W-1:0] junk[4];
    for (int k = 0; k < 4; k++) junk[k] = ADC_W'({LANES{$urandom}});
    ing_valid_in <= 1'b0;
    ing_token_in <= $urandom_range(1);
    ing_xi_in <= junk[0];
    ing_xq_in <= junk[1];
    ing_yi_in <= junk[2];
    ing_yq_in <= junk[3];
    commit_now <= 1'b0;
    if (words_in >= WORDS) return;
    if (commit_wait > 0) commit_wait--;

    if (gap > 0) begin
      gap--;
      if (gap == 1) dc_pending = 1'b1;

      // IQ_ADAPT cleared with new host values and set again, all between two words
      if (toggle_case && gap == 20 && cfg_ing_ctrl_iq_adapt) begin
        cfg_ing_ctrl_iq_adapt = 1'b0;
        cfg_ing_iq_host_x = {4'd0, 12'(uniform(400)), 4'd0, 12'(1600 + $urandom_range(900))};
        cfg_ing_iq_host_y = {4'd0, 12'(uniform(400)), 4'd0, 12'(1600 + $urandom_range(900))};
        push_model();
        ldbm_dpi_ing_idle(model);
        iq_toggles++;
      end
      if (toggle_case && gap == 10) cfg_ing_ctrl_iq_adapt = 1'b1;

      // loop settings changed while DC updates wait in the queue and the look-ahead word is held
      if (settings_case && gap == 5) begin
        cfg_ing_ctrl_dc_shift = 4'(2 + $urandom_range(6));
        cfg_ing_ctrl_clip_freeze = 8'($urandom_range(6));
        cfg_ing_ctrl_iq_shift = 4'(3 + $urandom_range(5));
        cfg_ing_ctrl_dc_en = $urandom_range(1);
        settings_changes++;
      end

      if (gap == 0 && tokens_in_flight == 0 && commit_wait < 0 && $urandom_range(3) != 0) begin
        new_shadow();
        commit_wait = -1;
        pending_now = 1'b1;
      end
      return;
    end

    if (commit_wait < 0 && tokens_in_flight == 0 && $urandom_range(50) == 0) new_shadow();
    if ($urandom_range(99) == 0) gap = 40 + $urandom_range(40);
    else if ($urandom_range(4) != 0) drive_word();
  endtask

  int adapt;
  int dc_enable;
  int iq_enable;

  initial begin
    if (!$value$plusargs("NAME=%s", name)) name = "ingm";
    if (!$value$plusargs("ADAPT=%d", adapt)) adapt = 1;
    if (!$value$plusargs("DC_EN=%d", dc_enable)) dc_enable = 1;
    if (!$value$plusargs("IQ_EN=%d", iq_enable)) iq_enable = 1;
    toggle_case = $test$plusargs("TOGGLE");
    settings_case = $test$plusargs("GAP_SETTINGS");
    shift_walk_case = $test$plusargs("SHIFT_WALK");
    bench = "ingress";
    model = ldbm_dpi_ing_new(LANES);
    cfg_ing_ctrl_dc_en = dc_enable[0];
    cfg_ing_ctrl_iq_en = iq_enable[0];
    cfg_ing_ctrl_iq_adapt = adapt[0];
    cfg_ing_ctrl_dc_shift = 4'(2 + $urandom_range(6));
    cfg_ing_ctrl_iq_shift = 4'(3 + $urandom_range(5));
    cfg_ing_ctrl_clip_freeze = 8'($urandom_range(6));
    cfg_ing_pwr_win_log2_words = 4'($urandom_range(4, 5));
    cfg_ing_los_thresh = 16'h0800;
    cfg_ing_los_words = 16'($urandom_range(2));
    cfg_ing_iq_host_x = {4'd0, 12'(uniform(400)), 4'd0, 12'(1600 + $urandom_range(900))};
    cfg_ing_iq_host_y = {4'd0, 12'(uniform(400)), 4'd0, 12'(1600 + $urandom_range(900))};
    for (int k = 0; k < 4; k++) begin
      sh_ing_skew_int[4*k+:4] = 4'd0;
      for (int j = 0; j < 8; j++) sh_ing_skew_coef[12*(8*k+j)+:12] = (j == 3) ? 12'd1024 : 12'd0;
    end
    commit_now = 1'b0;
    ing_valid_in = 1'b0;
    ing_token_in = 1'b0;
    commit_wait = -1;
    new_segment();
    // built after the last random draw of this process, which its seeding would move
    out_sb = new("output", "token");
    out_sb.part_names = '{"x", "y"};
    release_reset(4);
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_output();
      check_clip();
      check_power();
      if (dc_pending) begin
        check_dc();
        dc_pending = 1'b0;
      end
      if (pending_now) begin
        commit_now <= 1'b1;
        push_model();
        ldbm_dpi_ing_commit_now(model);
        immediate_commits++;
        pending_now = 1'b0;
      end else drive();
      if (shift_walk_case) cfg_ing_ctrl_iq_shift = 4'(5 + $urandom_range(4));
      if (words_in >= WORDS && out_sb.pending() == 0 && cycle - last_valid_cycle > 40)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  // the step of an output word takes IQ_SHIFT at the edge that ends the clock in which it leaves.
  // This process comes after the stimulus process, so that the random stream of the stimulus
  // stays that of the earlier runs of each seed.
  always @(posedge clk) begin
    if (rst_n && word_pending) begin
      if (shift_at_word != shift_prior && shift_at_word != cfg_ing_ctrl_iq_shift) shift_isolated++;
      word_pending = 1'b0;
    end
    if (rst_n && ing_valid_out === 1'b1) begin
      ldbm_dpi_ing_iq_shift(model, shift_words, int'(cfg_ing_ctrl_iq_shift));
      shift_words++;
      shift_at_word = cfg_ing_ctrl_iq_shift;
      shift_prior = shift_before;
      word_pending = 1'b1;
    end
    shift_before = cfg_ing_ctrl_iq_shift;
  end

  task automatic finish_test();
    $display("ingress: %0d words, %0d commits by token, %0d by commit_now, %0d power windows (%0d overlapped, %0d with loss of signal), %0d dc readbacks",
             words_in, commits, immediate_commits, power_checks, power_skipped, los_windows,
             dc_checks);
    if (commits < 5 || immediate_commits < 1 || power_checks < 10 || los_windows < 1)
      fail("too few commits or power windows compared");
    if (words_out != words_in - 1)
      fail($sformatf("%0d words out for %0d words in", words_out, words_in));
    if (toggle_case) begin
      $display("ingress: IQ_ADAPT cleared and set %0d times between words", iq_toggles);
      checks++;
      if (iq_toggles < 3) fail("too few IQ_ADAPT toggles");
    end
    if (shift_walk_case) begin
      $display("ingress: IQ_SHIFT changed in every clock, %0d output words with a value of their own clock",
               shift_isolated);
      checks++;
      if (shift_isolated < 200) fail("too few output words whose IQ_SHIFT differs from both neighbouring clocks");
    end
    if (settings_case) begin
      $display("ingress: loop settings changed %0d times between words", settings_changes);
      checks++;
      if (settings_changes < 3) fail("too few settings changes");
    end
    finish_run(name);
  endtask

endmodule
