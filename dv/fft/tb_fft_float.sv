`timescale 1ns / 1ps

module tb_fft_float_body #(
    parameter int LANES = 16,
    parameter string NAME = "fft_float"
) ();

  localparam int N = 4 * LANES;
  localparam int STAGES = $clog2(N);
  localparam int WORD_W = 20 * LANES;
  localparam int BIN_W = 32 * LANES;
  localparam int FULL = 511;
  localparam int WORDS = 96;
  localparam int BLOCKS = WORDS / 2;
  localparam int FIRST_WORDS = 40;
  localparam int CUT_WORDS = 30;
  localparam int MAX_CLOCKS = 20000;
  localparam real TWO_PI = 6.283185307179586;

  // forward and inverse latency and error bounds, from the FFT page
  function automatic int engine_latency();
    int latency = $clog2(LANES);
    for (int stage = 1; stage < $clog2(LANES); stage += 2) begin
      if (4 * (LANES >> (stage + 1)) >= 8) latency += 2;
    end
    return latency;
  endfunction

  localparam int LF = engine_latency() + 5;
  localparam int LI = engine_latency() + 6;

  // a forward butterfly adds 0.71 LSB and a twiddle multiply 1.71
  function automatic real forward_bound();
    real bound = 0.71 * STAGES + 1.71;
    for (int stage = 1; stage < $clog2(LANES); stage += 2) begin
      if (4 * (LANES >> (stage + 1)) >= 8) bound += 1.71;
    end
    return bound;
  endfunction

  // inverse butterflies double the error, and the output divides it by 32
  function automatic real inverse_bound();
    int  engine_stages = $clog2(LANES);
    real sum = 1.71 * 4.0;
    for (int stage = 1; stage < engine_stages; stage += 2) begin
      if (4 * (LANES >> (stage + 1)) >= 8) sum += 1.71 * real'(1 << (stage + 3));
    end
    return 0.71 + sum / 32.0;
  endfunction

  localparam real BOUND_F = forward_bound();
  localparam real BOUND_I = inverse_bound();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [WORD_W-1:0] x_in;
  logic valid_in = 1'b0;
  logic token_in = 1'b0;

  wire [BIN_W-1:0] bins0, bins1;
  wire fft_valid, fft_half, fft_token;
  wire [WORD_W-1:0] y_out;
  wire ifft_valid, ifft_token;

  always #1 clk = ~clk;

  ldb_fft #(
      .LANES(LANES)
  ) u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_x_in     (x_in),
      .fft_valid_in (valid_in),
      .fft_token_in (token_in),
      .commit_now   (1'b0),
      .fft_bins0_out(bins0),
      .fft_bins1_out(bins1),
      .fft_valid_out(fft_valid),
      .fft_half_out (fft_half),
      .fft_token_out(fft_token)
  );

  ldb_ifft #(
      .LANES(LANES)
  ) u_ifft (
      .clk           (clk),
      .rst_n         (rst_n),
      .ifft_bins0_in (bins0),
      .ifft_bins1_in (bins1),
      .ifft_valid_in (fft_valid),
      .ifft_half_in  (fft_half),
      .ifft_token_in (fft_token),
      .ifft_y_out    (y_out),
      .ifft_valid_out(ifft_valid),
      .ifft_token_out(ifft_token)
  );

  // stimulus record
  logic [WORD_W-1:0] words[0:WORDS-1];
  bit word_token[0:WORDS-1];
  int odd_clock[0:BLOCKS-1];
  int half0_clock[0:BLOCKS-1];
  real bin_re[0:BLOCKS-1][0:N-1];
  real bin_im[0:BLOCKS-1][0:N-1];
  real cos_table[0:N-1];
  real sin_table[0:N-1];
  real block_re[0:N-1];
  real block_im[0:N-1];

  int table_re[0:1023];
  int table_im[0:1023];
  int work_re[0:N-1];
  int work_im[0:N-1];
  int model_re[0:N-1];
  int model_im[0:N-1];
  int model_y_re[0:2*LANES-1];
  int model_y_im[0:2*LANES-1];
  int dump = 0;
  int clock_count = 0;
  int checks = 0;
  int errors = 0;
  int session_base = 0;
  int fft_blocks = 0;
  int ifft_words = 0;
  real worst_f = 0.0;
  real worst_i = 0.0;
  real error_energy = 0.0;
  real signal_energy = 0.0;

  function automatic int part(logic [WORD_W-1:0] word, int lane, int imag);
    return int'($signed(word[20*lane+10*imag+:10]));
  endfunction

  function automatic int clamp(int value);
    return (value > FULL) ? FULL : ((value < -FULL) ? -FULL : value);
  endfunction

  function automatic int gauss(real sigma);
    real u1 = (real'($urandom_range(1000000)) + 1.0) / 1000001.0;
    real u2 = real'($urandom_range(1000000)) / 1000001.0;
    return clamp(int'($floor(sigma * $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2) + 0.5)));
  endfunction

  // one word of a pattern chosen per word
  function automatic logic [WORD_W-1:0] make_word(int index);
    logic [WORD_W-1:0] word;
    int pattern = $urandom_range(5);
    int tone = $urandom_range(N - 1);
    int spot = $urandom_range(LANES - 1);
    int re;
    int im;
    real angle;
    for (int lane = 0; lane < LANES; lane++) begin
      case (pattern)
        0: begin
          re = int'($urandom_range(2 * FULL)) - FULL;
          im = int'($urandom_range(2 * FULL)) - FULL;
        end
        1: begin
          re = gauss(128.0);
          im = gauss(128.0);
        end
        2: begin
          re = (lane == spot) ? FULL : 0;
          im = (lane == spot) ? -FULL : 0;
        end
        3: begin
          angle = TWO_PI * real'(tone) * real'(index * LANES + lane) / real'(N);
          re = clamp(int'($floor(510.5 * $cos(angle) + 0.5)));
          im = clamp(int'($floor(510.5 * $sin(angle) + 0.5)));
        end
        4: begin
          re = FULL;
          im = FULL;
        end
        default: begin
          re = 0;
          im = 0;
        end
      endcase
      word[20*lane+:10] = re[9:0];
      word[20*lane+10+:10] = im[9:0];
    end
    return word;
  endfunction

  // block samples, zero before word 0
  task automatic load_block(int block);
    for (int n = 0; n < N; n++) begin
      int word = 2 * block - 2 + n / LANES;
      block_re[n] = (word < session_base) ? 0.0 : real'(part(words[word], n % LANES, 0));
      block_im[n] = (word < session_base) ? 0.0 : real'(part(words[word], n % LANES, 1));
    end
  endtask

  // bit-true model of the page
  function automatic int saturate(longint value, int width);
    longint limit = (longint'(1) <<< (width - 1)) - 1;
    return int'((value > limit) ? limit : ((value < -limit) ? -limit : value));
  endfunction

  function automatic int round_shift(longint value, int shift, int width);
    if (shift > 0) value = (value + (longint'(1) <<< (shift - 1))) >>> shift;
    return saturate(value, width);
  endfunction

  // nearest, ties to the even quotient, from the floor quotient and its remainder
  function automatic int round_even(longint value, int shift, int width);
    longint divisor = longint'(1) <<< shift;
    longint quotient = value >>> shift;
    longint remainder = value - quotient * divisor;
    if (2 * remainder > divisor || (2 * remainder == divisor && quotient % 2 != 0)) quotient++;
    return saturate(quotient, width);
  endfunction

  function automatic int bit_reverse(int value, int bits);
    int result = 0;
    for (int b = 0; b < bits; b++) result = 2 * result + ((value >> b) & 1);
    return result;
  endfunction

  task automatic stage_factor(int stage, bit inverse);
    int span = N >> (stage + 1);
    int exponent[4] = '{0, 2, 1, 3};
    if (stage % 2 == 0) begin
      if (stage == STAGES - 1) return;
      for (int m = 0; m < N; m++) begin
        if (m % (2 * span) >= 3 * span / 2) begin
          int re = work_re[m];
          work_re[m] = inverse ? -work_im[m] : work_im[m];
          work_im[m] = inverse ? re : -re;
        end
      end
    end else begin
      for (int m = 0; m < N; m++) begin
        int r = m % (4 * span);
        int index = ((r % span) * exponent[r/span] * (1024 / (4 * span))) % 1024;
        longint wr = table_re[index];
        longint wi = inverse ? -table_im[index] : table_im[index];
        longint vr = work_re[m];
        longint vi = work_im[m];
        work_re[m] = round_shift(vr * wr - vi * wi, 14, 16);
        work_im[m] = round_shift(vr * wi + vi * wr, 14, 16);
      end
    end
  endtask

  task automatic butterflies(int stage, bit inverse);
    int span = N >> (stage + 1);
    for (int m = 0; m < N; m++) begin
      if (m % (2 * span) < span) begin
        longint ar = work_re[m];
        longint ai = work_im[m];
        longint br = work_re[m+span];
        longint bi = work_im[m+span];
        work_re[m] = round_even(ar + br, inverse ? 0 : 1, 16);
        work_im[m] = round_even(ai + bi, inverse ? 0 : 1, 16);
        work_re[m+span] = round_even(ar - br, inverse ? 0 : 1, 16);
        work_im[m+span] = round_even(ai - bi, inverse ? 0 : 1, 16);
      end
    end
  endtask

  task automatic model_forward();
    for (int n = 0; n < N; n++) begin
      work_re[n] = 32 * int'(block_re[n]);
      work_im[n] = 32 * int'(block_im[n]);
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      butterflies(stage, 0);
      stage_factor(stage, 0);
    end
    for (int k = 0; k < N; k++) begin
      model_re[k] = work_re[bit_reverse(k, STAGES)];
      model_im[k] = work_im[bit_reverse(k, STAGES)];
    end
  endtask

  task automatic model_inverse(int block);
    for (int k = 0; k < N; k++) begin
      work_re[bit_reverse(k, STAGES)] = int'(bin_re[block][k]);
      work_im[bit_reverse(k, STAGES)] = int'(bin_im[block][k]);
    end
    for (int stage = STAGES - 1; stage > 0; stage--) begin
      stage_factor(stage, 1);
      butterflies(stage, 1);
    end
    stage_factor(0, 1);
    for (int p = 0; p < 2 * LANES; p++) begin
      model_y_re[p] = round_even(longint'(work_re[p]) - work_re[p+2*LANES], 5, 10);
      model_y_im[p] = round_even(longint'(work_im[p]) - work_im[p+2*LANES], 5, 10);
    end
  endtask

  // forward: float DFT of the block scaled by 32/N
  task automatic check_bins(int block, int half, logic [BIN_W-1:0] word0, logic [BIN_W-1:0] word1);
    for (int j = 0; j < 2; j++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int k = 4 * lane + 2 * j + half;
        logic [31:0] value = (j == 0) ? word0[32*lane+:32] : word1[32*lane+:32];
        real got_re = real'($signed(value[15:0]));
        real got_im = real'($signed(value[31:16]));
        real ref_re = 0.0;
        real ref_im = 0.0;
        real error;
        for (int n = 0; n < N; n++) begin
          int phase = (n * k) % N;
          ref_re += block_re[n] * cos_table[phase] + block_im[n] * sin_table[phase];
          ref_im += block_im[n] * cos_table[phase] - block_re[n] * sin_table[phase];
        end
        ref_re = ref_re * 32.0 / real'(N);
        ref_im = ref_im * 32.0 / real'(N);
        error  = $sqrt((got_re - ref_re) ** 2 + (got_im - ref_im) ** 2);
        if (error > worst_f) worst_f = error;
        bin_re[block][k] = got_re;
        bin_im[block][k] = got_im;
        checks++;
        if (int'(got_re) != model_re[k] || int'(got_im) != model_im[k]) begin
          errors++;
          $error("%s: block %0d bin %0d is (%0.0f, %0.0f), the model gives (%0d, %0d)", NAME,
                 block, k, got_re, got_im, model_re[k], model_im[k]);
        end
        checks++;
        if (error > BOUND_F) begin
          errors++;
          $error("%s: block %0d bin %0d is (%0.0f, %0.0f), expected (%0.2f, %0.2f)", NAME, block,
                 k, got_re, got_im, ref_re, ref_im);
        end
      end
    end
  endtask

  // inverse: float inverse DFT of the bins the inverse FFT received
  task automatic check_word(int index, logic [WORD_W-1:0] word);
    int block = index / 2;
    if (index % 2 == 0) model_inverse(block);
    for (int lane = 0; lane < LANES; lane++) begin
      int  n = 2 * LANES + (index % 2) * LANES + lane;
      real got_re = real'(part(word, lane, 0));
      real got_im = real'(part(word, lane, 1));
      real ref_re = 0.0;
      real ref_im = 0.0;
      real error;
      for (int k = 0; k < N; k++) begin
        int phase = (n * k) % N;
        ref_re += bin_re[block][k] * cos_table[phase] - bin_im[block][k] * sin_table[phase];
        ref_im += bin_im[block][k] * cos_table[phase] + bin_re[block][k] * sin_table[phase];
      end
      ref_re /= 32.0;
      ref_im /= 32.0;
      error = $sqrt((got_re - ref_re) ** 2 + (got_im - ref_im) ** 2);
      if (error > worst_i) worst_i = error;
      checks++;
      if (part(
              word, lane, 0
          ) != model_y_re[n-2*LANES] || part(
              word, lane, 1
          ) != model_y_im[n-2*LANES]) begin
        errors++;
        $error("%s: word %0d lane %0d is (%0.0f, %0.0f), the model gives (%0d, %0d)", NAME, index,
               lane, got_re, got_im, model_y_re[n-2*LANES], model_y_im[n-2*LANES]);
      end
      error_energy += real'((part(
          word, lane, 0
      ) - part(
          words[index], lane, 0
      )) ** 2 + (part(
          word, lane, 1
      ) - part(
          words[index], lane, 1
      )) ** 2);
      signal_energy += real'(part(words[index], lane, 0) ** 2 + part(words[index], lane, 1) ** 2);
      checks++;
      if (error > BOUND_I) begin
        errors++;
        $error("%s: word %0d lane %0d is (%0.0f, %0.0f), expected (%0.2f, %0.2f)", NAME, index,
               lane, got_re, got_im, ref_re, ref_im);
      end
    end
  endtask

  // forward output

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > MAX_CLOCKS) $fatal(1, "%s: watchdog", NAME);

    if (!rst_n && clock_count > 1) begin
      checks++;
      if (fft_valid || ifft_valid) begin
        errors++;
        $error("%s: output valid in reset", NAME);
      end
    end

    if (rst_n && fft_valid) begin
      if (!fft_half) begin
        half0_clock[fft_blocks] = clock_count;
        checks++;
        if (clock_count - odd_clock[fft_blocks] != LF) begin
          errors++;
          $error("%s: block %0d left %0d clocks after its odd word, expected %0d", NAME,
                 fft_blocks, clock_count - odd_clock[fft_blocks], LF);
        end
        checks++;
        if (fft_token != (word_token[2*fft_blocks] | word_token[2*fft_blocks+1])) begin
          errors++;
          $error("%s: block %0d token %0b", NAME, fft_blocks, fft_token);
        end
        if (dump != 0) $fdisplay(dump, "F %0d 0 %h %h", fft_blocks, bins0, bins1);
        load_block(fft_blocks);
        model_forward();
        check_bins(fft_blocks, 0, bins0, bins1);
      end else begin
        if (dump != 0) $fdisplay(dump, "F %0d 1 %h %h", fft_blocks, bins0, bins1);
        check_bins(fft_blocks, 1, bins0, bins1);
        fft_blocks++;
      end
    end
  end

  // inverse output
  always @(posedge clk) begin
    if (rst_n && ifft_valid) begin
      checks++;
      if (ifft_words % 2 == 0 && clock_count - half0_clock[ifft_words/2] != LI) begin
        errors++;
        $error("%s: word %0d left %0d clocks after its bins, expected %0d", NAME, ifft_words,
               clock_count - half0_clock[ifft_words/2], LI);
      end
      checks++;
      if (ifft_token != (ifft_words % 2 == 0 && word_token[ifft_words])) begin
        errors++;
        $error("%s: word %0d token %0b", NAME, ifft_words, ifft_token);
      end
      if (dump != 0) $fdisplay(dump, "I %0d %h", ifft_words, y_out);
      check_word(ifft_words, y_out);
      ifft_words++;
    end
  end

  task automatic drive(int first, int count);
    int gap;
    for (int w = first; w < first + count; w++) begin
      gap = ($urandom_range(3) == 0) ? $urandom_range(4) : 0;
      repeat (gap) begin
        valid_in <= 1'b0;
        token_in <= 1'($urandom_range(1));
        x_in <= {WORD_W{1'bx}};
        @(posedge clk);
      end
      valid_in <= 1'b1;
      token_in <= word_token[w];
      x_in <= words[w];
      if (w % 2 == 1) odd_clock[w/2] = clock_count + 1;
      @(posedge clk);
    end
    valid_in <= 1'b0;
    token_in <= 1'b0;
    x_in <= {WORD_W{1'bx}};
  endtask

  // every block and word up to the end of a run has left
  task automatic drain(int end_word);
    repeat (LF + LI + 10) @(posedge clk);
    checks++;
    if (fft_blocks != end_word / 2 || ifft_words != end_word) begin
      errors++;
      $error("%s: %0d blocks and %0d words out, expected %0d and %0d", NAME, fft_blocks,
             ifft_words, end_word / 2, end_word);
    end
  endtask

  initial begin
    int seed;
    string dump_path;
    seed = 1;
    if ($value$plusargs("dump=%s", dump_path)) dump = $fopen(dump_path, "w");
    void'($urandom(seed));
    for (int m = 0; m < 1024; m++) begin
      table_re[m] = int'($floor(16384.0 * $cos(TWO_PI * real'(m) / 1024.0) + 0.5));
      table_im[m] = int'($floor(-16384.0 * $sin(TWO_PI * real'(m) / 1024.0) + 0.5));
    end
    for (int n = 0; n < N; n++) begin
      cos_table[n] = $cos(TWO_PI * real'(n) / real'(N));
      sin_table[n] = $sin(TWO_PI * real'(n) / real'(N));
    end
    for (int w = 0; w < WORDS; w++) begin
      words[w] = make_word(w);
      word_token[w] = (w % 2 == 0) && ($urandom_range(4) == 0 || w == FIRST_WORDS + CUT_WORDS);
      if (dump != 0) $fdisplay(dump, "X %0d %h", w, words[w]);
    end

    x_in = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // a full run, a run cut by a reset with blocks in flight, and a run after the reset
    drive(0, FIRST_WORDS);
    drain(FIRST_WORDS);
    drive(FIRST_WORDS, CUT_WORDS);
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) begin
      valid_in <= 1'b1;
      token_in <= 1'b1;
      x_in <= make_word(0);
      @(posedge clk);
    end
    session_base = FIRST_WORDS + CUT_WORDS;
    fft_blocks   = session_base / 2;
    ifft_words   = session_base;
    valid_in <= 1'b0;
    token_in <= 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    drive(session_base, WORDS - session_base);
    drain(WORDS);

    $display("%s: forward error at most %0.2f (bound %0.2f), inverse %0.2f (bound %0.2f)", NAME,
             worst_f, BOUND_F, worst_i, BOUND_I);
    $display("%s: round trip SNR %0.1f dB", NAME, 10.0 * $log10
             (signal_energy / (error_energy + 1.0e-9)));
    if (dump != 0) $fclose(dump);
    if (errors == 0) $display("PASS %s checks=%0d", NAME, checks);
    else $fatal(1, "%s: %0d errors", NAME, errors);
    $finish;
  end

endmodule

module tb_fft_float;
  tb_fft_float_body #(
      .LANES(16),
      .NAME ("fft_float")
  ) body ();
endmodule

module tb_fft_float_l64;
  tb_fft_float_body #(
      .LANES(64),
      .NAME ("fft_float_l64")
  ) body ();
endmodule
