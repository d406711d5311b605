`timescale 1ns / 1ps

module tb_cpr_body #(
    parameter integer LANES = 16,
    parameter integer UPD = 4,
    parameter string NAME = "cpr",
    parameter string STIM = "build/cases/cpr/stim_l16.hex",
    parameter string EXPECT = "build/cases/cpr/expect_l16.hex"
) ();

  localparam integer SYMS = LANES / 2;
  localparam integer BUS_W = 24 * SYMS;
  localparam integer ROT_BUS_W = 26 * UPD;
  localparam integer ERR_W = 24 * UPD;
  localparam integer STIM_W = 2 * BUS_W + ROT_BUS_W + 10 + 16;
  localparam integer SLIPS_AT = 2 * BUS_W + 2 * ERR_W + 1 + 32 + 32;
  localparam integer EXPECT_W = SLIPS_AT + 18 + 1;
  localparam integer MAX_CLOCKS = 8000;
  localparam integer MAX_WORDS = 2000;
  localparam integer ERR_DELAY = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [STIM_W-1:0] stim[0:MAX_CLOCKS];
  logic [EXPECT_W-1:0] expect_mem[0:MAX_WORDS];
  logic [STIM_W-1:0] line;

  logic [BUS_W-1:0] x_in, y_in;
  logic [ROT_BUS_W-1:0] rot_in;
  logic valid_in, token_in, cpr_en, commit_now;
  logic [1:0] sh_format;
  logic [2:0] sh_win;
  logic [15:0] slip_thresh;

  wire [BUS_W-1:0] x_out, y_out;
  wire valid_out, token_out, err_valid;
  wire [ERR_W-1:0] err_x, err_y;
  wire [15:0] phase_x, phase_y;
  wire [8:0] slip_x, slip_y;
  string name = NAME;
  string stim_file = STIM;
  string expect_file = EXPECT;

  integer cycle = 0;
  integer base = 0;
  integer clocks = 0;
  integer words = 0;
  integer out_count = 0;
  integer err_count = 0;
  integer err_seen = 0;
  integer err_total = 0;
  integer checks = 0;
  integer errors = 0;
  integer err_clock[0:MAX_WORDS];

  always #1 clk = ~clk;

  ldb_cpr #(
      .LANES    (LANES),
      .UPD      (UPD),
      .ROT_W    (13),
      .ROT_SHIFT(11)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit_now    (commit_now),
      .sh_cpr_win    (sh_win),
      .sh_format     (sh_format),
      .cfg_eff_cpr_en(cpr_en),
      .cpr_x_in      (x_in),
      .cpr_y_in      (y_in),
      .cpr_rot_in    (rot_in),
      .cpr_valid_in  (valid_in),
      .cpr_token_in  (token_in),
      .cpr_x_out     (x_out),
      .cpr_y_out     (y_out),
      .cpr_valid_out (valid_out),
      .cpr_token_out (token_out),
      .cpr_err_x     (err_x),
      .cpr_err_y     (err_y),
      .cpr_err_valid (err_valid),
      .st_cpr_phase_x(phase_x),
      .st_cpr_phase_y(phase_y),
      .cfg_cpr_slip  (slip_thresh),
      .inc_slip_x    (slip_x),
      .inc_slip_y    (slip_y)
  );

  bind ldb_cpr ldb_cpr_chk #(
      .GROUPS(LANES / 16)
  ) u_cpr_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpr_valid_out(cpr_valid_out),
      .cpr_token_out(cpr_token_out),
      .cpr_err_valid(cpr_err_valid),
      .inc_slip_x   (inc_slip_x),
      .inc_slip_y   (inc_slip_y)
  );

  // watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CLOCKS + 100) $fatal(1, "%s: watchdog", name);
  end

  task automatic fail(input string what);
    errors++;
    $error("%s: %s", name, what);
  endtask

  // output words against the model
  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      logic [EXPECT_W-1:0] e;
      if (out_count >= words) fail($sformatf("output word %0d not expected", out_count));
      else begin
        e = expect_mem[1+out_count];
        if (x_out !== e[0+:BUS_W])
          fail($sformatf("word %0d X got %h expected %h", out_count, x_out, e[0+:BUS_W]));
        if (y_out !== e[BUS_W+:BUS_W])
          fail($sformatf("word %0d Y got %h expected %h", out_count, y_out, e[BUS_W+:BUS_W]));
        if (token_out !== e[2*BUS_W+2*ERR_W]) fail($sformatf("word %0d token", out_count));
        if (phase_x !== e[2*BUS_W+2*ERR_W+1+:16] || phase_y !== e[2*BUS_W+2*ERR_W+17+:16])
          fail($sformatf(
               "word %0d phase readback %h %h expected %h %h",
               out_count,
               phase_x,
               phase_y,
               e[2*BUS_W+2*ERR_W+1+:16],
               e[2*BUS_W+2*ERR_W+17+:16]
               ));
        if (slip_x !== e[SLIPS_AT+:9] || slip_y !== e[SLIPS_AT+9+:9])
          fail($sformatf(
               "word %0d slips %0d %0d expected %0d %0d",
               out_count,
               slip_x,
               slip_y,
               e[SLIPS_AT+:9],
               e[SLIPS_AT+9+:9]
               ));
        if (cycle - base !== e[2*BUS_W+2*ERR_W+33+:32])
          fail($sformatf(
               "word %0d left in clock %0d, expected %0d",
               out_count,
               cycle - base,
               e[2*BUS_W+2*ERR_W+33+:32]
               ));
        err_clock[out_count] = cycle + ERR_DELAY;
        checks += 6;
      end
      out_count++;
    end
    if (rst_n && !valid_out && token_out) fail("token without a valid word");
    if (rst_n && !valid_out && (slip_x !== 9'd0 || slip_y !== 9'd0))
      fail("slip increment without a valid word");
  end

  // decision-directed errors against the model, skipping those of words cut off by the reset
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      logic [EXPECT_W-1:0] e;
      while (err_count < out_count && !expect_mem[1+err_count][EXPECT_W-1]) err_count++;
      if (err_count >= out_count) fail("error word before its output word");
      else begin
        e = expect_mem[1+err_count];
        if (err_x !== e[2*BUS_W+:ERR_W])
          fail($sformatf("word %0d X error got %h expected %h", err_count, err_x, e[2*BUS_W+:ERR_W]
               ));
        if (err_y !== e[2*BUS_W+ERR_W+:ERR_W])
          fail($sformatf(
               "word %0d Y error got %h expected %h", err_count, err_y, e[2*BUS_W+ERR_W+:ERR_W]));
        if (cycle != err_clock[err_count])
          fail($sformatf(
               "word %0d error in clock %0d, expected %0d", err_count, cycle, err_clock[err_count]
               ));
        checks += 3;
      end
      err_count++;
      err_seen++;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if ($value$plusargs("CASE=%s", name)) begin
      stim_file = {"build/cases/cpr/stim_", name, ".hex"};
      expect_file = {"build/cases/cpr/expect_", name, ".hex"};
    end
    $readmemh(stim_file, stim);
    $readmemh(expect_file, expect_mem);
    clocks = stim[0];
    words  = expect_mem[0];
    for (int n = 0; n < words; n++) err_total += expect_mem[1+n][EXPECT_W-1];
    if (clocks < 10 || clocks > MAX_CLOCKS || words < 10 || words > MAX_WORDS)
      $fatal(1, "%s: bad case files %s %s", name, stim_file, expect_file);

    // reset by an edge, then one stimulus line per clock
    #0.1 rst_n = 1'b0;
    valid_in = 1'b0;
    commit_now = 1'b0;
    token_in = 1'b0;
    cpr_en = 1'b1;
    sh_format = 2'd0;
    sh_win = 3'd7;
    slip_thresh = 16'h1C00;
    x_in = '0;
    y_in = '0;
    rot_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < clocks; c++) begin
      @(negedge clk);
      if (c == 0) base = cycle;
      line = stim[1+c];
      x_in = line[0+:BUS_W];
      y_in = line[BUS_W+:BUS_W];
      rot_in = line[2*BUS_W+:ROT_BUS_W];
      valid_in = line[2*BUS_W+ROT_BUS_W];
      token_in = line[2*BUS_W+ROT_BUS_W+1];
      cpr_en = line[2*BUS_W+ROT_BUS_W+2];
      sh_format = line[2*BUS_W+ROT_BUS_W+3+:2];
      sh_win = line[2*BUS_W+ROT_BUS_W+5+:3];
      commit_now = line[2*BUS_W+ROT_BUS_W+8];
      rst_n = line[2*BUS_W+ROT_BUS_W+9];
      slip_thresh = line[2*BUS_W+ROT_BUS_W+10+:16];
    end
    @(negedge clk);
    valid_in = 1'b0;
    repeat (40) @(negedge clk);

    if (out_count != words) fail($sformatf("%0d output words, expected %0d", out_count, words));
    if (err_seen != err_total)
      fail($sformatf("%0d error words, expected %0d", err_seen, err_total));
    checks += 2;
    if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule

module tb_cpr;
  tb_cpr_body #(
      .LANES(16),
      .UPD(4),
      .NAME("cpr"),
      .STIM("build/cases/cpr/stim_l16.hex"),
      .EXPECT("build/cases/cpr/expect_l16.hex")
  ) body ();
endmodule

module tb_cpr_l64;
  tb_cpr_body #(
      .LANES(64),
      .UPD(16),
      .NAME("cpr_l64"),
      .STIM("build/cases/cpr/stim_l64.hex"),
      .EXPECT("build/cases/cpr/expect_l64.hex")
  ) body ();
endmodule

module tb_cpr_l32;
  tb_cpr_body #(
      .LANES(32),
      .UPD(8),
      .NAME("cpr_l32"),
      .STIM("build/cases/cpr/stim_l32.hex"),
      .EXPECT("build/cases/cpr/expect_l32.hex")
  ) body ();
endmodule

module tb_cpr_l128;
  tb_cpr_body #(
      .LANES(128),
      .UPD(16),
      .NAME("cpr_l128"),
      .STIM("build/cases/cpr/stim_l128.hex"),
      .EXPECT("build/cases/cpr/expect_l128.hex")
  ) body ();
endmodule

module tb_cpr_case;
  tb_cpr_body #(
      .LANES(64),
      .UPD(16),
      .NAME("cpr_case"),
      .STIM("build/cases/cpr/stim_l64.hex"),
      .EXPECT("build/cases/cpr/expect_l64.hex")
  ) body ();
endmodule

module tb_cpr_case_l16;
  tb_cpr_body #(
      .LANES(16),
      .UPD(4),
      .NAME("cpr_case_l16"),
      .STIM("build/cases/cpr/stim_l16.hex"),
      .EXPECT("build/cases/cpr/expect_l16.hex")
  ) body ();
endmodule
