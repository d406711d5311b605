module tb_fft;
  parameter int LANES = 16;

  localparam int N = 4 * LANES;
  localparam int WORD_W = 20 * LANES;
  localparam int BIN_W = 32 * LANES;
  localparam int FULL = 511;
  localparam int MAX_CYCLES = 400000;

  import "DPI-C" function chandle ldbm_dpi_fft_new(input int lanes);
  import "DPI-C" function int ldbm_dpi_fft_step(
    input chandle handle,
    input bit [WORD_W-1:0] word,
    input int token,
    output bit [BIN_W-1:0] bins0_half0,
    output bit [BIN_W-1:0] bins1_half0,
    output bit [BIN_W-1:0] bins0_half1,
    output bit [BIN_W-1:0] bins1_half1,
    output int token_out
  );
  import "DPI-C" function void ldbm_dpi_ifft(
    input int lanes,
    input bit [BIN_W-1:0] bins0_half0,
    input bit [BIN_W-1:0] bins1_half0,
    input bit [BIN_W-1:0] bins0_half1,
    input bit [BIN_W-1:0] bins1_half1,
    output bit [WORD_W-1:0] word0,
    output bit [WORD_W-1:0] word1
  );
  import "DPI-C" function int ldbm_dpi_record_open(input string path);
  import "DPI-C" function void ldbm_dpi_record_close();
  import "DPI-C" function void ldbm_dpi_record_label(input int label);

  // pattern codes
  localparam int PAT_UNIFORM = 0;
  localparam int PAT_GAUSS = 1;
  localparam int PAT_IMPULSE = 2;
  localparam int PAT_TONE = 3;
  localparam int PAT_FULL = 4;
  localparam int PAT_ZERO = 5;
  localparam int PATTERNS = 6;

  // forward latency by lanes
  function automatic int forward_latency(int lanes);
    case (lanes)
      16: return 11;
      32: return 14;
      64: return 15;
      128: return 18;
      default: return 19;
    endcase
  endfunction

  localparam int LF = forward_latency(LANES);
  localparam int LI = LF + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [WORD_W-1:0] fft_x_in;
  logic fft_valid_in;
  logic fft_token_in;
  logic [BIN_W-1:0] fft_bins0_out;
  logic [BIN_W-1:0] fft_bins1_out;
  logic fft_valid_out;
  logic fft_half_out;
  logic fft_token_out;

  logic [BIN_W-1:0] ifft_bins0_in;
  logic [BIN_W-1:0] ifft_bins1_in;
  logic ifft_valid_in;
  logic ifft_half_in;
  logic ifft_token_in;
  logic [WORD_W-1:0] ifft_y_out;
  logic ifft_valid_out;
  logic ifft_token_out;

  ldb_fft #(
    .LANES(LANES)
  ) u_fft (
    .clk(clk),
    .rst_n(rst_n),
    .fft_x_in(fft_x_in),
    .fft_valid_in(fft_valid_in),
    .fft_token_in(fft_token_in),
    .commit_now(1'b0),
    .fft_bins0_out(fft_bins0_out),
    .fft_bins1_out(fft_bins1_out),
    .fft_valid_out(fft_valid_out),
    .fft_half_out(fft_half_out),
    .fft_token_out(fft_token_out)
  );

  ldb_ifft #(
    .LANES(LANES)
  ) u_ifft (
    .clk(clk),
    .rst_n(rst_n),
    .ifft_bins0_in(ifft_bins0_in),
    .ifft_bins1_in(ifft_bins1_in),
    .ifft_valid_in(ifft_valid_in),
    .ifft_half_in(ifft_half_in),
    .ifft_token_in(ifft_token_in),
    .ifft_y_out(ifft_y_out),
    .ifft_valid_out(ifft_valid_out),
    .ifft_token_out(ifft_token_out)
  );

  chandle fft_model;
  chandle source_model;
  int cycle;
  int checks;
  int errors;

  // expected forward bins, one entry per clock of a block
  bit [BIN_W-1:0] fwd_bins0_q[$];
  bit [BIN_W-1:0] fwd_bins1_q[$];
  int fwd_half_q[$];
  int fwd_token_q[$];
  int fwd_cycle_q[$];

  // expected inverse words
  bit [WORD_W-1:0] inv_word_q[$];
  int inv_token_q[$];
  int inv_cycle_q[$];

  // stimulus state
  int stream_pattern;
  int stream_run;
  int stream_tone;
  int stream_sample;
  int stream_words;
  int stream_gap;
  int source_sample;
  int source_tone;
  int inverse_blocks;
  int inverse_half;
  bit [BIN_W-1:0] inv_bins[4];
  int inv_token;

  // full-scale tone case: one tone on both streams, labelled for the NumPy check
  localparam int LABEL_TONE = 2;
  bit tone_case;
  int case_tone;

  function automatic int clamp(int value);
    if (value > FULL) return FULL;
    if (value < -FULL) return -FULL;
    return value;
  endfunction

  function automatic int uniform(int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  function automatic int gauss(real sigma);
    real u1;
    real u2;
    u1 = (real'($urandom_range(1000000)) + 1.0) / 1000001.0;
    u2 = real'($urandom_range(1000000)) / 1000001.0;
    return clamp(int'($floor(sigma * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2) + 0.5)));
  endfunction

  function automatic bit [WORD_W-1:0] make_word(int pattern, int tone, int first_sample);
    bit [WORD_W-1:0] word;
    int re;
    int im;
    int spot;
    real angle;
    word = '0;
    spot = $urandom_range(LANES - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      re = 0;
      im = 0;
      case (pattern)
        PAT_UNIFORM: begin
          re = uniform(FULL);
          im = uniform(FULL);
        end
        PAT_GAUSS: begin
          re = gauss(64.0);
          im = gauss(64.0);
        end
        PAT_IMPULSE:
        if (lane == spot) begin
          re = ($urandom_range(1) != 0) ? FULL : -FULL;
          im = ($urandom_range(1) != 0) ? FULL : (($urandom_range(1) != 0) ? -FULL : 0);
        end
        PAT_TONE: begin
          angle = 6.283185307179586 * real'(tone) * real'(first_sample + lane) / real'(N);
          re = clamp(int'($floor(510.5 * $cos(angle) + 0.5)));
          im = clamp(int'($floor(510.5 * $sin(angle) + 0.5)));
        end
        PAT_FULL: begin
          re = (tone % 2 == 0 || lane % 2 == 0) ? FULL : -FULL;
          im = (tone % 4 < 2) ? FULL : -FULL;
        end
        PAT_ZERO: ;
        default: ;
      endcase
      word[20*lane+:10] = re[9:0];
      word[20*lane+10+:10] = im[9:0];
    end
    return word;
  endfunction

  function automatic bit [BIN_W-1:0] random_bins(int limit);
    bit [BIN_W-1:0] spectrum;
    int re;
    int im;
    for (int lane = 0; lane < LANES; lane++) begin
      re = uniform(limit);
      im = uniform(limit);
      spectrum[32*lane+:16] = re[15:0];
      spectrum[32*lane+16+:16] = im[15:0];
    end
    return spectrum;
  endfunction

  // bins for the inverse: model spectra, random values or one bin
  task automatic make_inverse_block();
    int kind;
    int limit;
    int token_dummy;
    int pattern;
    bit [WORD_W-1:0] word;
    kind = tone_case ? 0 : $urandom_range(9);
    if (kind < 6) begin
      pattern = (kind < 4) ? PAT_GAUSS : $urandom_range(PATTERNS - 1);
      source_tone = $urandom_range(N - 1);
      // a random start gives the tone a new phase in every block
      if (tone_case) begin
        pattern = PAT_TONE;
        source_tone = case_tone;
        source_sample += $urandom_range(N - 1);
      end
      for (int step = 0; step < 4; step++) begin
        word = make_word(pattern, source_tone, source_sample);
        source_sample += LANES;
        if (step == 3)
          ldbm_dpi_record_label(pattern == PAT_GAUSS ? 1 : (pattern == PAT_TONE ? LABEL_TONE : 0));
        void'(ldbm_dpi_fft_step(source_model, word, 0, inv_bins[0], inv_bins[1], inv_bins[2],
                                inv_bins[3], token_dummy));
      end
    end else if (kind < 9) begin
      case ($urandom_range(3))
        0: limit = 255;
        1: limit = 2047;
        2: limit = 8191;
        default: limit = 32767;
      endcase
      for (int part = 0; part < 4; part++) inv_bins[part] = random_bins(limit);
    end else begin
      for (int part = 0; part < 4; part++) inv_bins[part] = '0;
      limit = $urandom_range(LANES - 1);
      inv_bins[$urandom_range(3)][32*limit+:32] = {16'(-16352), 16'sd16352};
    end
  endtask

  // forward stream: one valid word
  task automatic drive_forward_word();
    bit [WORD_W-1:0] word;
    bit [BIN_W-1:0] spectrum[4];
    int token;
    int token_out;
    if (stream_run == 0) begin
      stream_pattern = tone_case ? PAT_TONE : $urandom_range(PATTERNS - 1);
      stream_run = 2 * ($urandom_range(4) + 1);
      stream_tone = tone_case ? case_tone : $urandom_range(N - 1);
    end
    word = make_word(stream_pattern, stream_tone, stream_sample);
    stream_sample += LANES;
    stream_run--;
    token = (stream_words % 2 == 0 && $urandom_range(7) == 0) ? 1 : 0;
    fft_x_in <= word;
    fft_valid_in <= 1'b1;
    fft_token_in <= token[0];
    if (ldbm_dpi_fft_step(fft_model, word, token, spectrum[0], spectrum[1], spectrum[2], spectrum[3], token_out) != 0)
    begin
      for (int half = 0; half < 2; half++) begin
        fwd_bins0_q.push_back(spectrum[2*half]);
        fwd_bins1_q.push_back(spectrum[2*half+1]);
        fwd_half_q.push_back(half);
        fwd_token_q.push_back(half == 0 ? token_out : 0);
        fwd_cycle_q.push_back(cycle + LF + half);
      end
    end
    stream_words++;
  endtask

  task automatic check_forward();
    if (fft_valid_out !== 1'b1) return;
    if (fwd_cycle_q.size() == 0) begin
      $error("fft: unexpected valid output in cycle %0d", cycle);
      errors++;
      return;
    end
    checks++;
    if (fwd_cycle_q[0] != cycle || fft_half_out !== fwd_half_q[0][0] ||
        fft_token_out !== fwd_token_q[0][0] || fft_bins0_out !== fwd_bins0_q[0] ||
        fft_bins1_out !== fwd_bins1_q[0]) begin
      $error("fft: mismatch in cycle %0d (expected cycle %0d half %0d token %0d)", cycle,
             fwd_cycle_q[0], fwd_half_q[0], fwd_token_q[0]);
      for (int lane = 0; lane < LANES; lane++)
        if (fft_bins0_out[32*lane+:32] !== fwd_bins0_q[0][32*lane+:32] ||
            fft_bins1_out[32*lane+:32] !== fwd_bins1_q[0][32*lane+:32])
          $display("  lane %0d word0 seen %h expected %h word1 seen %h expected %h", lane,
                   fft_bins0_out[32*lane+:32], fwd_bins0_q[0][32*lane+:32],
                   fft_bins1_out[32*lane+:32], fwd_bins1_q[0][32*lane+:32]);
      errors++;
    end
    void'(fwd_bins0_q.pop_front());
    void'(fwd_bins1_q.pop_front());
    void'(fwd_half_q.pop_front());
    void'(fwd_token_q.pop_front());
    void'(fwd_cycle_q.pop_front());
  endtask

  task automatic check_inverse();
    if (ifft_valid_out !== 1'b1) return;
    if (inv_cycle_q.size() == 0) begin
      $error("ifft: unexpected valid output in cycle %0d", cycle);
      errors++;
      return;
    end
    checks++;
    if (inv_cycle_q[0] != cycle || ifft_token_out !== inv_token_q[0][0] ||
        ifft_y_out !== inv_word_q[0]) begin
      $error("ifft: mismatch in cycle %0d (expected cycle %0d token %0d)", cycle, inv_cycle_q[0],
             inv_token_q[0]);
      for (int lane = 0; lane < LANES; lane++)
        if (ifft_y_out[20*lane+:20] !== inv_word_q[0][20*lane+:20])
          $display("  lane %0d seen %h expected %h", lane, ifft_y_out[20*lane+:20],
                   inv_word_q[0][20*lane+:20]);
      errors++;
    end
    void'(inv_word_q.pop_front());
    void'(inv_token_q.pop_front());
    void'(inv_cycle_q.pop_front());
  endtask

  // inverse input: blocks of two clocks, random spacing
  task automatic drive_inverse();
    bit [WORD_W-1:0] word0;
    bit [WORD_W-1:0] word1;
    ifft_valid_in <= 1'b0;
    ifft_half_in <= 1'b0;
    ifft_token_in <= 1'b0;
    ifft_bins0_in <= random_bins(32767);
    ifft_bins1_in <= random_bins(32767);
    if (inverse_half == 1) begin
      ifft_valid_in <= 1'b1;
      ifft_half_in <= 1'b1;
      ifft_token_in <= ~inv_token[0];
      ifft_bins0_in <= inv_bins[2];
      ifft_bins1_in <= inv_bins[3];
      inverse_half = 0;
    end else if (inverse_blocks > 0 && $urandom_range(2) != 0) begin
      make_inverse_block();
      inv_token = ($urandom_range(5) == 0) ? 1 : 0;
      ldbm_dpi_ifft(LANES, inv_bins[0], inv_bins[1], inv_bins[2], inv_bins[3], word0, word1);
      ldbm_dpi_record_label(0);
      inv_word_q.push_back(word0);
      inv_word_q.push_back(word1);
      inv_token_q.push_back(inv_token);
      inv_token_q.push_back(0);
      inv_cycle_q.push_back(cycle + LI);
      inv_cycle_q.push_back(cycle + LI + 1);
      ifft_valid_in <= 1'b1;
      ifft_half_in <= 1'b0;
      ifft_token_in <= inv_token[0];
      ifft_bins0_in <= inv_bins[0];
      ifft_bins1_in <= inv_bins[1];
      inverse_half = 1;
      inverse_blocks--;
    end
  endtask

  // forward input: random gaps, some long
  task automatic drive_forward();
    fft_valid_in <= 1'b0;
    fft_token_in <= ($urandom_range(1) != 0);
    fft_x_in <= make_word(PAT_UNIFORM, 0, 0);
    if (stream_words >= (LANES > 32 ? 320 : 720)) return;
    if (stream_gap > 0) begin
      stream_gap--;
      return;
    end
    if ($urandom_range(49) == 0) stream_gap = $urandom_range(40, 10);
    else if ($urandom_range(3) != 0) drive_forward_word();
  endtask

  string record_path;
  string command;
  int status;

  initial begin
    if (!$value$plusargs("record=%s", record_path))
      // the seed names the file, so runs in parallel keep their own records
      record_path = $sformatf("build/fft/fft_l%0d_%0h.rec", LANES, $urandom);
    void'($system("mkdir -p build/fft"));
    if (ldbm_dpi_record_open(record_path) != 0) $fatal(1, "cannot open %s", record_path);
    tone_case = $test$plusargs("TONE");
    if (!$value$plusargs("TONE=%d", case_tone)) case_tone = 1;
    fft_model = ldbm_dpi_fft_new(LANES);
    source_model = ldbm_dpi_fft_new(LANES);
    inverse_blocks = (LANES > 32) ? 300 : 360;
    fft_valid_in = 1'b0;
    fft_token_in = 1'b0;
    fft_x_in = '0;
    ifft_valid_in = 1'b0;
    ifft_half_in = 1'b0;
    ifft_token_in = 1'b0;
    ifft_bins0_in = '0;
    ifft_bins1_in = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_forward();
      check_inverse();
      drive_forward();
      drive_inverse();
      if (stream_words >= (LANES > 32 ? 320 : 720) && inverse_blocks == 0 && inverse_half == 0 &&
          fwd_cycle_q.size() == 0 && inv_cycle_q.size() == 0)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    ldbm_dpi_record_close();
    command = $sformatf("python3 dv/fft/fft_numpy.py %s %0d", record_path, LANES);
    if (tone_case) command = {command, " --tone"};
    status = $system(command);
    if (status != 0) begin
      $error("NumPy comparison failed: %s", command);
      errors++;
    end else checks++;
    if (errors != 0) $fatal(1, "tb_fft: %0d errors", errors);
    if (tone_case) $display("PASS fft_tone_l%0d checks=%0d", LANES, checks);
    else $display("PASS fft_l%0d checks=%0d", LANES, checks);
    $finish;
  endtask

endmodule
