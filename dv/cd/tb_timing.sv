module tb_timing_body #(
    parameter integer LANES = 16,
    parameter integer LOOP_DELAY = 24
) ();
  localparam integer WORD_W = 20 * LANES;
  localparam integer SPAN = 40;
  localparam integer STEPS = 32;
  localparam integer TABLE = 2 * SPAN * STEPS + 1;
  localparam integer REACH = 28;
  localparam integer MAX_SYMBOLS = 200000;
  localparam real AMPLITUDE = 140.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // settings from plusargs
  string name;
  integer disp_case;
  integer phase_start;
  integer tau_milli;
  integer drift_ppm;
  integer gap_percent;
  integer kp_shift;
  integer ki_shift;
  integer blocks;
  integer seed;
  integer open_loop;
  integer corr_disp;
  integer kick;
  integer kick_cycle = -1;
  logic [15:0] kick_phase;

  logic [31:0] pulse_hex[0:TABLE-1];
  real pulse_re[0:TABLE-1];
  real pulse_im[0:TABLE-1];
  real sym_x_re[0:MAX_SYMBOLS-1];
  real sym_x_im[0:MAX_SYMBOLS-1];
  real sym_y_re[0:MAX_SYMBOLS-1];
  real sym_y_im[0:MAX_SYMBOLS-1];

  // unit under test
  logic [WORD_W-1:0] x_in;
  logic [WORD_W-1:0] y_in;
  logic valid_in = 1'b0;
  logic commit_now = 1'b0;
  logic [15:0] cdc_disp = 16'd0;
  logic tr_en = 1'b0;
  logic [4:0] kp = 5'd0;
  logic [4:0] ki = 5'd0;
  logic [15:0] phase_wdata = 16'd0;
  logic phase_wr = 1'b0;
  wire [15:0] tr_phase;
  wire tr_valid;
  wire [15:0] tr_err;

  wire [WORD_W-1:0] unused_x_out;
  wire [WORD_W-1:0] unused_y_out;
  wire unused_valid_out;
  wire unused_token_out;
  wire unused_busy;
  wire unused_done;
  wire unused_bank_sel;
  wire [8*LANES-1:0] band_x;
  wire [8*LANES-1:0] band_y;
  wire bin_valid;
  wire bin_half;
  wire bin_token;

  ldb_cd_bulk #(
      .LANES(LANES)
  ) u_bulk (
      .clk           (clk),
      .rst_n         (rst_n),
      .cdb_x_in      (x_in),
      .cdb_y_in      (y_in),
      .cdb_valid_in  (valid_in),
      .cdb_token_in  (1'b0),
      .cdb_x_out     (unused_x_out),
      .cdb_y_out     (unused_y_out),
      .cdb_valid_out (unused_valid_out),
      .cdb_token_out (unused_token_out),
      .sh_cd_trim    (5'd0),
      .sh_cd_edge    (11'(2 * LANES)),
      .commit_now    (commit_now),
      .seq_swap      (1'b0),
      .cdc_start     (1'b0),
      .cdc_disp      (16'd0),
      .cdc_busy      (unused_busy),
      .cdc_done      (unused_done),
      .st_cd_bank_sel(unused_bank_sel),
      .cdb_band_x    (band_x),
      .cdb_band_y    (band_y),
      .cdb_bin_valid (bin_valid),
      .cdb_bin_half  (bin_half),
      .cdb_bin_token (bin_token)
  );

  // the top feeds the unit from the last stage of the reset tree, one clock after rst_n
  // held low with rst_n from the first clock, whatever the register starts at
  logic rst_delay_q;
  wire  unit_rst_n = rst_n && rst_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_delay_q <= 1'b0;
    else rst_delay_q <= 1'b1;
  end

  ldb_timing #(
      .LANES(LANES)
  ) dut (
      .clk                 (clk),
      .rst_n               ({3{unit_rst_n}}),
      .tr_band_x           (band_x),
      .tr_band_y           (band_y),
      .tr_bin_valid        (bin_valid),
      .tr_bin_half         (bin_half),
      .tr_bin_token        (bin_token),
      .commit_now          (commit_now),
      .tr_swap             (1'b0),
      .cdc_disp            (cdc_disp),
      .sh_sec_disp         (96'd0),
      .sh_sec_ctrl_bypass  (6'h3f),
      .regs_cd_secsum      (16'd0),
      .regs_bank_busy      (1'b0),
      .cfg_eff_tr_en       (tr_en),
      .cfg_tr_gain_kp_shift(kp),
      .cfg_tr_gain_ki_shift(ki),
      .cfg_tr_phase        (phase_wdata),
      .tr_phase_wr         (phase_wr),
      .tr_phase            (tr_phase),
      .tr_valid            (tr_valid),
      .st_tr_err           (tr_err)
  );

  integer cycle = 0;
  integer checks = 0;
  integer errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) $fatal(1, "%s: watchdog", name);
  end

  // ADC model: sample n is taken at (n + unwrapped phase) sample periods
  real phase_unwrapped;
  logic [15:0] phase_seen;
  integer sample_index = 0;

  function automatic real wrap_two(input real value);
    real wrapped;
    wrapped = value - 2.0 * $floor((value + 1.0) / 2.0);
    return wrapped;
  endfunction

  // true sampling delay at sample time t, the clock offset as a delay ramp
  function automatic real true_delay(input real t);
    return tau_milli / 1000.0 + drift_ppm * 1.0e-6 * t;
  endfunction

  function automatic logic [9:0] quantize(input real value);
    integer code;
    code = $rtoi($floor(value + 0.5));
    if (code > 511) code = 511;
    if (code < -511) code = -511;
    return code[9:0];
  endfunction

  task automatic sample (input real t, output logic [19:0] x, output logic [19:0] y);
    real tau;
    real acc_x_re, acc_x_im, acc_y_re, acc_y_im;
    integer first, last;
    tau = true_delay(t);
    acc_x_re = 0.0;
    acc_x_im = 0.0;
    acc_y_re = 0.0;
    acc_y_im = 0.0;
    first = $rtoi($ceil((t - tau - REACH) / 2.0));
    last = $rtoi($floor((t - tau + REACH) / 2.0));
    for (int m = first; m <= last; m++) begin
      real offset, position, frac, p_re, p_im;
      integer index;
      offset = t - 2.0 * m - tau;
      position = (offset + SPAN) * STEPS;
      index = $rtoi($floor(position));
      frac = position - index;
      p_re = pulse_re[index] + frac * (pulse_re[index+1] - pulse_re[index]);
      p_im = pulse_im[index] + frac * (pulse_im[index+1] - pulse_im[index]);
      acc_x_re += sym_x_re[m+100] * p_re - sym_x_im[m+100] * p_im;
      acc_x_im += sym_x_re[m+100] * p_im + sym_x_im[m+100] * p_re;
      acc_y_re += sym_y_re[m+100] * p_re - sym_y_im[m+100] * p_im;
      acc_y_im += sym_y_re[m+100] * p_im + sym_y_im[m+100] * p_re;
    end
    x = {quantize(AMPLITUDE * acc_x_im), quantize(AMPLITUDE * acc_x_re)};
    y = {quantize(AMPLITUDE * acc_y_im), quantize(AMPLITUDE * acc_y_re)};
  endtask

  // phase interpolator: every change of tr_phase is taken the short way round
  always @(negedge clk) begin
    logic signed [15:0] step;
    if (rst_n) begin
      step = tr_phase - phase_seen;
      phase_unwrapped += step / 65536.0;
      phase_seen = tr_phase;
    end
  end

  task automatic adc_word();
    logic [19:0] x, y;
    for (int l = 0; l < LANES; l++) begin
      sample (sample_index + l + phase_unwrapped, x, y);
      x_in[20*l+:20] = x;
      y_in[20*l+:20] = y;
    end
    sample_index += LANES;
  endtask

  // loop delay: odd valid words against tr_valid; a TR_PHASE write shows itself and cancels the
  // updates of the blocks whose error is out but whose phase step is not yet taken
  integer odd_clock[$];
  integer word_count = 0;
  integer delay_checks = 0;
  integer last_odd = 0;
  integer write_clock = -10;

  always @(posedge clk) begin
    if (rst_n && valid_in) begin
      if (word_count % 2 == 1) begin
        odd_clock.push_back(cycle);
        last_odd <= cycle;
      end
      word_count <= word_count + 1;
    end
    if (rst_n && kick_cycle >= 0 && cycle == kick_cycle + 2) begin
      if (tr_phase !== kick_phase || !tr_valid) begin
        errors++;
        $error("%s: TR_PHASE write in the clock of a loop update not shown", name);
      end
      checks++;
    end
    if (rst_n && phase_wr && tr_en) begin
      write_clock <= cycle;
      // The unit samples the write, which cancels the updates due in the three clocks after its
      // sample. An update due in the clock after the write is not cancelled and stays first.
      for (int k = odd_clock.size() - 1; k >= 0; k--)
        if (odd_clock[k] >= cycle - (LOOP_DELAY - 2) && odd_clock[k] <= cycle - (LOOP_DELAY - 4))
          odd_clock.delete(k);
    end
    if (rst_n && tr_valid && tr_en && cycle != write_clock + 2) begin
      integer expected;
      expected = odd_clock.pop_front();
      if (cycle - expected != LOOP_DELAY) begin
        errors++;
        $error("%s: tr_valid %0d clocks after the block, expected %0d", name, cycle - expected,
               LOOP_DELAY);
      end
      delay_checks++;
    end
  end

  initial begin
    integer state;
    integer block;
    real error_sum;
    real error_max;
    real error_early;
    real error_late;
    integer measured;

    if (!$value$plusargs("NAME=%s", name)) name = "tr_lock";
    if (!$value$plusargs("DISP=%d", disp_case)) disp_case = 0;
    if (!$value$plusargs("PHASE=%d", phase_start)) phase_start = 40000;
    if (!$value$plusargs("TAU=%d", tau_milli)) tau_milli = 300;
    if (!$value$plusargs("DRIFT=%d", drift_ppm)) drift_ppm = 0;
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("KP=%d", kp_shift)) kp_shift = 5;
    if (!$value$plusargs("KI=%d", ki_shift)) ki_shift = 12;
    if (!$value$plusargs("BLOCKS=%d", blocks)) blocks = 1000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 5;
    if (!$value$plusargs("OPEN=%d", open_loop)) open_loop = 0;
    if (!$value$plusargs("CORR=%d", corr_disp)) corr_disp = disp_case;
    if (!$value$plusargs("KICK=%d", kick)) kick = 0;

    $readmemh($sformatf("build/cases/cd/pulse_d%0d.hex", disp_case), pulse_hex);
    for (int i = 0; i < TABLE; i++) begin
      pulse_re[i] = $signed(pulse_hex[i][15:0]) / 16384.0;
      pulse_im[i] = $signed(pulse_hex[i][31:16]) / 16384.0;
    end
    state = seed;
    for (int m = 0; m < MAX_SYMBOLS; m++) begin
      state = $urandom(state);
      sym_x_re[m] = state[0] ? 0.7071 : -0.7071;
      sym_x_im[m] = state[1] ? 0.7071 : -0.7071;
      sym_y_re[m] = state[2] ? 0.7071 : -0.7071;
      sym_y_im[m] = state[3] ? 0.7071 : -0.7071;
    end

    // reset, dispersion in the bins and the starting phase
    phase_unwrapped = 0.0;
    phase_seen = 16'd0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cdc_disp = corr_disp[15:0];
    kp = kp_shift[4:0];
    ki = ki_shift[4:0];
    repeat (12) @(negedge clk);
    commit_now = 1'b1;
    phase_wdata = phase_start[15:0];
    phase_wr = 1'b1;
    @(negedge clk);
    commit_now = 1'b0;
    phase_wr   = 1'b0;
    @(negedge clk);
    if (tr_phase !== phase_start[15:0]) begin
      errors++;
      $error("%s: TR_PHASE write not shown", name);
    end
    checks++;
    // the write shows with its own tr_valid in this clock
    @(negedge clk);
    tr_en = (open_loop == 0);

    // stream words, the gaps in clock time
    state = seed * 3 + 1;
    error_sum = 0.0;
    error_max = 0.0;
    error_early = 0.0;
    error_late = 0.0;
    measured = 0;
    for (block = 0; block < blocks; block++) begin
      for (int half = 0; half < 2; half++) begin
        while (gap_percent > 0 && ($urandom(
            state
        ) % 100) < gap_percent) begin
          state = $urandom(state);
          valid_in = 1'b0;
          @(negedge clk);
        end
        state = $urandom(state);
        adc_word();
        valid_in = 1'b1;
        phase_wr = (cycle == kick_cycle);
        phase_wdata = kick_phase;
        @(negedge clk);
        valid_in = 1'b0;
        phase_wr = 1'b0;
      end
      // phase step in the clock of a loop update: the write wins
      if (kick != 0 && block == blocks / 2) begin
        kick_cycle = last_odd + LOOP_DELAY - 2;
        kick_phase = tr_phase + 16'h6000;
      end
      if (block % 50 == 0)
        $display(
            "%s: block %0d phase %0.4f error %0.4f sample TR_ERR %0d",
            name,
            block,
            phase_unwrapped,
            wrap_two(
                phase_unwrapped - true_delay(sample_index)
            ),
            $signed(
                tr_err
            )
        );
      if (block >= blocks - 200) begin
        real e;
        e = wrap_two(phase_unwrapped - true_delay(sample_index));
        error_sum += e;
        if (block < blocks - 100) error_early += e;
        else error_late += e;
        if ((e < 0 ? -e : e) > error_max) error_max = (e < 0 ? -e : e);
        measured++;
      end
    end

    // locked at the symbol centre
    if (!((error_sum / measured) < 0.03 && (error_sum / measured) > -0.03 && error_max < 0.1)) begin
      errors++;
      $error("%s: not locked, mean error %0.4f max %0.4f sample", name, error_sum / measured,
             error_max);
    end
    checks++;
    $display("%s: mean error %0.4f max %0.4f sample over %0d blocks", name, error_sum / measured,
             error_max, measured);

    // integrator settled on the drift
    // The phase and integrator accumulators leave no steady-state error on a delay ramp once I
    // holds the drift per block, so the lock bounds above apply unchanged. An integrator still
    // short of the drift shows as a ramp of the error, limited here to 0.02 sample per 100 blocks,
    // an eighth of the 50 ppm ramp at L = 16.
    if (drift_ppm != 0) begin
      real creep;
      creep = (error_late - error_early) / 100.0;
      if (creep > 0.02 || creep < -0.02) begin
        errors++;
        $error("%s: error moves %0.4f sample per 100 blocks, integrator not settled", name, creep);
      end
      checks++;
      $display("%s: drift %0d ppm, error moved %0.4f sample per 100 blocks", name, drift_ppm,
               creep);
    end
    if (delay_checks == 0) begin
      errors++;
      $error("%s: no loop update seen", name);
    end
    checks += delay_checks;

    if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule

module tb_timing;
  tb_timing_body #(
      .LANES(16),
      .LOOP_DELAY(24)
  ) body ();
endmodule

module tb_timing_l64;
  tb_timing_body #(
      .LANES(64),
      .LOOP_DELAY(30)
  ) body ();
endmodule
