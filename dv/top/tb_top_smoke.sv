module tb_top_smoke #(
    parameter int LANES = 16
);

  localparam int WATCHDOG_CLOCKS = 40000;
  localparam int RESET_CLOCKS = 6;
  localparam int TRAFFIC_CLOCKS = 300;
  localparam int VALID_PERCENT = 70;
  localparam int DD_DEADLINE_CLOCKS = 82;
  localparam int STALL_CLOCKS = 400;
  localparam int POLL_LIMIT = 2000;
  localparam int BEAT_WAIT_CLOCKS = 2000;

  // register map
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_PARAMS = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0014;
  localparam logic [15:0] A_STALL_CLOCKS = 16'h001C;
  localparam logic [15:0] A_CD_DISP = 16'h0200;
  localparam logic [15:0] A_CD_ACTIVE = 16'h0210;

  localparam logic [31:0] ID_VALUE = 32'h4C44_4250;
  localparam logic [31:0] PARAMS_VALUE = {16'h0001, 7'd0, 9'(LANES)};

  localparam int ST_COMMIT_BUSY = 0;
  localparam int ST_CD_BANK_SEL = 2;
  localparam int ST_STALL = 5;
  localparam int IRQ_COMMIT_DONE = 8;
  localparam int CTRL_LLR_EN = 1;

  localparam logic [15:0] DISP_TRAFFIC = 16'd100;
  localparam logic [15:0] DISP_STALL = -16'sd200;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // stimulus
  logic adc_valid;
  logic [8*LANES-1:0] adc_xi, adc_xq, adc_yi, adc_yq;
  logic m_axis_tready = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = 16'd0;
  logic [31:0] pwdata = 32'd0;
  logic [3:0] pstrb = 4'd0;
  logic [2:0] pprot = 3'd0;

  wire [15:0] tr_phase;
  wire tr_valid;
  wire m_axis_tvalid;
  wire [30*LANES-1:0] m_axis_tdata;
  wire [2:0] m_axis_tuser;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  ldb_top #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .tr_phase     (tr_phase),
      .tr_valid     (tr_valid),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  bind ldb_regs ldb_apb_chk u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  bind ldb_regs ldb_commit_chk u_commit_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_valid       (adc_valid),
      .ing_token_in    (ing_token_in),
      .commit_now      (commit_now),
      .pk_token_out    (pk_token_out),
      .cdc_start       (cdc_start),
      .regs_commit_busy(regs_commit_busy),
      .regs_stall      (regs_stall)
  );

  bind ldb_llr_pack ldb_axis_chk #(
      .DATA_W(30 * LANES),
      .USER_W(3)
  ) u_axis_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser)
  );

  // bookkeeping
  string test_name;
  int checks = 0;
  int cycle;
  bit traffic_on = 1'b0;
  bit llr_enabled = 1'b0;
  int valid_words;
  int tokens_in;
  int tokens_out;
  int commit_now_pulses;
  int token_in_cycle;
  int token_latency;
  int idle_clocks;
  bit stall_q;
  int valid_percent;
  int mimo_out_cycle[$];
  int dd_errors;
  int dd_slack_min;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) $error("%s: %s", test_name, what);
  endtask

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "%s: watchdog after %0d clocks", test_name, cycle);
  end

  // adc words, new values in every clock and random gaps in adc_valid
  function automatic logic [8*LANES-1:0] random_word();
    logic [8*LANES-1:0] word;
    for (int i = 0; i < LANES; i++) word[8*i+:8] = 8'($urandom);
    return word;
  endfunction

  always @(negedge clk) begin
    adc_xi <= random_word();
    adc_xq <= random_word();
    adc_yi <= random_word();
    adc_yq <= random_word();
    adc_valid <= traffic_on && ($urandom_range(99) < valid_percent);
  end

  // token and commit_now monitor
  always @(posedge clk) begin
    if (dut.rst_sync_n) begin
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

  // equalizer error deadline, counted from the clock in which the next output word leaves
  always @(posedge clk) begin
    if (dut.rst_sync_n) begin
      if (dut.mimo_valid_out) mimo_out_cycle.push_back(cycle);
      if (dut.cpr_err_valid) begin
        check(dd_errors < mimo_out_cycle.size(), "error word before its equalizer word");
        if (dd_errors + 1 < mimo_out_cycle.size()) begin
          check(cycle - mimo_out_cycle[dd_errors+1] <= DD_DEADLINE_CLOCKS, $sformatf(
                "error word %0d %0d clocks after equalizer word %0d",
                dd_errors,
                cycle - mimo_out_cycle[dd_errors+1],
                dd_errors + 1
                ));
          if (DD_DEADLINE_CLOCKS - (cycle - mimo_out_cycle[dd_errors+1]) < dd_slack_min)
            dd_slack_min <= DD_DEADLINE_CLOCKS - (cycle - mimo_out_cycle[dd_errors+1]);
        end
        dd_errors <= dd_errors + 1;
      end
    end
  end

  // outputs in every clock
  always @(negedge clk) begin
    if (!dut.rst_sync_n) begin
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

  // apb, inputs change on the falling edge and the response is taken before the rising edge
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'd0;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    apb_access(1'b0, addr, 32'd0, rdata, err);
    check(err === 1'b0, $sformatf("PSLVERR on read of 0x%04h", addr));
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, wdata, rdata, err);
    check(err === 1'b0 && rdata === 32'd0, $sformatf(
          "write of 0x%04h returned PSLVERR %0b PRDATA 0x%08h", addr, err, rdata));
  endtask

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
      apb_read(A_STATUS, status);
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

    apb_write(A_CD_DISP, {16'd0, disp});
    apb_write(A_COMMIT, 32'd1);
    apb_read(A_STATUS, status);
    check(status[ST_COMMIT_BUSY] === 1'b1, {what, ": COMMIT_BUSY not set after COMMIT"});
    wait_commit_done(polls);
    $display("%s: %s done after %0d status reads", test_name, what, polls);

    expect_read(A_CD_ACTIVE, 32'h0000_FFFF, {16'd0, disp}, {what, ": CD_ACTIVE"});
    expect_read(A_IRQ_STATUS, 32'd1 << IRQ_COMMIT_DONE, 32'd1 << IRQ_COMMIT_DONE, {
                what, ": IRQ_STATUS.COMMIT_DONE"});
    apb_write(A_IRQ_STATUS, 32'd1 << IRQ_COMMIT_DONE);

    if (traffic_on) begin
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
    int wait_clocks;

    if (!$value$plusargs("NAME=%s", test_name)) test_name = "top_smoke";
    cycle = 0;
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
    valid_percent = 100;
    adc_valid = 1'b0;
    rst_n = 1'b1;

    // reset with traffic and an access held at the port
    traffic_on = 1'b1;
    m_axis_tready = 1'b1;

    // the synchronizer output is held high until reset is asserted, so that it falls and every
    // unit sees the edge of its asynchronous reset whatever its random initial value
    force dut.rst_sync_n = 1'b1;
    #1 rst_n = 1'b0;
    #1 release dut.rst_sync_n;
    @(negedge clk);
    psel  = 1'b1;
    paddr = A_ID;
    @(negedge clk);
    penable = 1'b1;
    repeat (RESET_CLOCKS) @(negedge clk);
    check(pready === 1'b0, "PREADY high with the access held in reset");
    rst_n = 1'b1;

    // the held read completes in the first clock after reset
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    check(dut.rst_sync_n === 1'b1, "access completed before the reset ended");
    check(err === 1'b0 && rdata === ID_VALUE, $sformatf(
          "first read after reset returned 0x%08h err %0b", rdata, err));
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // identification
    expect_read(A_ID, 32'hFFFF_FFFF, ID_VALUE, "ID");
    expect_read(A_PARAMS, 32'hFFFF_FFFF, PARAMS_VALUE, "PARAMS");
    expect_read(A_STATUS, 32'hFFFF_FFFF, 32'd0, "STATUS after reset");

    apb_write(A_STALL_CLOCKS, STALL_CLOCKS);
    expect_read(A_STALL_CLOCKS, 32'h0000_FFFF, STALL_CLOCKS, "STALL_CLOCKS");

    // back-to-back words, then gaps
    repeat (TRAFFIC_CLOCKS) @(negedge clk);
    valid_percent = VALID_PERCENT;
    repeat (TRAFFIC_CLOCKS) @(negedge clk);

    // commit under traffic
    commit_with_disp(DISP_TRAFFIC, "commit under traffic");
    expect_read(A_STATUS, 32'd1 << ST_CD_BANK_SEL, 32'd1 << ST_CD_BANK_SEL,
                "CD_BANK_SEL after the first bank");
    $display("%s: token latency %0d clocks with %0d%% valid words", test_name, token_latency,
             VALID_PERCENT);

    // commit during an input stall
    traffic_on  = 1'b0;
    wait_clocks = 0;
    do begin
      apb_read(A_STATUS, status);
      wait_clocks += 3;
      if (wait_clocks > 4 * STALL_CLOCKS) $fatal(1, "%s: STALL never set", test_name);
    end while (!status[ST_STALL]);
    commit_with_disp(DISP_STALL, "commit in a stall");
    expect_read(A_STATUS, 32'd1 << ST_CD_BANK_SEL, 32'd0, "CD_BANK_SEL after the second bank");

    traffic_on = 1'b1;
    repeat (TRAFFIC_CLOCKS) @(negedge clk);
    expect_read(A_STATUS, (32'd1 << ST_STALL) | (32'd1 << ST_COMMIT_BUSY), 32'd0,
                "STATUS after traffic resumed");

    // llr enable, the first beat is marked and carries QPSK
    llr_enabled = 1'b1;
    apb_write(A_CTRL, 32'd1 << CTRL_LLR_EN);
    wait_clocks = 0;
    while (!m_axis_tvalid) begin
      @(negedge clk);
      wait_clocks++;
      if (wait_clocks > BEAT_WAIT_CLOCKS) $fatal(1, "%s: no beat after LLR enable", test_name);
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
