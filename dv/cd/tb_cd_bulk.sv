module tb_cd_bulk_body #(
    parameter integer LANES = 16,
    parameter string NAME = "cd_bulk",
    parameter string STEM = "build/cases/cd/bulk_l16",
    parameter integer GAP_PERCENT = 40,
    parameter integer LATENCY = 31
) ();

  localparam integer WORD_W = 20 * LANES;
  localparam integer MAX_WORDS = 1024;
  localparam integer MAX_SEGMENTS = 16;
  localparam integer CTRL_FIELDS = 8;
  localparam integer PRE_START = 25;
  localparam integer RESTART_DELAY = 5;
  localparam integer LOSS_MAX = LATENCY + 2;
  localparam integer HOLD_IDLE = LATENCY;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [31:0] ctrl[0:2+MAX_SEGMENTS*CTRL_FIELDS-1];
  logic [19:0] stim[0:MAX_WORDS*2*LANES-1];
  logic [31:0] ref_out[0:MAX_WORDS*2*LANES-1];
  logic [31:0] float_out[0:MAX_WORDS*2*LANES-1];
  logic [WORD_W-1:0] out_x[0:1][0:MAX_WORDS-1];
  logic [WORD_W-1:0] out_y[0:1][0:MAX_WORDS-1];
  logic token_seen[0:1][0:MAX_WORDS-1];
  logic present[0:1][0:MAX_WORDS-1];
  logic unit_rst_n[0:1];
  integer reset_word[0:1];
  integer out_count[0:1];
  integer in_count[0:1];
  integer in_clock[0:1][0:MAX_WORDS-1];
  integer out_clock[0:1][0:MAX_WORDS-1];
  integer segments;
  integer words;
  integer checks = 0;
  integer errors = 0;
  integer cycle = 0;
  integer run_done[0:1];
  integer waited[0:1];

  // segment fields
  function automatic integer seg_start(input integer s);
    return ctrl[2+s*CTRL_FIELDS];
  endfunction
  function automatic integer seg_kind(input integer s);
    return ctrl[3+s*CTRL_FIELDS];
  endfunction
  function automatic logic [15:0] seg_disp(input integer s);
    return ctrl[4+s*CTRL_FIELDS][15:0];
  endfunction
  function automatic logic [15:0] seg_first(input integer s);
    return ctrl[5+s*CTRL_FIELDS][15:0];
  endfunction
  function automatic logic [4:0] seg_trim(input integer s);
    return ctrl[6+s*CTRL_FIELDS][4:0];
  endfunction
  function automatic logic [10:0] seg_edge(input integer s);
    return ctrl[7+s*CTRL_FIELDS][10:0];
  endfunction
  function automatic real seg_bound(input integer s);
    return ctrl[8+s*CTRL_FIELDS] / 1000.0;
  endfunction
  function automatic real seg_round_bound(input integer s);
    return ctrl[9+s*CTRL_FIELDS] / 1000.0;
  endfunction

  // two units on the same stream, the second with random gaps
  logic [WORD_W-1:0] x_in[0:1];
  logic [WORD_W-1:0] y_in[0:1];
  logic valid_in[0:1];
  logic token_in[0:1];
  logic [4:0] trim_sh[0:1];
  logic [10:0] edge_sh[0:1];
  logic start[0:1];
  logic [15:0] disp[0:1];
  logic now[0:1];
  wire [WORD_W-1:0] x_out[0:1];
  wire [WORD_W-1:0] y_out[0:1];
  wire valid_out[0:1];
  wire token_out[0:1];
  wire busy[0:1];
  wire done[0:1];
  wire bank_sel[0:1];

  genvar u;
  generate
    for (u = 0; u < 2; u++) begin : gen_unit
      wire [8*LANES-1:0] band_x;
      wire [8*LANES-1:0] band_y;
      wire band_valid;
      wire band_half;
      wire band_token;

      ldb_cd_bulk #(
          .LANES(LANES)
      ) dut (
          .clk           (clk),
          .rst_n         (rst_n && unit_rst_n[u]),
          .cdb_x_in      (x_in[u]),
          .cdb_y_in      (y_in[u]),
          .cdb_valid_in  (valid_in[u]),
          .cdb_token_in  (token_in[u]),
          .cdb_x_out     (x_out[u]),
          .cdb_y_out     (y_out[u]),
          .cdb_valid_out (valid_out[u]),
          .cdb_token_out (token_out[u]),
          .sh_cd_trim    (trim_sh[u]),
          .sh_cd_edge    (edge_sh[u]),
          .commit_now    (now[u]),
          .seq_swap      (1'b0),
          .cdc_start     (start[u]),
          .cdc_disp      (disp[u]),
          .cdc_busy      (busy[u]),
          .cdc_done      (done[u]),
          .st_cd_bank_sel(bank_sel[u]),
          .cdb_band_x    (band_x),
          .cdb_band_y    (band_y),
          .cdb_bin_valid (band_valid),
          .cdb_bin_half  (band_half),
          .cdb_bin_token (band_token)
      );

      // a reset drops the words in flight, and the next word out is the first word after it
      always @(posedge clk) begin
        if (!unit_rst_n[u]) begin
          in_count[u]  <= reset_word[u];
          out_count[u] <= reset_word[u];
        end else begin
          if (rst_n && valid_in[u]) begin
            in_clock[u][in_count[u]] <= cycle;
            in_count[u] <= in_count[u] + 1;
          end
          if (rst_n && valid_out[u]) begin
            present[u][out_count[u]] <= 1'b1;
            out_clock[u][out_count[u]] <= cycle;
            out_x[u][out_count[u]] <= x_out[u];
            out_y[u][out_count[u]] <= y_out[u];
            token_seen[u][out_count[u]] <= token_out[u];
            out_count[u] <= out_count[u] + 1;
          end
        end
      end
    end
  endgenerate

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) $fatal(1, "%s: watchdog", NAME);
  end

  function automatic logic [WORD_W-1:0] stim_word(input integer w, input integer pol);
    logic [WORD_W-1:0] word;
    for (int l = 0; l < LANES; l++) word[20*l+:20] = stim[(w*2+pol)*LANES+l];
    return word;
  endfunction

  // generator start, and a restart with the final value RESTART_DELAY clocks later
  logic gen_pending[0:1];

  task automatic gen_start(input integer unit, input integer s);
    gen_pending[unit] = 1'b1;
    start[unit] = 1'b1;
    disp[unit] = (seg_kind(s) == 3) ? seg_first(s) : seg_disp(s);
    fork
      begin
        @(negedge clk);
        start[unit] = 1'b0;
        if (seg_kind(s) == 3) begin
          repeat (RESTART_DELAY - 1) @(negedge clk);
          start[unit] = 1'b1;
          disp[unit]  = seg_disp(s);
          @(negedge clk);
          start[unit] = 1'b0;
        end
        gen_pending[unit] = 1'b0;
      end
    join_none
  endtask

  task automatic idle_clock(input integer unit);
    valid_in[unit] = 1'b0;
    token_in[unit] = 1'b0;
    @(negedge clk);
  endtask

  // drives one unit: words in order, the generator ahead of each commit, the token on the first word
  task automatic drive(input integer unit, input integer gap_percent, input integer seed);
    integer state;
    integer next_seg;
    logic hold_stall;
    state = seed;
    hold_stall = 1'b0;
    next_seg = 1;
    waited[unit] = 0;
    for (int w = 0; w < words; w++) begin
      // the previous token must have left the unit before the inactive bank is written
      if (next_seg < segments && w == seg_start(next_seg) - PRE_START) begin
        while (next_seg > 1 && out_count[unit] <= seg_start(
            next_seg - 1
        )) begin
          waited[unit]++;
          idle_clock(unit);
        end
        if (seg_kind(next_seg) != 2 && seg_kind(next_seg) != 5) gen_start(unit, next_seg);
      end

      while (gap_percent > 0 && ($urandom(
          state
      ) % 100) < gap_percent) begin
        state = $urandom(state);
        idle_clock(unit);
      end
      state = $urandom(state);

      // commit token on the first word of a segment, once the bank is ready
      if (next_seg < segments && w == seg_start(next_seg)) begin
        while (busy[unit] || gen_pending[unit]) begin
          waited[unit]++;
          idle_clock(unit);
        end
        trim_sh[unit] = seg_trim(next_seg);
        edge_sh[unit] = seg_edge(next_seg);
        if (seg_kind(next_seg) == 5) begin
          // reset with words in flight
          reset_word[unit] = w;
          unit_rst_n[unit] = 1'b0;
          repeat (3) idle_clock(unit);
          unit_rst_n[unit] = 1'b1;
          token_in[unit]   = 1'b0;
        end else if (seg_kind(next_seg) == 4) begin
          // input stall: every earlier word has left before commit_now
          while (out_count[unit] < w) idle_clock(unit);
          now[unit] = 1'b1;
          idle_clock(unit);
          now[unit] = 1'b0;
          token_in[unit] = 1'b0;
        end else if (seg_kind(next_seg) == 6) begin
          hold_stall = 1'b1;
          token_in[unit] = 1'b1;
        end else begin
          token_in[unit] = 1'b1;
        end
        next_seg++;
      end else begin
        token_in[unit] = 1'b0;
      end

      x_in[unit] = stim_word(w, 0);
      y_in[unit] = stim_word(w, 1);
      valid_in[unit] = 1'b1;
      @(negedge clk);

      // token word held in the FFT over a stall that commit_now ends
      if (hold_stall) begin
        while (out_count[unit] < w) idle_clock(unit);
        repeat (HOLD_IDLE) idle_clock(unit);
        now[unit] = 1'b1;
        idle_clock(unit);
        now[unit] = 1'b0;

        // The shadow may change once commit_now has ended the commit. A token that survived the
        // stall would load these values into the segment.
        trim_sh[unit] = seg_trim(0);
        edge_sh[unit] = seg_edge(0);
        hold_stall = 1'b0;
      end
    end
    valid_in[unit] = 1'b0;
    token_in[unit] = 1'b0;
    run_done[unit] = 1;
  endtask

  // error power of one segment against a reference: 0 linear convolution, 1 float overlap-save
  task automatic check_segment(input integer s, input integer kind);
    real error;
    real power;
    real bound;
    integer first;
    integer last;
    first = seg_start(s);
    last  = (s + 1 < segments) ? seg_start(s + 1) : words;
    error = 0.0;
    power = 0.0;
    for (int w = first; w < last; w++) begin
      if (!present[0][w]) begin
        first++;
        continue;
      end
      for (int pol = 0; pol < 2; pol++) begin
        for (int l = 0; l < LANES; l++) begin
          logic [19:0] sample;
          logic [31:0] expected;
          real got_re, got_im, ref_re, ref_im;
          sample   = (pol == 0) ? out_x[0][w][20*l+:20] : out_y[0][w][20*l+:20];
          expected = (kind == 0) ? ref_out[(w*2+pol)*LANES+l] : float_out[(w*2+pol)*LANES+l];
          got_re   = $signed(sample[9:0]);
          got_im   = $signed(sample[19:10]);
          ref_re   = $signed(expected[15:0]) / 32.0;
          ref_im   = $signed(expected[31:16]) / 32.0;
          error += (got_re - ref_re) ** 2 + (got_im - ref_im) ** 2;
          power += ref_re ** 2 + ref_im ** 2;
        end
      end
    end
    error = error / (2.0 * (last - first) * LANES);
    power = power / (2.0 * (last - first) * LANES);
    bound = (kind == 0) ? seg_bound(s) : seg_round_bound(s);
    $display(
        "%s: segment %0d words %0d..%0d against %s: error %0.3f LSB^2 bound %0.3f SNR %0.1f dB",
        NAME, s, first, last - 1, (kind == 0) ? "convolution" : "float", error, bound,
        10.0 * $log10(power / error));
    if (!(error <= bound)) begin
      errors++;
      $error("%s: segment %0d error %0.3f above bound %0.3f", NAME, s, error, bound);
    end
    checks++;
  endtask

  initial begin
    for (int unit = 0; unit < 2; unit++) begin
      valid_in[unit] = 1'b0;
      token_in[unit] = 1'b0;
      start[unit] = 1'b0;
      disp[unit] = 16'd0;
      trim_sh[unit] = 5'd0;
      edge_sh[unit] = 11'd0;
      out_count[unit] = 0;
      in_count[unit] = 0;
      run_done[unit] = 0;
      gen_pending[unit] = 1'b0;
      now[unit] = 1'b0;
      unit_rst_n[unit] = 1'b1;
      reset_word[unit] = 0;
      for (int w = 0; w < MAX_WORDS; w++) present[unit][w] = 1'b0;
    end
    $readmemh({STEM, "_ctrl.hex"}, ctrl);
    $readmemh({STEM, "_in.hex"}, stim);
    $readmemh({STEM, "_ref.hex"}, ref_out);
    $readmemh({STEM, "_float.hex"}, float_out);
    segments = ctrl[0];
    words = ctrl[1];
    if (segments < 1 || segments > MAX_SEGMENTS || words > MAX_WORDS)
      $fatal(1, "%s: bad case files", NAME);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive(0, 0, 1);
      drive(1, GAP_PERCENT, 7);
    join
    repeat (200) @(negedge clk);

    // gap-free run needs no waits, and both runs give every word except a tail lost to the reset
    if (waited[0] != 0) begin
      errors++;
      $error("%s: gap-free run waited %0d clocks", NAME, waited[0]);
    end
    for (int unit = 0; unit < 2; unit++) begin
      integer lost;
      lost = 0;
      if (out_count[unit] != words) begin
        errors++;
        $error("%s: unit %0d ended at word %0d of %0d", NAME, unit, out_count[unit], words);
      end
      for (int w = 0; w < words; w++) begin
        if (!present[unit][w]) begin
          lost++;
          if (w >= reset_word[unit] || w < reset_word[unit] - LOSS_MAX || present[unit][w+1] && w + 1 < reset_word[unit]) begin
            errors++;
            $error("%s: unit %0d lost word %0d, reset at word %0d", NAME, unit, w,
                   reset_word[unit]);
          end
        end
        checks++;
      end
      if (reset_word[unit] > 0 && unit == 0 && lost == 0) begin
        errors++;
        $error("%s: the reset found no word in flight", NAME);
      end
    end

    // output word 2b leaves a fixed number of clocks after input word 2b + 1, word 2b + 1 one clock later
    for (int unit = 0; unit < 2; unit++) begin
      for (int w = 0; w + 1 < words; w += 2) begin
        if (present[unit][w] && present[unit][w+1]) begin
          if (out_clock[unit][w] - in_clock[unit][w+1] != LATENCY || out_clock[unit][w+1] != out_clock[unit][w] + 1) begin
            errors++;
            $error("%s: unit %0d words %0d and %0d leave %0d and %0d clocks after word %0d", NAME,
                   unit, w, w + 1, out_clock[unit][w] - in_clock[unit][w+1],
                   out_clock[unit][w+1] - in_clock[unit][w+1], w + 1);
          end
          checks++;
        end
      end
    end

    // gaps are transparent, word for word
    for (int w = 0; w < words; w++) begin
      if (present[0][w] && present[1][w]) begin
        if (out_x[1][w] !== out_x[0][w] || out_y[1][w] !== out_y[0][w] || token_seen[1][w] !== token_seen[0][w]) begin
          errors++;
          $error("%s: word %0d differs between the gap-free and the gapped run", NAME, w);
        end
        checks++;
      end
    end

    // tokens on the first word of every committed segment
    for (int w = 0; w < words; w++) begin
      logic expected;
      expected = 1'b0;
      for (int s = 1; s < segments; s++) if (seg_start(s) == w && seg_kind(s) < 4) expected = 1'b1;
      if (present[0][w] && token_seen[0][w] !== expected) begin
        errors++;
        $error("%s: token on output word %0d is %b", NAME, w, token_seen[0][w]);
      end
      checks++;
    end

    for (int s = 0; s < segments; s++) begin
      check_segment(s, 0);
      check_segment(s, 1);
    end

    if (errors != 0) $fatal(1, "%s: %0d errors", NAME, errors);
    $display("PASS %s checks=%0d", NAME, checks);
    $finish;
  end

endmodule

module tb_cd_bulk;
  tb_cd_bulk_body #(
      .LANES(16),
      .NAME ("cd_bulk"),
      .STEM ("build/cases/cd/bulk_l16")
  ) body ();
endmodule
