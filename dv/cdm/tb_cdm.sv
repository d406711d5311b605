module tb_cdm;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int WORDS = 1600;

  localparam int WORD_W = 20 * LANES;
  localparam int N = 4 * LANES;
  localparam int GEN_ACC = (LANES <= 64) ? 4 : LANES / 16;
  localparam int GEN_DONE = GEN_ACC + (2 * LANES / GEN_ACC + 1) + 4;
  localparam int DISP_MAX = 7500 * LANES / 256;
  localparam int QUIET = 160;

  // input word 2b+1 to output word 2b, by lanes
  function automatic int bulk_latency(int lanes);
    case (lanes)
      16: return 31;
      32: return 37;
      64: return 39;
      128: return 45;
      default: return 47;
    endcase
  endfunction

  localparam int LATENCY = bulk_latency(LANES);

  // the band leaves with the forward fft latency
  function automatic int band_latency(int lanes);
    case (lanes)
      16: return 11;
      32: return 14;
      64: return 15;
      128: return 18;
      default: return 19;
    endcase
  endfunction

  localparam int BAND_LATENCY = band_latency(LANES);
  localparam int MAX_CYCLES = 200000;

  import "DPI-C" function chandle ldbm_dpi_cd_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_cd_shadow(
    input chandle handle,
    input bit [4:0] trim,
    input bit [10:0] edge_bins
  );
  import "DPI-C" function void ldbm_dpi_cd_gen_start(input chandle handle);
  import "DPI-C" function void ldbm_dpi_cd_gen_done(
    input chandle handle,
    input int disp
  );
  import "DPI-C" function void ldbm_dpi_cd_commit_now(input chandle handle);
  import "DPI-C" function int ldbm_dpi_cd_select(input chandle handle);
  import "DPI-C" function int ldbm_dpi_cd_step(
    input chandle handle,
    input bit [WORD_W-1:0] x_in,
    input bit [WORD_W-1:0] y_in,
    input int token_in,
    output bit [WORD_W-1:0] x0,
    output bit [WORD_W-1:0] y0,
    output bit [WORD_W-1:0] x1,
    output bit [WORD_W-1:0] y1,
    output int token_out,
    output bit [8*LANES-1:0] band_x0,
    output bit [8*LANES-1:0] band_y0,
    output bit [8*LANES-1:0] band_x1,
    output bit [8*LANES-1:0] band_y1
  );

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic [WORD_W-1:0] cdb_x_in;
  logic [WORD_W-1:0] cdb_y_in;
  logic cdb_valid_in;
  logic cdb_token_in;
  logic [WORD_W-1:0] cdb_x_out;
  logic [WORD_W-1:0] cdb_y_out;
  logic cdb_valid_out;
  logic cdb_token_out;
  logic [4:0] sh_cd_trim;
  logic [10:0] sh_cd_edge;
  logic commit_now;
  logic cdc_start;
  logic [15:0] cdc_disp;
  logic cdc_busy;
  logic cdc_done;
  logic st_cd_bank_sel;
  logic [8*LANES-1:0] cdb_band_x;
  logic [8*LANES-1:0] cdb_band_y;
  logic cdb_bin_valid;
  logic cdb_bin_half;
  logic cdb_bin_token;

  ldb_cd_bulk #(
    .LANES(LANES)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .cdb_x_in(cdb_x_in),
    .cdb_y_in(cdb_y_in),
    .cdb_valid_in(cdb_valid_in),
    .cdb_token_in(cdb_token_in),
    .cdb_x_out(cdb_x_out),
    .cdb_y_out(cdb_y_out),
    .cdb_valid_out(cdb_valid_out),
    .cdb_token_out(cdb_token_out),
    .sh_cd_trim(sh_cd_trim),
    .sh_cd_edge(sh_cd_edge),
    .commit_now(commit_now),
    .seq_swap(1'b0),
    .cdc_start(cdc_start),
    .cdc_disp(cdc_disp),
    .cdc_busy(cdc_busy),
    .cdc_done(cdc_done),
    .st_cd_bank_sel(st_cd_bank_sel),
    .cdb_band_x(cdb_band_x),
    .cdb_band_y(cdb_band_y),
    .cdb_bin_valid(cdb_bin_valid),
    .cdb_bin_half(cdb_bin_half),
    .cdb_bin_token(cdb_bin_token)
  );

  chandle model;
  int cycle;
  int words_in;
  int words_out;
  int gap;
  int last_valid_cycle;
  int odd_cycle;

  // register block stand-in
  localparam int CTL_IDLE = 0;
  localparam int CTL_GEN = 1;
  localparam int CTL_PLACE = 2;
  localparam int CTL_FLIGHT = 3;
  localparam int CTL_NOW = 4;
  int ctl;
  int gen_start_cycle;
  int gen_first_cycle;
  int gen_done_cycle;
  int gen_disp;
  int gen_restart;
  int commits;
  int immediate_commits;
  int generations;
  int active_disp;
  bit verbose;

  // stimulus pattern
  int pattern;
  int pattern_left;
  int tone;
  int sample;

  word_scoreboard #(
      .SAMPLES (LANES),
      .SAMPLE_W(20),
      .PARTS   (2)
  ) out_sb;

  // bins of 32 bits, side bits half and token
  word_scoreboard #(
      .SAMPLES (LANES / 4),
      .SAMPLE_W(32),
      .PARTS   (2),
      .SIDE_W  (2)
  ) band_sb;
  int band_checks;

  function automatic bit [9:0] sample_value(int value);
    if (value > 511) return 10'sd511;
    if (value < -511) return -10'sd511;
    return 10'(value);
  endfunction

  function automatic bit [WORD_W-1:0] make_word(int first);
    bit [WORD_W-1:0] word;
    real angle;
    int spot;
    spot = $urandom_range(LANES - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      case (pattern)
        0: word[20*lane+:20] = {sample_value(uniform(511)), sample_value(uniform(511))};
        1: word[20*lane+:20] = {sample_value(uniform(90)), sample_value(uniform(90))};
        2: begin
          angle = 6.283185307179586 * real'(tone) * real'(first + lane) / real'(N);
          word[20*lane+:20] = {
            sample_value(int'($floor(500.0 * $sin(angle) + 0.5))),
            sample_value(int'($floor(500.0 * $cos(angle) + 0.5)))
          };
        end
        3: word[20*lane+:20] = (lane == spot) ? {10'sd511, -10'sd511} : 20'd0;
        default: word[20*lane+:20] = {(lane % 2 == 0) ? 10'sd511 : -10'sd511, 10'sd511};
      endcase
    end
    return word;
  endfunction

  task automatic push_shadow();
    ldbm_dpi_cd_shadow(model, sh_cd_trim, sh_cd_edge);
  endtask

  // shadow values for the next commit
  task automatic new_shadow(output bit change_disp);
    int choice;
    choice = $urandom_range(5);
    sh_cd_trim = 5'($urandom_range(31));
    case ($urandom_range(3))
      0: sh_cd_edge = 11'(2 * LANES);
      1: sh_cd_edge = 11'(2 * LANES + $urandom_range(200));
      default: sh_cd_edge = 11'($urandom_range(2 * LANES));
    endcase
    change_disp = (choice != 0);
    case ($urandom_range(4))
      0: gen_disp = DISP_MAX;
      1: gen_disp = -DISP_MAX;
      default: gen_disp = uniform(DISP_MAX);
    endcase
  endtask

  task automatic drive_word();
    bit [WORD_W-1:0] x;
    bit [WORD_W-1:0] y;
    bit [WORD_W-1:0] x0;
    bit [WORD_W-1:0] y0;
    bit [WORD_W-1:0] x1;
    bit [WORD_W-1:0] y1;
    int token;
    int token_out;
    bit [8*LANES-1:0] band[4];
    if (pattern_left == 0) begin
      pattern = $urandom_range(4);
      pattern_left = 4 + $urandom_range(20);
      tone = $urandom_range(N - 1);
    end
    pattern_left--;
    x = make_word(sample);
    y = make_word(sample + 7);
    sample += LANES;
    token = (ctl == CTL_PLACE && cycle > gen_done_cycle && words_in % 2 == 0) ? 1 : 0;
    if (token != 0) begin
      ctl = CTL_FLIGHT;
      if (verbose) $display("cd: cycle %0d token on word %0d", cycle, words_in);
      commits++;
    end
    cdb_x_in <= x;
    cdb_y_in <= y;
    cdb_valid_in <= 1'b1;
    cdb_token_in <= token[0];
    push_shadow();
    if (ldbm_dpi_cd_step(
            model, x, y, token, x0, y0, x1, y1, token_out, band[0], band[1], band[2], band[3]
        ) != 0) begin
      // the token is compared on the first half of the band only
      band_sb.push({band[1], band[0]}, {1'b0, token_out[0]}, cycle + BAND_LATENCY);
      band_sb.push({band[3], band[2]}, 2'b10, cycle + BAND_LATENCY + 1, '1, 2'b10);
      out_sb.push({y0, x0}, token_out[0], cycle + LATENCY);
      out_sb.push({y1, x1}, 1'b0, cycle + LATENCY + 1);
    end
    words_in++;
    last_valid_cycle = cycle;
  endtask

  task automatic check_output();
    if (cdb_valid_out !== 1'b1) return;
    void'(out_sb.compare({cdb_y_out, cdb_x_out}, cdb_token_out, cycle));
    if (cdb_token_out === 1'b1 && ctl == CTL_FLIGHT) ctl = CTL_IDLE;
    words_out++;
  endtask

  // clock tone band for the timing detector
  task automatic check_band();
    if (cdb_bin_valid !== 1'b1) return;
    band_checks++;
    void'(band_sb.compare({cdb_band_y, cdb_band_x}, {cdb_bin_half, cdb_bin_token}, cycle));
  endtask

  // The unit registers cdc_start before the generator and cdc_busy after it, so done comes one
  // clock and busy two clocks later than the generator alone gives them.
  task automatic check_generator();
    bit expect_done;
    bit expect_busy;
    expect_done = (ctl == CTL_GEN || ctl == CTL_NOW) && gen_start_cycle >= 0 &&
        cycle == gen_start_cycle + GEN_DONE + 1;
    expect_busy = (ctl == CTL_GEN || ctl == CTL_NOW) && gen_start_cycle >= 0 &&
        cycle > gen_first_cycle + 2 && cycle < gen_start_cycle + GEN_DONE + 2;
    checks++;
    // busy is not compared in the clock in which a restart reaches it
    if (cdc_done !== expect_done ||
        (cdc_busy !== expect_busy && !(cycle == gen_start_cycle + 2 && gen_first_cycle != gen_start_cycle)))
      fail($sformatf("generator busy %b done %b in cycle %0d, expected %b %b (start in %0d)",
                     cdc_busy, cdc_done, cycle, expect_busy, expect_done, gen_start_cycle));
    if (expect_done) begin
      if (verbose) $display("cd: cycle %0d generator done", cycle);
      ldbm_dpi_cd_gen_done(model, gen_disp);
      gen_start_cycle = -1;
      gen_done_cycle = cycle;
      generations++;
      if (ctl == CTL_GEN) ctl = CTL_PLACE;
    end
  endtask

  task automatic start_generator(int disp);
    cdc_start <= 1'b1;
    cdc_disp <= 16'(disp);
    if (verbose) $display("cd: cycle %0d generator start %0d", cycle, disp);
    if (gen_start_cycle < 0) gen_first_cycle = cycle;
    gen_start_cycle = cycle;
    ldbm_dpi_cd_gen_start(model);
  endtask

  task automatic control();
    bit change_disp;
    cdc_start <= 1'b0;
    commit_now <= 1'b0;
    case (ctl)
      CTL_IDLE:
      if (words_in < WORDS - 40 && $urandom_range(40) == 0) begin
        new_shadow(change_disp);
        if (gap > 0 && gap < QUIET) gap = QUIET + 20;
        ctl = (gap > 0) ? CTL_NOW : CTL_GEN;
        gen_restart = ($urandom_range(3) == 0) ? 3 : 0;
        if (change_disp) start_generator(gen_disp);
        else if (ctl == CTL_GEN) ctl = CTL_PLACE;
      end
      CTL_GEN, CTL_NOW: begin
        if (gen_restart > 0 && gen_start_cycle >= 0) begin
          gen_restart--;
          if (gen_restart == 0) begin
            gen_disp = uniform(DISP_MAX);
            start_generator(gen_disp);
          end
        end
        // the register block acts in the clock after done at the earliest
        if (ctl == CTL_NOW && gen_start_cycle < 0 && cycle > gen_done_cycle &&
            cycle - last_valid_cycle > QUIET) begin
          commit_now <= 1'b1;
          push_shadow();
          ldbm_dpi_cd_commit_now(model);
          if (verbose) $display("cd: cycle %0d commit_now", cycle);
          immediate_commits++;
          ctl = CTL_IDLE;
        end
      end
      default: ;
    endcase
  endtask

  task automatic drive();
    cdb_valid_in <= 1'b0;
    cdb_token_in <= $urandom_range(1);
    cdb_x_in <= {LANES{$urandom}};
    cdb_y_in <= {LANES{$urandom}};
    if (words_in >= WORDS) return;
    if (gap > 0) begin
      gap--;
      return;
    end
    if (ctl == CTL_NOW) return;
    if (ctl == CTL_IDLE && $urandom_range(199) == 0) gap = QUIET + 20 + $urandom_range(40);
    else if ($urandom_range(3) != 0) drive_word();
  endtask

  // bank select is compared while nothing is in flight
  task automatic check_select();
    if (ctl != CTL_IDLE || cycle - last_valid_cycle != QUIET) return;
    checks++;
    if (st_cd_bank_sel !== ldbm_dpi_cd_select(model))
      fail($sformatf("bank select %b in cycle %0d, expected %0d", st_cd_bank_sel, cycle,
                     ldbm_dpi_cd_select(model)));
  endtask

  initial begin
    bench = "cd";
    out_sb = new("output", "token");
    band_sb = new("band", "half and token");
    out_sb.part_names = '{"x", "y"};
    band_sb.part_names = '{"x", "y"};
    model = ldbm_dpi_cd_new(LANES);
    verbose = $test$plusargs("VERBOSE");
    sh_cd_trim = '0;
    sh_cd_edge = 11'(2 * LANES);
    commit_now = 1'b0;
    cdc_start = 1'b0;
    cdc_disp = '0;
    cdb_valid_in = 1'b0;
    cdb_token_in = 1'b0;
    cdb_x_in = '0;
    cdb_y_in = '0;
    gen_start_cycle = -1;
    gen_done_cycle = -1;
    ctl = CTL_IDLE;
    release_reset(4);
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_output();
      check_band();
      check_generator();
      check_select();
      control();
      drive();
      if (words_in >= WORDS && out_sb.pending() == 0 && ctl == CTL_IDLE &&
          cycle - last_valid_cycle > QUIET)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    $display("cd: %0d words, %0d commits by token, %0d by commit_now, %0d banks generated, %0d band clocks",
             words_in, commits, immediate_commits, generations, band_checks);
    if (commits < 5 || immediate_commits < 1 || generations < 3)
      fail("too few commits or generations");
    if (words_out != words_in) fail($sformatf("%0d words out for %0d words in", words_out, words_in));
    finish_run(LANES == 16 ? "cdm" : $sformatf("cdm_l%0d", LANES));
  endtask

endmodule
