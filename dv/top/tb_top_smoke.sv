module tb_top_smoke #(
    parameter int LANES = 16
);

  import ldb_tb_pkg::*;

  localparam int WATCHDOG_CLOCKS = 40000;
  localparam int RESET_CLOCKS = 6;
  localparam int TRAFFIC_CLOCKS = 300;
  localparam int VALID_PERCENT = 70;
  localparam int DD_DEADLINE_CLOCKS = 80;
  localparam int STALL_CLOCKS = 400;
  localparam int POLL_LIMIT = 2000;
  localparam int BEAT_WAIT_CLOCKS = 2000;

  localparam logic [31:0] PARAMS_VALUE = {RST_VERSION, 7'd0, 9'(LANES)};

  localparam int ST_COMMIT_BUSY = 0;
  localparam int ST_CD_BANK_SEL = 2;
  localparam int ST_STALL = 5;
  localparam int IRQ_COMMIT_DONE = 8;
  localparam int CTRL_LLR_EN = 1;

  localparam logic [15:0] DISP_TRAFFIC = 16'd100;
  localparam logic [15:0] DISP_STALL = -16'sd200;

  `include "ldb_tb_top.svh"

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
  endfunction

  // bookkeeping
  string test_name;
  bit llr_enabled = 1'b0;
  int valid_words;
  int tokens_in;
  int tokens_out;
  int commit_now_pulses;
  int token_in_cycle;
  int token_latency;
  int idle_clocks;
  bit stall_q;
  int mimo_out_cycle[$];
  int dd_errors;
  int dd_slack_min;

  // token and commit_now monitor
  always @(posedge clk) begin
    if (dut.u_regs.rst_n[dut.u_regs.RST_ACCESS]) begin
      if (adc_valid) valid_words <= valid_words + 1;
      if (dut.ing_token_in) begin
        tokens_in <= tokens_in + 1;
        token_in_cycle <= cycle;
      end
      if (dut.pk_token_out) begin
        tokens_out <= tokens_out + 1;
        token_latency <= cycle - token_in_cycle;
      end
      if (dut.commit_now) commit_now_pulses <= commit_now_pulses + 1;

      // one clock of slack for where the stall counter starts
      idle_clocks <= adc_valid ? 0 : idle_clocks + 1;
      stall_q <= dut.regs_stall;
      if (dut.regs_stall && !stall_q) begin
        check(idle_clocks >= STALL_CLOCKS - 1 && idle_clocks <= STALL_CLOCKS + 1, $sformatf(
              "STALL set after %0d clocks without a word", idle_clocks));
      end
    end
  end

  // equalizer error deadline, counted from the clock in which output word n+2 leaves, because the
  // carrier phase recovery holds two words
  always @(posedge clk) begin
    if (dut.u_regs.rst_n[dut.u_regs.RST_ACCESS]) begin
      if (dut.mimo_valid_out) mimo_out_cycle.push_back(cycle);
      if (dut.cpr_err_valid) begin
        check(dd_errors + 2 < mimo_out_cycle.size(), "error word before equalizer word n+2");
        if (dd_errors + 2 < mimo_out_cycle.size()) begin
          check(cycle - mimo_out_cycle[dd_errors+2] <= DD_DEADLINE_CLOCKS, $sformatf(
                "error word %0d %0d clocks after equalizer word %0d",
                dd_errors,
                cycle - mimo_out_cycle[dd_errors+2],
                dd_errors + 2
                ));
          if (DD_DEADLINE_CLOCKS - (cycle - mimo_out_cycle[dd_errors+2]) < dd_slack_min)
            dd_slack_min <= DD_DEADLINE_CLOCKS - (cycle - mimo_out_cycle[dd_errors+2]);
        end
        dd_errors <= dd_errors + 1;
      end
    end
  end

  // outputs in every clock
  always @(negedge clk) begin
    if (!dut.u_regs.rst_n[dut.u_regs.RST_ACCESS]) begin
      check(pready === 1'b0, "PREADY not low in reset");
      check(m_axis_tvalid === 1'b0, "TVALID not low in reset");
      check(tr_valid === 1'b0, "tr_valid not low in reset");
      check(irq === 1'b0, "irq not low in reset");
    end else begin
      check(!$isunknown({pready, pslverr, prdata, irq, tr_phase, tr_valid, m_axis_tvalid}),
            "output unknown after reset");
      if (m_axis_tvalid) begin
        check(!$isunknown({m_axis_tdata, m_axis_tuser}), "TDATA or TUSER unknown with TVALID");
      end
      if (!llr_enabled) check(m_axis_tvalid === 1'b0, "TVALID high while LLRs are disabled");

      // timing loop off and no TR_PHASE write
      check(tr_valid === 1'b0 && tr_phase === 16'd0, "tr_phase moved with the timing loop off");
      check(irq === 1'b0, "irq with every interrupt disabled");
    end
  end

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] mask,
                             input logic [31:0] expected, input string what);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check((rdata & mask) === expected, $sformatf(
          "%s: read 0x%08h, expected 0x%08h", what, rdata & mask, expected));
  endtask

  task automatic wait_commit_done(output int polls);
    logic [31:0] status;
    polls = 0;
    do begin
      apb_read(ADDR_STATUS, status);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "%s: COMMIT_BUSY never fell", test_name);
    end while (status[ST_COMMIT_BUSY]);
  endtask

  task automatic commit_with_disp(input logic [15:0] disp, input string what);
    int polls;
    int tokens_in_before;
    int tokens_out_before;
    int commit_now_before;
    logic [31:0] status;
    tokens_in_before  = tokens_in;
    tokens_out_before = tokens_out;
    commit_now_before = commit_now_pulses;

    apb_write(ADDR_CD_DISP, {16'd0, disp});
    apb_write(ADDR_COMMIT, 32'd1);
    apb_read(ADDR_STATUS, status);
    check(status[ST_COMMIT_BUSY] === 1'b1, {what, ": COMMIT_BUSY not set after COMMIT"});
    wait_commit_done(polls);
    $display("%s: %s done after %0d status reads", test_name, what, polls);

    expect_read(ADDR_CD_ACTIVE, 32'h0000_FFFF, {16'd0, disp}, {what, ": CD_ACTIVE"});
    expect_read(ADDR_IRQ_STATUS, 32'd1 << IRQ_COMMIT_DONE, 32'd1 << IRQ_COMMIT_DONE, {
                what, ": IRQ_STATUS.COMMIT_DONE"});
    apb_write(ADDR_IRQ_STATUS, 32'd1 << IRQ_COMMIT_DONE);

    if (adc_on) begin
      check(tokens_in == tokens_in_before + 1, {what, ": not exactly one token placed"});
      check(tokens_out == tokens_out_before + 1, {what, ": token did not leave the packer"});
      check(commit_now_pulses == commit_now_before, {what, ": commit_now under traffic"});
    end else begin
      check(tokens_in == tokens_in_before, {what, ": token placed during the stall"});
      check(commit_now_pulses == commit_now_before + 1, {what, ": no commit_now in the stall"});
    end
  endtask

  initial begin
    logic [31:0] rdata;
    logic err;
    logic [31:0] status;
    int waited;

    if (!$value$plusargs("NAME=%s", test_name)) test_name = "top_smoke";
    bench = test_name;
    watchdog_limit = WATCHDOG_CLOCKS;
    adc_source = ADC_RANDOM;
    valid_words = 0;
    tokens_in = 0;
    tokens_out = 0;
    commit_now_pulses = 0;
    token_in_cycle = 0;
    token_latency = -1;
    idle_clocks = 0;
    stall_q = 1'b0;
    dd_errors = 0;
    dd_slack_min = DD_DEADLINE_CLOCKS;
    adc_gap_percent = 0;
    adc_valid = 1'b0;
    rst_n = 1'b1;

    // reset with traffic and an access held at the port
    adc_on = 1'b1;
    ready_mode = READY_ALWAYS;

    // the synchronizer output is held high until reset is asserted, so that it falls and every
    // unit sees the edge of its asynchronous reset whatever its random initial value
    force dut.rst_sync_n = '1;
    #0.1 rst_n = 1'b0;
    #0.1 release dut.rst_sync_n;
    @(negedge clk);
    psel  = 1'b1;
    paddr = ADDR_ID;
    @(negedge clk);
    penable = 1'b1;
    repeat (RESET_CLOCKS) @(negedge clk);
    check(pready === 1'b0, "PREADY high with the access held in reset");
    rst_n = 1'b1;

    // the held read is decoded in the first clock after reset and completes in the next
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    check(dut.u_regs.rst_n[dut.u_regs.RST_ACCESS] === 1'b1,
          "access completed before the reset ended");
    check(err === 1'b0 && rdata === RST_ID, $sformatf(
          "first read after reset returned 0x%08h err %0b", rdata, err));
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // identification
    expect_read(ADDR_ID, 32'hFFFF_FFFF, RST_ID, "ID");
    expect_read(ADDR_PARAMS, 32'hFFFF_FFFF, PARAMS_VALUE, "PARAMS");
    expect_read(ADDR_STATUS, 32'hFFFF_FFFF, 32'd0, "STATUS after reset");

    apb_write(ADDR_STALL_CLOCKS, STALL_CLOCKS);
    expect_read(ADDR_STALL_CLOCKS, 32'h0000_FFFF, STALL_CLOCKS, "STALL_CLOCKS");

    // back-to-back words, then gaps
    repeat (TRAFFIC_CLOCKS) @(negedge clk);
    adc_gap_percent = 100 - VALID_PERCENT;
    repeat (TRAFFIC_CLOCKS) @(negedge clk);

    // commit under traffic
    commit_with_disp(DISP_TRAFFIC, "commit under traffic");
    expect_read(ADDR_STATUS, 32'd1 << ST_CD_BANK_SEL, 32'd1 << ST_CD_BANK_SEL,
                "CD_BANK_SEL after the first bank");
    $display("%s: token latency %0d clocks with %0d%% valid words", test_name, token_latency,
             VALID_PERCENT);

    // commit during an input stall
    adc_on  = 1'b0;
    waited = 0;
    do begin
      apb_read(ADDR_STATUS, status);
      waited += 3;
      if (waited > 4 * STALL_CLOCKS) $fatal(1, "%s: STALL never set", test_name);
    end while (!status[ST_STALL]);
    commit_with_disp(DISP_STALL, "commit in a stall");
    expect_read(ADDR_STATUS, 32'd1 << ST_CD_BANK_SEL, 32'd0, "CD_BANK_SEL after the second bank");

    adc_on = 1'b1;
    repeat (TRAFFIC_CLOCKS) @(negedge clk);
    expect_read(ADDR_STATUS, (32'd1 << ST_STALL) | (32'd1 << ST_COMMIT_BUSY), 32'd0,
                "STATUS after traffic resumed");

    // llr enable, the first beat is marked and carries QPSK
    llr_enabled = 1'b1;
    apb_write(ADDR_CTRL, 32'd1 << CTRL_LLR_EN);
    waited = 0;
    while (!m_axis_tvalid) begin
      @(negedge clk);
      waited++;
      if (waited > BEAT_WAIT_CLOCKS) $fatal(1, "%s: no beat after LLR enable", test_name);
    end
    check(m_axis_tuser === 3'b100, $sformatf("first beat TUSER %03b", m_axis_tuser));
    repeat (TRAFFIC_CLOCKS) @(negedge clk);

    check(valid_words > TRAFFIC_CLOCKS, "too few valid words driven");
    check(dd_errors > TRAFFIC_CLOCKS / 2, "too few error words returned to the equalizer");
    $display("%s: %0d error words, smallest slack %0d clocks", test_name, dd_errors, dd_slack_min);
    $display("PASS %s checks=%0d", test_name, checks);
    $finish;
  end

endmodule
