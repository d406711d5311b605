`timescale 1ns / 1ps

module tb_mimo;

  parameter integer LANES = 16;

  localparam integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;
  localparam integer SYMS = LANES / 2;
  localparam integer SMP_BUS_W = 20 * LANES;
  localparam integer SYM_BUS_W = 24 * SYMS;
  localparam integer DD_BUS_W = 24 * UPD;
  localparam integer DD_DEADLINE = 81;
  localparam integer MAX_WORDS = 8192;

  import "DPI-C" function int mg_setup(
    input int scen,
    input int seed,
    input int lanes,
    input int upd,
    input int words,
    input int mu,
    input int taps_first,
    input int taps_second,
    input int token,
    input int dd_switch
  );
  import "DPI-C" function int mg_in(
    input int word,
    input int pol,
    input int lane,
    input int part
  );
  import "DPI-C" function int mg_out(
    input int word,
    input int pol,
    input int sym,
    input int part
  );
  import "DPI-C" function int mg_dd(
    input int word,
    input int pol,
    input int k,
    input int part
  );
  import "DPI-C" function int mg_image(
    input int filter,
    input int tap,
    input int part
  );
  import "DPI-C" function int mg_tap(
    input int filter,
    input int tap,
    input int part
  );
  import "DPI-C" function int mg_mode(input int word);
  import "DPI-C" function int mg_config(
    input int format,
    input int sing,
    input int thresh,
    input int enable,
    input int variant
  );
  import "DPI-C" function int mg_stimulus(
    input int snr,
    input int radius
  );
  import "DPI-C" function int mg_scale(
    input  int out,
    input  int first,
    input  int last,
    output int snr
  );
  import "DPI-C" function int mg_r2();
  import "DPI-C" function int mg_uses_image();
  import "DPI-C" function int mg_quiet(input int word);
  import "DPI-C" function int mg_events(input int kind);
  import "DPI-C" function int mg_dc_misses();
  import "DPI-C" function int mg_ring_cost(
    input int first,
    input int last
  );
  import "DPI-C" function int mg_cma_cost(
    input int first,
    input int last
  );
  import "DPI-C" function int mg_separation(
    input  int out,
    input  int first,
    input  int last,
    output int which
  );

  // run settings
  string name;
  integer scen, seed, words, mu, taps_before, taps_after, token_word, dd_word, gap, dd_delay;
  integer pre_reset;
  integer format_code, sing, centre_thresh, centre_en, variant;
  integer snr_centi_db, cma_radius, start_scale_max, separation_min;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic commit_now = 1'b0;
  logic [3:0] sh_mimo_taps = 4'd15;
  logic [1:0] mode = 2'd0;
  logic [3:0] mu_shift = 4'd10;
  logic init_spike = 1'b1;
  logic mimo_init = 1'b0;
  logic [1:0] sel_filter = 2'd0;
  logic [3:0] sel_tap = 4'd0;
  logic [31:0] tap_data = 32'd0;
  logic tap_wr = 1'b0;
  logic [SMP_BUS_W-1:0] x_in = '0, y_in = '0;
  logic valid_in = 1'b0, token_in = 1'b0;
  logic [DD_BUS_W-1:0] dd_x = '0, dd_y = '0;
  logic dd_valid = 1'b0;
  logic [1:0] sh_format = 2'd0;
  logic [19:0] r2 = 20'd524288;
  logic [15:0] cfg_sing = 16'd4096;
  logic [7:0] cfg_centre_thresh = 8'd16;
  logic cfg_centre_en = 1'b1;
  wire inc_restart, inc_drop, inc_repeat;
  integer seen_events[0:2];

  wire [31:0] st_tap;
  wire [SYM_BUS_W-1:0] x_out, y_out;
  wire valid_out, token_out;

  always #1 clk = ~clk;

  // the top feeds the unit from the last stage of the reset tree, one clock after rst_n
  // held low with rst_n from the first clock, whatever the register starts at
  logic rst_delay_q;
  wire  unit_rst_n = rst_n && rst_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_delay_q <= 1'b0;
    else rst_delay_q <= 1'b1;
  end

  ldb_mimo_eq #(
      .LANES(LANES),
      .UPD  (UPD)
  ) dut (
      .clk                     (clk),
      .rst_n                   ({10{unit_rst_n}}),
      .commit_now              (commit_now),
      .sh_mimo_taps            (sh_mimo_taps),
      .sh_format               (sh_format),
      .cfg_eff_mimo_mode       (mode),
      .cfg_mimo_ctrl_mu_shift  (mu_shift),
      .cfg_mimo_ctrl_init_spike(init_spike),
      .mimo_init               (mimo_init),
      .cfg_mimo_cma_r2         (r2),
      .cfg_mimo_sing           (cfg_sing),
      .cfg_mimo_centre_thresh  (cfg_centre_thresh),
      .cfg_mimo_centre_en      (cfg_centre_en),
      .cfg_mimo_tap_sel_filter (sel_filter),
      .cfg_mimo_tap_sel_tap    (sel_tap),
      .cfg_mimo_tap_data       (tap_data),
      .mimo_tap_wr             (tap_wr),
      .st_mimo_tap             (st_tap),
      .mimo_x_in               (x_in),
      .mimo_y_in               (y_in),
      .mimo_valid_in           (valid_in),
      .mimo_token_in           (token_in),
      .mimo_x_out              (x_out),
      .mimo_y_out              (y_out),
      .mimo_valid_out          (valid_out),
      .mimo_token_out          (token_out),
      .mup_dd_err_x            (dd_x),
      .mup_dd_err_y            (dd_y),
      .mup_dd_valid            (dd_valid),
      .inc_cma_restart         (inc_restart),
      .inc_mimo_drop           (inc_drop),
      .inc_mimo_repeat         (inc_repeat)
  );

  bind ldb_mimo_update ldb_mimo_chk u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (mup_in_valid),
      .init_now     (mup_init_now),
      .apply_mode   (mup_apply_mode),
      .centre_en    (cfg_mimo_centre_en),
      .restart      (mup_restart),
      .drop         (mup_drop),
      .repeat_symbol(mup_repeat),
      .apply        (mup_apply),
      .row_write    (mup_cma_valid[6]),
      .row_addr     (mup_row_addr),
      .read_addr    (mup_read_addr)
  );

  // restarts and centering shifts, counted like the register block does
  initial for (int i = 0; i < 3; i++) seen_events[i] = 0;

  always @(posedge clk) begin
    if (rst_n && checking) begin
      if (inc_restart === 1'b1) seen_events[0]++;
      if (inc_drop === 1'b1) seen_events[1]++;
      if (inc_repeat === 1'b1) seen_events[2]++;
      if ($isunknown({inc_restart, inc_drop, inc_repeat}))
        fail($sformatf("%s: unknown restart or shift pulse", name));
    end
  end

  integer cycle = 0;
  integer checks = 0;
  logic checking = 1'b1;
  integer errors = 0;
  integer out_count = 0;
  integer dd_next = 0;
  integer out_clock[0:MAX_WORDS-1];

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #2000000;
    $fatal(1, "watchdog: %s stopped at cycle %0d with %0d output words", name, cycle, out_count);
  end

  // output words against the model
  always @(posedge clk) begin
    if (rst_n && valid_out && checking) begin
      for (int pol = 0; pol < 2; pol++) begin
        for (int s = 0; s < SYMS; s++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [11:0] seen;
            seen = (pol == 0) ? x_out[24*s+12*part+:12] : y_out[24*s+12*part+:12];
            if (seen !== 12'(mg_out(out_count, pol, s, part)))
              fail($sformatf(
                   "%s word %0d pol %0d symbol %0d part %0d: expected %0d, seen %0d",
                   name,
                   out_count,
                   pol,
                   s,
                   part,
                   mg_out(
                       out_count, pol, s, part
                   ),
                   seen
                   ));
            checks++;
          end
        end
      end
      if (token_out !== (out_count == token_word))
        fail($sformatf("%s word %0d: token %b", name, out_count, token_out));
      checks++;
      out_clock[out_count] = cycle;
      out_count++;
    end
  end

  // decision-directed errors, sent dd_delay clocks after the next output word
  always @(negedge clk) begin
    dd_valid <= 1'b0;
    if (rst_n && dd_next + 1 < out_count && cycle >= out_clock[dd_next+1] + dd_delay) begin
      for (int k = 0; k < UPD; k++) begin
        dd_x[24*k+:12]    <= 12'(mg_dd(dd_next, 0, k, 0));
        dd_x[24*k+12+:12] <= 12'(mg_dd(dd_next, 0, k, 1));
        dd_y[24*k+:12]    <= 12'(mg_dd(dd_next, 1, k, 0));
        dd_y[24*k+12+:12] <= 12'(mg_dd(dd_next, 1, k, 1));
      end
      dd_valid <= 1'b1;
      dd_next  <= dd_next + 1;
    end
  end

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  task automatic drive_word(input int index);
    @(negedge clk);
    for (int l = 0; l < LANES; l++) begin
      x_in[20*l+:10]    = 10'(mg_in(index, 0, l, 0));
      x_in[20*l+10+:10] = 10'(mg_in(index, 0, l, 1));
      y_in[20*l+:10]    = 10'(mg_in(index, 1, l, 0));
      y_in[20*l+10+:10] = 10'(mg_in(index, 1, l, 1));
    end
    valid_in = 1'b1;
    token_in = 1'b0;
  endtask

  task automatic write_tap(input int filter, input int tap, input int re, input int im);
    @(negedge clk);
    sel_filter = 2'(filter);
    sel_tap = 4'(tap);
    tap_data = {16'(im), 16'(re)};
    tap_wr = 1'b1;
    @(negedge clk);
    tap_wr = 1'b0;
  endtask

  task automatic check_taps();
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < 15; t++) begin
        @(negedge clk);
        sel_filter = 2'(f);
        sel_tap = 4'(t);
        @(negedge clk);
        @(negedge clk);
        if (st_tap !== {16'(mg_tap(f, t, 1)), 16'(mg_tap(f, t, 0))})
          fail($sformatf(
               "%s tap %0d/%0d: expected %0d %0d, seen %h",
               name,
               f,
               t,
               mg_tap(
                   f, t, 0
               ),
               mg_tap(
                   f, t, 1
               ),
               st_tap
               ));
        checks++;
      end
    end
  endtask

  initial begin
    integer word;
    integer which0, which1, sep0, sep1, cost_first, cost_last;
    longint dd_power;
    real energy, moment;

    if (!$value$plusargs("NAME=%s", name)) name = "mimo";
    if (!$value$plusargs("SCEN=%d", scen)) scen = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WORDS=%d", words)) words = 300;
    if (!$value$plusargs("MU=%d", mu)) mu = 7;
    if (!$value$plusargs("TAPS_A=%d", taps_before)) taps_before = 15;
    if (!$value$plusargs("TAPS_B=%d", taps_after)) taps_after = 15;
    if (!$value$plusargs("TOKEN=%d", token_word)) token_word = -1;
    if (!$value$plusargs("DD=%d", dd_word)) dd_word = 1 << 30;
    if (!$value$plusargs("GAP=%d", gap)) gap = 0;
    if (!$value$plusargs("DD_DELAY=%d", dd_delay)) dd_delay = DD_DEADLINE;
    if (!$value$plusargs("PRE_RESET=%d", pre_reset)) pre_reset = 0;
    if (!$value$plusargs("FORMAT=%d", format_code)) format_code = 0;
    if (!$value$plusargs("SING=%d", sing)) sing = 4096;
    if (!$value$plusargs("CTHRESH=%d", centre_thresh)) centre_thresh = 16;
    if (!$value$plusargs("CEN=%d", centre_en)) centre_en = 1;
    if (!$value$plusargs("VARIANT=%d", variant)) variant = 0;
    if (!$value$plusargs("SNR=%d", snr_centi_db)) snr_centi_db = 0;
    if (!$value$plusargs("R2=%d", cma_radius)) cma_radius = 0;
    if (!$value$plusargs("START_SCALE_MAX=%d", start_scale_max)) start_scale_max = 0;
    if (!$value$plusargs("SEP_MIN=%d", separation_min)) separation_min = 9800;
    if (words > MAX_WORDS) $fatal(1, "too many words");
    if (mg_config(format_code, sing, centre_thresh, centre_en, variant) != 0)
      $fatal(1, "model configuration refused");
    if (mg_stimulus(snr_centi_db, cma_radius) != 0) $fatal(1, "model stimulus refused");
    if (mg_setup(
            scen, seed, LANES, UPD, words, mu, taps_before, taps_after, token_word, dd_word
        ) != 0)
      $fatal(1, "model setup failed");

    mu_shift = 4'(mu);
    r2 = 20'(mg_r2());
    cfg_sing = 16'(sing);
    cfg_centre_thresh = 8'(centre_thresh);
    cfg_centre_en = 1'(centre_en);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // traffic, then a reset while words are in flight
    if (pre_reset > 0) begin
      checking = 1'b0;
      mode = 2'd1;
      for (int w = 0; w < pre_reset; w++) drive_word(w);
      rst_n = 1'b0;
      drive_word(pre_reset);
      @(negedge clk);
      valid_in = 1'b0;
      token_in = 1'b0;
      mode = 2'd0;
      @(negedge clk);
      out_count = 0;
      dd_next = 0;
      rst_n = 1'b1;
      checking = 1'b1;
      repeat (2) @(negedge clk);
    end

    // tap count and format in effect before the first word
    sh_mimo_taps = 4'(taps_before);
    sh_format    = 2'(format_code);
    commit_now   = 1'b1;
    @(negedge clk);
    commit_now = 1'b0;

    // host image for the filter runs
    if (mg_uses_image() != 0) begin
      for (int f = 0; f < 4; f++)
      for (int t = 0; t < 15; t++) write_tap(f, t, mg_image(f, t, 0), mg_image(f, t, 1));
      init_spike = 1'b0;
      @(negedge clk);
      mimo_init = 1'b1;
      @(negedge clk);
      mimo_init = 1'b0;
      @(negedge clk);
    end

    word = 0;
    while (word < words) begin
      @(negedge clk);
      if (mg_quiet(word) != 0 || $urandom_range(99) >= gap) begin
        for (int l = 0; l < LANES; l++) begin
          x_in[20*l+:10]    = 10'(mg_in(word, 0, l, 0));
          x_in[20*l+10+:10] = 10'(mg_in(word, 0, l, 1));
          y_in[20*l+:10]    = 10'(mg_in(word, 1, l, 0));
          y_in[20*l+10+:10] = 10'(mg_in(word, 1, l, 1));
        end
        valid_in = 1'b1;
        token_in = (word == token_word);
        if (word == token_word) sh_mimo_taps = 4'(taps_after);
        mode = 2'(mg_mode(word));
        word++;
      end else begin
        valid_in = 1'b0;
        token_in = 1'b0;
        x_in = {SMP_BUS_W{1'bx}};
        y_in = {SMP_BUS_W{1'bx}};
      end
    end
    @(negedge clk);
    valid_in = 1'b0;
    token_in = 1'b0;
    repeat (40) @(negedge clk);

    if (out_count != words - 1)
      fail($sformatf("%s: %0d output words, expected %0d", name, out_count, words - 1));
    checks++;
    check_taps();

    // restarts and shifts against the model
    for (int i = 0; i < 3; i++) begin
      if (seen_events[i] != mg_events(i))
        fail($sformatf(
             "%s: %0d events of kind %0d, expected %0d", name, seen_events[i], i, mg_events(i)));
      checks++;
    end
    $display("%s: restarts %0d, drops %0d, repeats %0d, updates discarded at mode changes %0d",
             name, seen_events[0], seen_events[1], seen_events[2], mg_events(3));

    // what each scenario is for, independent of the model's word-by-word results
    if (scen == 5) begin
      if (seen_events[variant>0?1 : 2] != 2 || seen_events[variant>0?2 : 1] != 0)
        fail($sformatf("%s: expected two shifts towards the centre", name));
      energy = 0.0;
      moment = 0.0;
      for (int f = 0; f < 4; f += 3)
      for (int t = 0; t < 15; t++) begin
        real e;
        e = real'(mg_tap(f, t, 0)) ** 2 + real'(mg_tap(f, t, 1)) ** 2;
        energy += e;
        moment += (t - 7) * e;
      end
      $display("%s: centre of gravity of the tap energy at %.2f taps from the centre", name,
               moment / energy);
      if (moment > energy || -moment > energy) fail($sformatf("%s: taps not centred", name));
      checks += 2;
    end
    if (scen == 6 && variant == 3) begin
      if (seen_events[0] != 0) fail($sformatf("%s: separating start restarted", name));
      checks++;
    end else if (scen == 6) begin
      if (seen_events[0] < 1) fail($sformatf("%s: singular start not restarted", name));
      checks++;
    end
    // a start that only the bins at +1/8 and -1/8 of the sample rate find singular
    if (scen == 6 && variant == 2) begin
      if (mg_dc_misses() < 1) fail($sformatf("%s: no restart from the bins off DC", name));
      checks++;
    end
    if (scen == 4 || scen == 3) begin
      if (mg_events(3) == 0) fail($sformatf("%s: no update was in flight at a mode change", name));
      checks++;
    end

    // adaptation results of the model, which the design has matched word by word
    if (scen == 3) begin
      for (int out = 0; out < 2; out++) begin
        int snr_start, snr_end, scale_start, scale_end;
        scale_start = mg_scale(out, dd_word - 200, dd_word, snr_start);
        scale_end   = mg_scale(out, words - 201, words - 1, snr_end);
        $display(
            "%s: output %0d scale %0d before radius-directed mode (%0.2f dB), %0d at the end (%0.2f dB)",
            name, out, scale_start, snr_start / 100.0, scale_end, snr_end / 100.0);
        if (scale_end < 9700 || scale_end > 10300)
          fail($sformatf(
               "%s: output %0d ends at scale %0d, not within 3 %% of nominal", name, out, scale_end
               ));
        checks++;
        if (start_scale_max > 0) begin
          if (scale_start > start_scale_max)
            fail($sformatf(
                 "%s: output %0d starts at scale %0d, above %0d",
                 name,
                 out,
                 scale_start,
                 start_scale_max
                 ));
          checks++;
        end
      end
    end
    // the ring cost means little at a low SNR, where the low-start case runs
    if (scen == 3 && snr_centi_db == 0) begin
      cost_first = mg_ring_cost(dd_word - 200, dd_word);
      cost_last  = mg_ring_cost(words - 201, words - 1);
      $display("%s: ring cost %0d before radius-directed mode, %0d at the end", name, cost_first,
               cost_last);
      if (cost_last >= cost_first)
        fail($sformatf("%s: radius-directed mode did not lower the ring cost", name));
      checks++;
    end
    if (scen != 0) begin
      cost_first = mg_cma_cost(0, 50);
      cost_last = mg_cma_cost(words - 201, words - 1);
      sep0 = mg_separation(0, words - 201, words - 1, which0);
      sep1 = mg_separation(1, words - 201, words - 1, which1);
      $display("%s: cma cost %0d -> %0d, separation %0d (pol %0d) %0d (pol %0d)", name, cost_first,
               cost_last, sep0, which0, sep1, which1);
      if (format_code == 0 && (cost_last > 400 || cost_first < 3 * cost_last))
        fail($sformatf("%s: CMA did not converge", name));
      if (sep0 < separation_min || sep1 < separation_min || which0 == which1)
        fail($sformatf("%s: polarizations not separated", name));
      checks += 2;
    end
    if (scen == 2) begin
      dd_power = 0;
      for (int w = words - 301; w < words - 1; w++)
      for (int pol = 0; pol < 2; pol++)
      for (int k = 0; k < UPD; k++)
      for (int part = 0; part < 2; part++) dd_power += mg_dd(w, pol, k, part) ** 2;
      dd_power = dd_power / (300 * 4 * UPD);
      $display("%s: decision-directed error power %0d", name, dd_power);
      if (dd_power > 3000) fail($sformatf("%s: decision-directed mode did not settle", name));
      checks++;
    end

    if (errors != 0) $fatal(1, "%s: %0d mismatches", name, errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule
