`timescale 1ns / 1ps

module tb_foe;

  parameter integer LANES = 16;

  localparam integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;
  localparam integer SYMS = LANES / 2;
  localparam integer SYM_BUS_W = 24 * SYMS;
  localparam integer ROT_BUS_W = 26 * UPD;
  localparam integer MAX_WORDS = 8192;

  import "DPI-C" function int fg_setup(
    input int seed,
    input int lanes,
    input int upd,
    input int words,
    input int freq_mhz,
    input int log2_avg,
    input int gain_shift,
    input int acq_words,
    input int en_word,
    input int write_word,
    input int write_value,
    input int snr_db
  );
  import "DPI-C" function int fg_in(
    input int word,
    input int pol,
    input int sym,
    input int part
  );
  import "DPI-C" function int fg_out(
    input int word,
    input int pol,
    input int sym,
    input int part
  );
  import "DPI-C" function int fg_rot(
    input int word,
    input int k,
    input int part
  );
  import "DPI-C" function int fg_freq(input int word);
  import "DPI-C" function int fg_est(input int word);
  import "DPI-C" function int fg_last_freq();
  import "DPI-C" function int fg_last_est();
  import "DPI-C" function int fg_true_freq();

  string name;
  integer seed, words, freq_mhz, log2_avg, gain_shift, acq_words, en_word, write_word, write_value;
  integer gap, snr_db, tolerance_mhz, pre_reset;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic foe_en = 1'b0;
  logic acq = 1'b1;
  logic [23:0] freq_value = 24'd0;
  logic freq_wr = 1'b0;
  logic [SYM_BUS_W-1:0] x_in = '0, y_in = '0;
  logic valid_in = 1'b0, token_in = 1'b0;

  wire [23:0] st_est, st_freq;
  wire [SYM_BUS_W-1:0] x_out, y_out;
  wire valid_out, token_out;
  wire [ROT_BUS_W-1:0] rot_out;

  always #1 clk = ~clk;

  ldb_foe #(
      .LANES(LANES),
      .UPD  (UPD)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .commit_now             (1'b0),
      .cfg_eff_foe_en         (foe_en),
      .cfg_foe_ctrl_log2_avg  (4'(log2_avg)),
      .cfg_foe_ctrl_gain_shift(4'(gain_shift)),
      .cfg_foe_ctrl_acq       (acq),
      .cfg_foe_ctrl_track     (1'b0),
      .cfg_foe_ctrl_freeze    (1'b0),
      .cfg_foe_track_gain     (8'd32),
      .cfg_foe_freq           (freq_value),
      .foe_freq_wr            (freq_wr),
      .st_foe_est             (st_est),
      .st_foe_freq            (st_freq),
      .st_foe_track_sum       (),
      .foe_ft_inc             (10'd0),
      .foe_ft_valid           (1'b0),
      .foe_x_in               (x_in),
      .foe_y_in               (y_in),
      .foe_valid_in           (valid_in),
      .foe_token_in           (token_in),
      .foe_x_out              (x_out),
      .foe_y_out              (y_out),
      .foe_valid_out          (valid_out),
      .foe_token_out          (token_out),
      .foe_rot_out            (rot_out)
  );

  integer checks = 0;
  logic   checking = 1'b1;
  integer errors = 0;
  integer out_count = 0;
  integer token_word = 7;

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  initial begin
    #4000000;
    $fatal(1, "watchdog: %s stopped with %0d output words", name, out_count);
  end

  always @(posedge clk) begin
    if (rst_n && valid_out && checking) begin
      for (int pol = 0; pol < 2; pol++)
      for (int s = 0; s < SYMS; s++)
      for (int part = 0; part < 2; part++) begin
        logic [11:0] seen;
        seen = (pol == 0) ? x_out[24*s+12*part+:12] : y_out[24*s+12*part+:12];
        if (seen !== 12'(fg_out(out_count, pol, s, part)))
          fail($sformatf(
               "%s word %0d pol %0d symbol %0d part %0d: expected %0d, seen %0d",
               name,
               out_count,
               pol,
               s,
               part,
               fg_out(
                   out_count, pol, s, part
               ),
               $signed(
                   seen
               )
               ));
        checks++;
      end
      for (int k = 0; k < UPD; k++)
      for (int part = 0; part < 2; part++) begin
        if (rot_out[26*k+13*part+:13] !== 13'(fg_rot(out_count, k, part)))
          fail($sformatf(
               "%s word %0d rotation %0d part %0d: expected %0d, seen %0d",
               name,
               out_count,
               k,
               part,
               fg_rot(
                   out_count, k, part
               ),
               $signed(
                   rot_out[26*k+13*part+:13]
               )
               ));
        checks++;
      end
      if (token_out !== (out_count == token_word))
        fail($sformatf("%s word %0d: token", name, out_count));
      out_count++;
    end
  end

  // The port stage delays the loop by one clock, so the registers that word w sees are
  // compared in the clock after it is driven.
  integer status_word = -1;

  task automatic check_status();
    if (status_word < 0) return;
    if (st_freq !== 24'(fg_freq(status_word)))
      fail($sformatf("%s word %0d: frequency %0d, expected %0d", name, status_word,
                     $signed(st_freq), fg_freq(status_word)));
    if (st_est !== 24'(fg_est(status_word)))
      fail($sformatf("%s word %0d: estimate %0d, expected %0d", name, status_word,
                     $signed(st_est), fg_est(status_word)));
    checks += 2;
    status_word = -1;
  endtask

  initial begin
    integer word;
    integer true_freq, error_khz;

    if (!$value$plusargs("NAME=%s", name)) name = "foe";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = 1200;
    if (!$value$plusargs("FREQ_MHZ=%d", freq_mhz)) freq_mhz = 0;
    if (!$value$plusargs("LOG2_AVG=%d", log2_avg)) log2_avg = 6;
    if (!$value$plusargs("GAIN=%d", gain_shift)) gain_shift = 2;
    if (!$value$plusargs("ACQ_WORDS=%d", acq_words)) acq_words = 300;
    if (!$value$plusargs("EN_WORD=%d", en_word)) en_word = 5;
    if (!$value$plusargs("WRITE_WORD=%d", write_word)) write_word = 2;
    if (!$value$plusargs("WRITE_VALUE=%d", write_value)) write_value = 1000;
    if (!$value$plusargs("GAP=%d", gap)) gap = 0;
    if (!$value$plusargs("SNR=%d", snr_db)) snr_db = 20;
    if (!$value$plusargs("TOL_MHZ=%d", tolerance_mhz)) tolerance_mhz = 30;
    if (!$value$plusargs("PRE_RESET=%d", pre_reset)) pre_reset = 0;
    if (words > MAX_WORDS) $fatal(1, "too many words");
    void'(fg_setup(
        seed,
        LANES,
        UPD,
        words,
        freq_mhz,
        log2_avg,
        gain_shift,
        acq_words,
        en_word,
        write_word,
        write_value,
        snr_db
    ));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // traffic with the loop running, then a reset while words are in flight
    if (pre_reset > 0) begin
      checking = 1'b0;
      foe_en = 1'b1;
      acq = 1'b1;
      for (int w = 0; w < pre_reset; w++) begin
        @(negedge clk);
        for (int s = 0; s < SYMS; s++) begin
          x_in[24*s+:12]    = 12'(fg_in(w, 0, s, 0));
          x_in[24*s+12+:12] = 12'(fg_in(w, 0, s, 1));
          y_in[24*s+:12]    = 12'(fg_in(w, 1, s, 0));
          y_in[24*s+12+:12] = 12'(fg_in(w, 1, s, 1));
        end
        valid_in = 1'b1;
        if (w == pre_reset - 1) rst_n = 1'b0;
      end
      @(negedge clk);
      valid_in = 1'b0;
      foe_en   = 1'b0;
      @(negedge clk);
      out_count = 0;
      rst_n = 1'b1;
      checking = 1'b1;
      repeat (2) @(negedge clk);
    end

    word = 0;
    while (word < words) begin
      @(negedge clk);
      check_status();
      valid_in = 1'b0;
      token_in = 1'b0;
      freq_wr  = 1'b0;
      if (word == write_word && freq_value != 24'(write_value)) begin
        // the write is taken by the next valid word in a later clock
        freq_value = 24'(write_value);
        freq_wr = 1'b1;
      end else if ($urandom_range(99) >= gap) begin
        for (int s = 0; s < SYMS; s++) begin
          x_in[24*s+:12]    = 12'(fg_in(word, 0, s, 0));
          x_in[24*s+12+:12] = 12'(fg_in(word, 0, s, 1));
          y_in[24*s+:12]    = 12'(fg_in(word, 1, s, 0));
          y_in[24*s+12+:12] = 12'(fg_in(word, 1, s, 1));
        end
        valid_in = 1'b1;
        token_in = (word == token_word);
        foe_en = (word >= en_word);
        acq = (word < acq_words);

        status_word = word;
        word++;
      end
    end
    @(negedge clk);
    check_status();
    valid_in = 1'b0;
    token_in = 1'b0;
    repeat (20) @(negedge clk);

    if (out_count != words)
      fail($sformatf("%s: %0d output words, expected %0d", name, out_count, words));
    if (st_freq !== 24'(fg_last_freq()) || st_est !== 24'(fg_last_est()))
      fail($sformatf("%s: final frequency or estimate differs", name));
    checks += 2;

    // tracking result of the model, which the design has matched word by word
    true_freq = fg_true_freq();
    error_khz = 32'((longint'(fg_last_freq() - true_freq) * 61440000) / 16777216);
    $display("%s: offset %0d MHz, frequency word %0d, expected %0d, error %0d kHz", name, freq_mhz,
             fg_last_freq(), true_freq, error_khz);
    if (error_khz > tolerance_mhz * 1000 || error_khz < -tolerance_mhz * 1000)
      fail($sformatf("%s: frequency error %0d kHz over %0d MHz", name, error_khz, tolerance_mhz));
    checks++;

    if (errors != 0) $fatal(1, "%s: %0d mismatches", name, errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule
