module tb_scanm;

  import ldb_tb_pkg::*;
  import tb_acq_pkg::*;

  parameter int LANES = 16;
  parameter int SCANS = 6;

  localparam int BAND_W = 8 * LANES;
  localparam int SLOTS = LANES / 8;

  localparam real HALF_PERIOD = 1.0416;

  `include "ldb_tb_unit.svh"

  logic [BAND_W-1:0] band_x;
  logic [BAND_W-1:0] band_y;
  logic bin_valid;
  logic bin_half;
  logic start;
  logic abort;
  logic [3:0] log2_blocks;
  logic [15:0] coarse;
  logic [15:0] fine;
  wire busy;
  wire done;
  wire [15:0] estimate;
  wire [31:0] cost;

  string name;
  int gap_percent;
  bit fine_wide;
  bit late_requests;
  int link;
  int amplitude;
  longint cycle;
  int dones;

  // the top feeds the unit from the last stage of the reset tree, one clock after rst_n
  // held low with rst_n from the first clock, whatever the register starts at
  logic rst_delay_q;
  wire  unit_rst_n = rst_n && rst_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_delay_q <= 1'b0;
    else rst_delay_q <= 1'b1;
  end

  ldb_cd_scan #(
      .LANES(LANES)
  ) dut (
      .clk                      (clk),
      .rst_n                    ({2{unit_rst_n}}),
      .scan_band_x              (band_x),
      .scan_band_y              (band_y),
      .scan_bin_valid           (bin_valid),
      .scan_bin_half            (bin_half),
      .scan_start               (start),
      .scan_abort               (abort),
      .cfg_scan_ctrl_log2_blocks(log2_blocks),
      .cfg_scan_step_coarse     (coarse),
      .cfg_scan_step_fine       (fine),
      .scan_busy                (busy),
      .scan_done                (done),
      .scan_est                 (estimate),
      .st_scan_cost             (cost)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && done) dones++;
  end

  // tone products of a link of dispersion link, on X and at half amplitude on Y, plus noise
  function automatic logic [31:0] bin_value(input real re, input real im);
    int noise;
    noise = amplitude / 16 + 1;
    return {16'($rtoi(im) + $urandom_range(2 * noise) - noise), 16'($rtoi(re) + $urandom_range(2 * noise) - noise)};
  endfunction

  task automatic drive_block();
    real pi;
    pi = 3.14159265358979;
    for (int half = 0; half < 2; half++) begin
      @(negedge clk);
      for (int slot = 0; slot < SLOTS; slot++) begin
        int delta;
        real turn;
        delta = -LANES / 8 + 2 * slot + half;
        turn = 0.0605027 * link * delta / (4.0 * LANES);
        band_x[64*slot+:32] <= bin_value(amplitude * $cos(2 * pi * turn), amplitude * $sin(2 * pi * turn));
        band_x[64*slot+32+:32] <= bin_value(amplitude, 0);
        band_y[64*slot+:32] <= bin_value(amplitude / 2 * $cos(2 * pi * turn), amplitude / 2 * $sin(2 * pi * turn));
        band_y[64*slot+32+:32] <= bin_value(amplitude / 2, 0);
      end
      bin_valid <= 1'b1;
      bin_half  <= 1'(half);
    end
    @(negedge clk);
    bin_valid <= 1'b0;
    bin_half  <= 1'b0;
    while ($urandom_range(99) < gap_percent) @(negedge clk);
  endtask

  // blocks run in the background, the requests land on any clock
  bit blocks_on;

  initial begin
    forever begin
      if (blocks_on) drive_block();
      else @(negedge clk);
    end
  end

  task automatic pulse_start();
    @(negedge clk);
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    abort <= 1'b1;
    @(negedge clk);
    abort <= 1'b0;
  endtask

  // a request some clocks before the model's done abandons the scan, timed from the monitor; the
  // unit samples the request, so it is driven a clock earlier
  task automatic request_before_done(input bit is_abort, input int early);
    longint due;
    do @(negedge clk); while (dut.u_scan_mon.done_due.size() == 0);
    due = dut.u_scan_mon.done_due[0];
    while (dut.u_scan_mon.cycle != due - early - 1) @(negedge clk);
    if (is_abort) abort <= 1'b1;
    else start <= 1'b1;
    @(negedge clk);
    abort <= 1'b0;
    start <= 1'b0;
  endtask

  task automatic wait_done(input int limit);
    int seen;
    seen = dones;
    for (int c = 0; c < limit && dones == seen; c++) @(posedge clk);
    checks++;
    if (dones == seen) fail($sformatf("no scan_done within %0d clocks", limit));
  endtask

  initial begin
    int range;
    int limit;

    bench = "scan";
    if (!$value$plusargs("NAME=%s", name)) name = "scanm";
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 20;
    fine_wide = $test$plusargs("FINE_WIDE");
    late_requests = $test$plusargs("LATE_REQUESTS");
    band_x = '0;
    band_y = '0;
    bin_valid = 1'b0;
    bin_half = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    log2_blocks = 4'd6;
    coarse = 16'd150;
    fine = 16'd25;
    cycle = 0;
    dones = 0;
    blocks_on = 1'b0;
    amplitude = LANES == 16 ? 400 : LANES == 64 ? 150 : 60;
    compare_on = 1'b1;
    range = 8400 * LANES / 256;
    limit = 40000 * (100 + gap_percent) / 100;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    blocks_on = 1'b1;

    for (int scan = 0; scan < SCANS; scan++) begin
      link = $urandom_range(2 * range) - range;
      log2_blocks = 4'(scan % 3 == 0 ? 0 : 6 + scan % 2);
      // a coarse step of 0 is tested at LANES = 16 only, where its 1,051 candidates stay short
      coarse = 16'(scan == 1 && LANES == 16 ? 0 : 150 * LANES / 256 + $urandom_range(20));
      fine = 16'(scan == 1 ? 0 : 25 * LANES / 256 + $urandom_range(5));
      // wide fine steps make every quarter-step offset of the refinement a distinct estimate
      if (fine_wide) begin
        fine   = 16'(scan % 2 ? 7 + $urandom_range(20) : 28 + $urandom_range(92));
        coarse = 16'(4 * int'(fine) + $urandom_range(2 * int'(fine)));
      end
      repeat ($urandom_range(7)) @(negedge clk);
      pulse_start();

      // a restart, an abort and a reset part way through
      if (scan == 2) begin
        repeat (200 + $urandom_range(300)) @(negedge clk);
        pulse_start();
      end
      if (scan == 3) begin
        repeat (300) @(negedge clk);
        pulse_abort();
        repeat (100) @(negedge clk);
        pulse_start();
      end
      if (scan == 4) begin
        repeat (200) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        checks++;
        if (estimate !== 16'h0 || cost !== 32'h0) fail("results not cleared by the reset");
        pulse_start();
      end
      wait_done(scan == 1 ? limit * 8 : limit);
      $display("scan %0d: link %0d ps/nm, estimate %0d, cost %0d", scan, link, $signed(estimate), cost);
    end

    // Every clock from the second after the last block to the one before done. The request is
    // driven a clock before the unit samples it, and the monitor knows the due clock only from its
    // own sample of the last block, so the first clock after the block cannot be reached.
    if (late_requests) begin
      log2_blocks = 4'd0;
      pulse_start();
      for (int early = 1; early < dut.u_scan_mon.DONE_DELAY - 1; early++) begin
        request_before_done(1'b0, early);
        request_before_done(1'b1, early);
        repeat (dut.u_scan_mon.DONE_DELAY + 10) @(negedge clk);
        pulse_start();
      end
      wait_done(limit);
      checks++;
      if (dones != SCANS + 1) fail($sformatf("%0d done pulses after the late requests", dones - SCANS));
      $display("late requests: estimate %0d, cost %0d", $signed(estimate), cost);
    end

    repeat (100) @(posedge clk);
    $display("%0d scans refined, offsets %p", scan_refined, scan_offsets);
    if (fine_wide) begin
      check(scan_refined >= SCANS / 2 && scan_offsets.num() >= 3,
            $sformatf("only %0d scans refined with %0d distinct offsets", scan_refined,
                      scan_offsets.num()));
    end
    finish_run(name);
  end

  initial begin
    #50000000;
    $fatal(1, "tb_scanm: watchdog");
  end

endmodule
