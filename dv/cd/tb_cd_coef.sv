module tb_cd_coef_body #(
    parameter integer LANES = 16,
    parameter string  NAME  = "cd_coef",
    parameter string  CASES = "build/cases/cd/coef_l16.hex"
) ();

  localparam integer G = (LANES <= 64) ? 4 : LANES / 16;
  localparam integer M = 2 * LANES / G + 1;
  localparam integer BANK = 2 * LANES + 1;
  localparam integer DONE_CLOCK = G + M + 4;
  localparam integer MAX_CASES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cdc_start = 1'b0;
  logic [15:0] cdc_disp = 16'd0;
  wire cdc_busy;
  wire cdc_done;
  wire cdc_wr_en;
  wire [5:0] cdc_wr_step;
  wire [24*G-1:0] cdc_wr_data;

  logic [31:0] cases[0:MAX_CASES*(BANK+1)];
  logic [23:0] got[0:BANK-1];
  logic written[0:BANK-1];
  integer checks = 0;
  integer errors = 0;
  integer cycle = 0;
  integer done_count = 0;

  always #1 clk = ~clk;

  ldb_cd_coef #(
      .LANES(LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cdc_start  (cdc_start),
      .cdc_disp   (cdc_disp),
      .cdc_busy   (cdc_busy),
      .cdc_done   (cdc_done),
      .cdc_wr_en  (cdc_wr_en),
      .cdc_wr_step(cdc_wr_step),
      .cdc_wr_data(cdc_wr_data)
  );

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) $fatal(1, "%s: watchdog", NAME);
  end

  // bank capture
  always @(posedge clk) begin
    if (cdc_done) done_count <= done_count + 1;
    if (cdc_wr_en) begin
      for (int g = 0; g < G; g++) begin
        int k;
        k = cdc_wr_step * G + g;
        if (k < BANK) begin
          got[k] <= cdc_wr_data[24*g+:24];
          written[k] <= 1'b1;
        end
      end
    end
  end

  task automatic clear_capture();
    for (int k = 0; k < BANK; k++) written[k] = 1'b0;
  endtask

  task automatic start(input logic [15:0] disp);
    @(negedge clk);
    cdc_start = 1'b1;
    cdc_disp  = disp;
    @(negedge clk);
    cdc_start = 1'b0;
  endtask

  // waits for done and checks that it comes exactly DONE_CLOCK clocks after the start clock
  task automatic wait_done();
    int clocks;
    clocks = 1;
    while (!cdc_done) begin
      if (clocks < DONE_CLOCK && !cdc_busy) begin
        errors++;
        $error("%s: busy low in clock %0d", NAME, clocks);
      end
      @(negedge clk);
      clocks++;
      if (clocks > DONE_CLOCK + 2) $fatal(1, "%s: no done", NAME);
    end
    if (clocks != DONE_CLOCK) begin
      errors++;
      $error("%s: done in clock %0d, expected %0d", NAME, clocks, DONE_CLOCK);
    end
    if (cdc_busy) begin
      errors++;
      $error("%s: busy with done", NAME);
    end
    checks++;
  endtask

  task automatic compare(input int index);
    int base;
    base = 1 + index * (BANK + 1);
    for (int k = 0; k < BANK; k++) begin
      if (!written[k]) begin
        errors++;
        $error("%s: case %0d bin %0d not written", NAME, index, k);
      end else if (got[k] !== cases[base+1+k][23:0]) begin
        errors++;
        $error("%s: case %0d disp %0d bin %0d got %h expected %h", NAME, index,
               $signed(cases[base][15:0]), k, got[k], cases[base+1+k][23:0]);
      end
      checks++;
    end
  endtask

  initial begin
    int count;
    int done_before;
    $readmemh(CASES, cases);
    count = cases[0];
    if (count < 2 || count > MAX_CASES) $fatal(1, "%s: bad case file %s", NAME, CASES);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (cdc_busy || cdc_done) begin
      errors++;
      $error("%s: busy or done after reset", NAME);
    end

    // every case once
    for (int i = 0; i < count; i++) begin
      clear_capture();
      start(cases[1+i*(BANK+1)][15:0]);
      wait_done();
      @(negedge clk);
      compare(i);
      repeat (i % 3) @(negedge clk);
    end

    // restart in every clock of a run with the dispersion of another case
    for (int r = 1; r < DONE_CLOCK; r++) begin
      int first;
      int second;
      first  = r % count;
      second = (r * 5 + 1) % count;
      clear_capture();
      done_before = done_count;
      start(cases[1+first*(BANK+1)][15:0]);
      repeat (r - 1) @(negedge clk);
      clear_capture();
      cdc_start = 1'b1;
      cdc_disp  = cases[1+second*(BANK+1)][15:0];
      @(negedge clk);
      cdc_start = 1'b0;
      wait_done();
      @(negedge clk);
      if (done_count != done_before + 1) begin
        errors++;
        $error("%s: %0d done pulses for a restarted run", NAME, done_count - done_before);
      end
      checks++;
      compare(second);
    end

    if (errors != 0) $fatal(1, "%s: %0d errors", NAME, errors);
    $display("PASS %s checks=%0d", NAME, checks);
    $finish;
  end

endmodule

module tb_cd_coef;
  tb_cd_coef_body #(
      .LANES(16),
      .NAME ("cd_coef"),
      .CASES("build/cases/cd/coef_l16.hex")
  ) body ();
endmodule

module tb_cd_coef_l64;
  tb_cd_coef_body #(
      .LANES(64),
      .NAME ("cd_coef_l64"),
      .CASES("build/cases/cd/coef_l64.hex")
  ) body ();
endmodule

module tb_cd_coef_l256;
  tb_cd_coef_body #(
      .LANES(256),
      .NAME ("cd_coef_l256"),
      .CASES("build/cases/cd/coef_l256.hex")
  ) body ();
endmodule
