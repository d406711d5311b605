module tb_outm;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int WORDS = 3000;

  localparam int SYMS = LANES / 2;
  localparam int SYM_W = 24 * SYMS;
  localparam int LLR_W = 30 * LANES;
  localparam int DEMAP_LATENCY = 5;
  localparam int MAX_CYCLES = 100000;

  import "DPI-C" function chandle ldbm_dpi_out_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_demap(
    input chandle handle,
    input int format,
    input int scale,
    input bit [SYM_W-1:0] x_in,
    input bit [SYM_W-1:0] y_in,
    input int token,
    output bit [LLR_W-1:0] llr_out,
    output int format_out
  );
  import "DPI-C" function void ldbm_dpi_demap_commit_now(
    input chandle handle,
    input int format,
    input int scale
  );
  import "DPI-C" function int ldbm_dpi_pack_enable(
    input chandle handle,
    input int enable
  );
  import "DPI-C" function int ldbm_dpi_pack(
    input chandle handle,
    input bit [LLR_W-1:0] llr_in,
    input int format,
    output bit [LLR_W-1:0] beat_out,
    output int user
  );
  import "DPI-C" function int ldbm_dpi_out_fifo(
    input chandle handle,
    output bit [LLR_W-1:0] data,
    output int user,
    output int overflow
  );
  import "DPI-C" function int ldbm_dpi_out_clock(
    input chandle handle,
    input int ready
  );
  import "DPI-C" function int ldbm_dpi_out_count(
    input chandle handle,
    input int which
  );

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic commit_now;
  logic [1:0] sh_format;
  logic [11:0] sh_llr_scale;
  logic [SYM_W-1:0] dmp_x_in;
  logic [SYM_W-1:0] dmp_y_in;
  logic dmp_valid_in;
  logic dmp_token_in;
  logic [LLR_W-1:0] dmp_llr_out;
  logic [1:0] dmp_format_out;
  logic dmp_valid_out;
  logic dmp_token_out;
  logic cfg_eff_llr_en;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [LLR_W-1:0] m_axis_tdata;
  logic [2:0] m_axis_tuser;
  logic pk_token_out;
  logic inc_partial;
  logic inc_overflow;

  ldb_demap #(
    .LANES(LANES)
  ) u_demap (
    .clk(clk),
    .rst_n(rst_n),
    .commit_now(commit_now),
    .sh_format(sh_format),
    .sh_llr_scale(sh_llr_scale),
    .dmp_x_in(dmp_x_in),
    .dmp_y_in(dmp_y_in),
    .dmp_valid_in(dmp_valid_in),
    .dmp_token_in(dmp_token_in),
    .dmp_llr_out(dmp_llr_out),
    .dmp_format_out(dmp_format_out),
    .dmp_valid_out(dmp_valid_out),
    .dmp_token_out(dmp_token_out)
  );

  ldb_llr_pack #(
    .LANES(LANES)
  ) u_pack (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_eff_llr_en(cfg_eff_llr_en),
    .pk_llr_in(dmp_llr_out),
    .pk_format_in(dmp_format_out),
    .pk_valid_in(dmp_valid_out),
    .pk_token_in(dmp_token_out),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tuser(m_axis_tuser),
    .pk_token_out(pk_token_out),
    .inc_partial(inc_partial),
    .inc_overflow(inc_overflow)
  );

  chandle model;
  int cycle;
  int words_in;
  int gap;
  int last_valid_cycle;
  int tokens_sent;
  int tokens_seen;
  int partial_expected;
  int partial_seen;
  int beats_expected;
  int beats_seen;
  int enable_toggles;
  int commit_wait;
  bit pending_now;
  int format_words[4];
  int low_run;
  int high_run;
  int sink;
  int sink_clocks;
  int sparse_clocks;
  int minimum_clocks[3];
  int overflow_seen;

  // words on their way to the packer model
  bit [LLR_W-1:0] llr_q[$];
  int format_q[$];
  int arrive_q[$];

  // side bits format and token
  word_scoreboard #(
      .SAMPLES (6 * LANES),
      .SAMPLE_W(5),
      .SIDE_W  (3)
  ) demap_sb;

  localparam int SINK_DUTY = 0;
  localparam int SINK_MINIMUM = 1;
  localparam int SINK_SPARSE = 2;

  // constellation points with noise, decision boundaries and the extreme codes
  function automatic bit [11:0] axis_value(int format);
    int levels;
    int grid;
    int value;
    levels = (format == 0) ? 1 : ((format == 1) ? 2 : 4);
    grid = (format == 0) ? 512 : ((format == 1) ? 256 : 128);
    case ($urandom_range(9))
      0: value = 2 * grid * uniform(levels);
      1: value = ($urandom_range(1) != 0) ? 2047 : -2048;
      2: value = uniform(2047);
      default:
      value = (2 * int'($urandom_range(2 * levels - 1)) - 2 * levels + 1) * grid + uniform(grid / 2);
    endcase
    return 12'(value);
  endfunction

  function automatic bit [SYM_W-1:0] make_word(int format);
    bit [SYM_W-1:0] word;
    for (int s = 0; s < SYMS; s++) word[24*s+:24] = {axis_value(format), axis_value(format)};
    return word;
  endfunction

  task automatic drive_word();
    bit [SYM_W-1:0] x;
    bit [SYM_W-1:0] y;
    bit [LLR_W-1:0] llr;
    int format;
    int token;
    x = make_word(sh_format);
    y = make_word(sh_format);
    format_words[sh_format]++;
    token = (commit_wait == 0) ? 1 : 0;
    if (token != 0) begin
      commit_wait = -1;
      tokens_sent++;
    end
    dmp_x_in <= x;
    dmp_y_in <= y;
    dmp_valid_in <= 1'b1;
    dmp_token_in <= token[0];
    ldbm_dpi_demap(model, sh_format, sh_llr_scale, x, y, token, llr, format);
    demap_sb.push(llr, {format[1:0], token[0]}, cycle + DEMAP_LATENCY);
    llr_q.push_back(llr);
    format_q.push_back(format);
    arrive_q.push_back(cycle + DEMAP_LATENCY + 1);
    words_in++;
    last_valid_cycle = cycle;
  endtask

  task automatic check_demap();
    if (dmp_valid_out !== 1'b1) return;
    void'(demap_sb.compare(dmp_llr_out, {dmp_format_out, dmp_token_out}, cycle));
  endtask

  // The packer registers its inputs and the enable at its port, so a word reaches the packer one
  // clock after the demapper output, with the enable of that earlier clock.
  bit enable_late = 1'b0;

  task automatic model_packer();
    bit [LLR_W-1:0] beat;
    int user;
    partial_expected += ldbm_dpi_pack_enable(model, enable_late);
    enable_late = cfg_eff_llr_en;
    if (arrive_q.size() == 0 || arrive_q[0] != cycle) return;
    void'(ldbm_dpi_pack(model, llr_q[0], format_q[0], beat, user));
    void'(llr_q.pop_front());
    void'(format_q.pop_front());
    void'(arrive_q.pop_front());
  endtask

  // TVALID, the head beat and the overflow pulse against the fifo model in every clock
  task automatic check_stream(bit ready);
    bit [LLR_W-1:0] data;
    int user;
    int overflow;
    bit valid;
    if (inc_partial === 1'b1) partial_seen++;
    if (pk_token_out === 1'b1) tokens_seen++;
    if (inc_overflow === 1'b1) overflow_seen++;
    valid = ldbm_dpi_out_fifo(model, data, user, overflow) != 0;
    checks++;
    if (m_axis_tvalid !== valid || inc_overflow !== overflow[0])
      fail($sformatf("cycle %0d: TVALID %b and inc_overflow %b, the model has %b and %b", cycle,
                     m_axis_tvalid, inc_overflow, valid, overflow[0]));
    else if (valid && (m_axis_tdata !== data || m_axis_tuser !== user[2:0]))
      fail($sformatf("cycle %0d: head beat or TUSER %h differs from the model (TUSER %h)", cycle,
                     m_axis_tuser, user[2:0]));
    if (valid && ready) beats_seen++;
  endtask

  // sink pattern of the next few hundred clocks, sparse for 64qam only
  task automatic choose_sink();
    if (sink_clocks > 0) begin
      sink_clocks--;
      return;
    end
    sink_clocks = 60 + $urandom_range(200);
    if ($urandom_range(3) == 0) sink = SINK_DUTY;
    else if (sh_format == 2) sink = ($urandom_range(2) == 0) ? SINK_MINIMUM : SINK_SPARSE;
    else sink = SINK_MINIMUM;
  endtask

  task automatic step();
    bit ready;
    commit_now <= 1'b0;
    dmp_valid_in <= 1'b0;
    dmp_token_in <= $urandom_range(1);
    dmp_x_in <= {SYMS{$urandom}};
    dmp_y_in <= {SYMS{$urandom}};

    // enable and a format commit while the output is off
    if (words_in < WORDS && $urandom_range(120) == 0 && commit_wait < 0) begin
      cfg_eff_llr_en = ~cfg_eff_llr_en;
      enable_toggles++;
      if (!cfg_eff_llr_en) begin
        sh_format = (sh_format == 2) ? 2'd0 : sh_format + 2'd1;
        sh_llr_scale = 12'($urandom_range(4095));
        if ($urandom_range(3) == 0) pending_now = 1'b1;
        else commit_wait = 6;
      end
    end
    if (commit_wait > 0) commit_wait--;

    // sink duty: one clock in three for qpsk, two in three for 16qam, always for 64qam
    choose_sink();
    if (sink == SINK_SPARSE && sh_format != 2) sink = SINK_DUTY;
    ready = 1'b1;
    if (sink == SINK_SPARSE) ready = $urandom_range(99) < 60;
    else if (sink == SINK_MINIMUM && sh_format == 0) ready = cycle % 3 == 0;
    else if (sink == SINK_MINIMUM && sh_format == 1) ready = cycle % 3 != 0;
    else if (sink == SINK_MINIMUM) ready = 1'b1;
    else if (sh_format == 0) ready = (low_run < 2) ? ($urandom_range(3) != 0) : 1'b1;
    else if (sh_format == 1) ready = (low_run == 0 && high_run >= 2) ? ($urandom_range(3) != 0) : 1'b1;
    low_run = ready ? 0 : low_run + 1;
    high_run = ready ? high_run + 1 : 0;
    if (sink == SINK_SPARSE) sparse_clocks++;
    else if (sink == SINK_MINIMUM && cfg_eff_llr_en) minimum_clocks[sh_format]++;
    m_axis_tready <= ready;
    check_stream(ready);
    model_packer();
    void'(ldbm_dpi_out_clock(model, ready));

    if (pending_now && cycle - last_valid_cycle > DEMAP_LATENCY + 2) begin
      commit_now <= 1'b1;
      ldbm_dpi_demap_commit_now(model, sh_format, sh_llr_scale);
      pending_now = 1'b0;
    end else if (words_in < WORDS && !pending_now) begin
      // the minimum duty and the sparse sink are run with a word in every clock
      if (sink != SINK_DUTY) drive_word();
      else if (gap > 0) gap--;
      else if ($urandom_range(99) == 0) gap = 5 + $urandom_range(20);
      else if ($urandom_range(5) != 0) drive_word();
    end
  endtask

  initial begin
    bench = "output";
    demap_sb = new("demapper", "format and token");
    demap_sb.sample_name = "llr";
    model = ldbm_dpi_out_new(LANES);
    sh_format = 2'd0;
    sh_llr_scale = 12'd256;
    cfg_eff_llr_en = 1'b1;
    m_axis_tready = 1'b1;
    commit_now = 1'b0;
    dmp_valid_in = 1'b0;
    dmp_token_in = 1'b0;
    commit_wait = -1;
    release_reset(4);
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_demap();
      step();
      if (words_in >= WORDS && arrive_q.size() == 0 && !m_axis_tvalid && cycle - last_valid_cycle > 20)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    $display("output: %0d words, %0d beats, %0d enable changes, %0d tokens, %0d partial beats",
             words_in, beats_seen, enable_toggles, tokens_sent, partial_expected);
    if (tokens_seen != tokens_sent || partial_seen != partial_expected)
      fail($sformatf("%0d tokens left for %0d sent, %0d partial pulses for %0d expected",
                     tokens_seen, tokens_sent, partial_seen, partial_expected));
    $display("output: %0d beats dropped (model %0d QPSK, %0d 16QAM, %0d 64QAM), %0d sparse clocks, %0d %0d %0d clocks at minimum duty",
             overflow_seen, ldbm_dpi_out_count(model, 1), ldbm_dpi_out_count(model, 2),
             ldbm_dpi_out_count(model, 3), sparse_clocks, minimum_clocks[0], minimum_clocks[1], minimum_clocks[2]);
    beats_expected = ldbm_dpi_out_count(model, 0);
    if (beats_seen != beats_expected || tokens_sent < 3 || enable_toggles < 4 ||
        format_words[0] == 0 || format_words[1] == 0 || format_words[2] == 0)
      fail($sformatf("%0d beats for %0d expected, or too few commits", beats_seen, beats_expected));
    if (overflow_seen != ldbm_dpi_out_count(model, 1) + ldbm_dpi_out_count(model, 2) + ldbm_dpi_out_count(model, 3))
      fail("overflow pulses differ from the model's drops");
    if (ldbm_dpi_out_count(model, 1) + ldbm_dpi_out_count(model, 2) != 0)
      fail("QPSK or 16QAM beats dropped at the sink's minimum duty");
    if (ldbm_dpi_out_count(model, 3) == 0 || minimum_clocks[0] < 100 || minimum_clocks[1] < 100)
      fail("no 64QAM beat dropped under the sparse sink, or too few clocks at minimum duty");
    finish_run(LANES == 16 ? "outm" : $sformatf("outm_l%0d", LANES));
  endtask

endmodule
