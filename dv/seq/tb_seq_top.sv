module tb_seq_top;
  parameter int LANES = 16;

  `include "ldb_regmap.vh"

  localparam int WATCHDOG_CLOCKS = 400000;
  localparam int VALID_PERCENT = 80;
  localparam int STALL_CLOCKS = 200;
  localparam int LOCK_LIMIT = 40000;
  localparam int LOSS_LIMIT = 400;

  localparam int ST_COMMIT_BUSY = 0;
  localparam int IRQ_LOCK_LOST = 1;
  localparam int IRQ_LOCKED = 6;
  localparam int IRQ_COMMIT_DONE = 8;
  localparam int EFF_LLR_EN = 1;
  localparam int SEQ_SIGNAL = 1;
  localparam int SEQ_SCAN = 2;
  localparam int SEQ_TIMING = 3;
  localparam int SEQ_CMA = 4;
  localparam int SEQ_RADIUS = 6;
  localparam int SEQ_LOCKED = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  string name;
  int errors = 0;
  int checks = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s: %s", name, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "%s: watchdog after %0d clocks", name, cycle);
  end

  // stimulus
  typedef enum int {
    SRC_RANDOM,
    SRC_ZERO,
    SRC_CLIP,
    SRC_STALL
  } source_t;
  source_t source = SRC_RANDOM;
  logic adc_valid = 1'b0;
  logic [8*LANES-1:0] adc_xi, adc_xq, adc_yi, adc_yq;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = 16'd0;
  logic [31:0] pwdata = 32'd0;
  logic [3:0] pstrb = 4'd0;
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
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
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
      .regs_stall      (regs_stall),
      .regs_bank_done  (regs_bank_done)
  );

  function automatic logic [8*LANES-1:0] lane_word();
    logic [8*LANES-1:0] word;
    for (int i = 0; i < LANES; i++) begin
      case (source)
        SRC_ZERO: word[8*i+:8] = 8'd0;
        SRC_CLIP: word[8*i+:8] = 8'd127;
        default:  word[8*i+:8] = 8'($urandom_range(200) - 100);
      endcase
    end
    return word;
  endfunction

  always @(negedge clk) begin
    adc_xi <= lane_word();
    adc_xq <= lane_word();
    adc_yi <= lane_word();
    adc_yq <= lane_word();
    adc_valid <= rst_n && (source != SRC_STALL) && ($urandom_range(99) < VALID_PERCENT);
  end

  // state and enable changes for the log
  logic [3:0] state_q;
  logic llr_q;
  always @(posedge clk) begin
    state_q <= dut.st_seq_state;
    llr_q   <= dut.cfg_eff_llr_en;
    if (dut.st_seq_state != state_q) $display("%0d: state %0d", cycle, dut.st_seq_state);
    if (dut.cfg_eff_llr_en != llr_q) $display("%0d: LLR enable %0b", cycle, dut.cfg_eff_llr_en);
    if (dut.rst_sync_n && m_axis_tvalid && m_axis_tuser[2]) $display("%0d: first beat", cycle);
  end

  // output beats
  int beats = 0;
  int first_marks = 0;
  logic [1:0] beat_format;
  always @(posedge clk) begin
    if (dut.rst_sync_n && m_axis_tvalid) begin
      beats <= beats + 1;
      beat_format <= m_axis_tuser[1:0];
      if (m_axis_tuser[2]) first_marks <= first_marks + 1;
    end
  end

  // apb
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
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, wdata, rdata, err);
    check(!err, $sformatf("write of 0x%04h refused", addr));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    apb_access(1'b0, addr, 32'd0, rdata, err);
    check(!err, $sformatf("read of 0x%04h refused", addr));
  endtask

  task automatic wait_state(input int state, input int limit, input string what);
    int waited = 0;
    while (dut.st_seq_state != 4'(state)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        errors++;
        $fatal(1, "%s: %s, state %0d after %0d clocks", name, what, dut.st_seq_state, waited);
      end
    end
  endtask

  // a loss of lock: LLRs off, the interrupt, one more reacquisition, then a new lock and a marked
  // first beat
  task automatic expect_loss(input string cause, input int reacq_before);
    logic [31:0] value;
    int llr_seen;
    wait_state(SEQ_SIGNAL, LOSS_LIMIT, {cause, ": no return to SIGNAL_DETECT"});
    repeat (2) @(posedge clk);
    check(!dut.cfg_eff_llr_en, {cause, ": LLR enable still set"});
    read_reg(ADDR_IRQ_STATUS, value);
    check(value[IRQ_LOCK_LOST], {cause, ": LOCK_LOST not set"});
    write_reg(ADDR_IRQ_STATUS, 32'h1FF);
    read_reg(ADDR_CNT_REACQ, value);
    check(value == 32'(reacq_before + 1), $sformatf("%s: CNT_REACQ %0d, expected %0d", cause, value,
                                                    reacq_before + 1));
    llr_seen = first_marks;
    source = SRC_RANDOM;
    wait_state(SEQ_LOCKED, LOCK_LIMIT, {cause, ": no new lock"});
    repeat (400) @(posedge clk);
    check(first_marks == llr_seen + 1, {cause, ": first beat after the new lock not marked"});
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] partial_before;
    logic err;
    int reacq;
    if (!$value$plusargs("NAME=%s", name)) name = "seq_top";
    reacq = 0;

    // a falling edge, so the asynchronous resets act before the first clock
    #0.1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // random samples make the phase search slip all the time, so slips are held off except for the
    // slip-rate case
    force dut.inc_slip_x = 9'd0;
    force dut.inc_slip_y = 9'd0;

    // random samples have no SNR either, so the SNR-low cause is held off the same way
    write_reg(ADDR_PMON_SNR_MIN, 32'd0);

    // short windows and thresholds, so every cause shows within a few hundred clocks
    write_reg(ADDR_ING_PWR_WIN, 32'd2);
    write_reg(ADDR_ING_LOS, {16'd2, 16'h0100});
    write_reg(ADDR_STALL_CLOCKS, STALL_CLOCKS);
    write_reg(ADDR_SCAN_CTRL, 32'h0000_0300);
    write_reg(ADDR_SEQ_TR_ERR_MAX, 32'hFFFF);
    write_reg(ADDR_IRQ_ENABLE, 32'h1FF);
    write_reg(ADDR_CTRL, 32'd1);

    // walk to lock; the bank update puts the estimate less the section sum in use, without a commit
    wait_state(SEQ_TIMING, LOCK_LIMIT, "no TIMING_LOCK");
    read_reg(ADDR_CD_ACTIVE, value);
    check(value[15:0] == dut.u_cd_scan.scan_est, $sformatf("CD_ACTIVE %0d, scan estimate %0d",
                                                           $signed(value[15:0]),
                                                           $signed(dut.u_cd_scan.scan_est)));
    read_reg(ADDR_IRQ_STATUS, value);
    check(!value[IRQ_COMMIT_DONE], "bank update set COMMIT_DONE");
    wait_state(SEQ_LOCKED, LOCK_LIMIT, "no first lock");
    read_reg(ADDR_IRQ_STATUS, value);
    check(value[IRQ_LOCKED], "LOCKED interrupt not set");
    check(irq, "irq low with LOCKED enabled");
    write_reg(ADDR_IRQ_STATUS, 32'h1FF);
    repeat (400) @(posedge clk);
    check(beats > 0 && first_marks == 1, $sformatf("%0d beats, %0d marked first", beats, first_marks));
    read_reg(ADDR_CTRL_EFF, value);
    check(value[EFF_LLR_EN], "CTRL_EFF.LLR_EN clear in LOCKED");

    // timing error above SEQ_TR_ERR_MAX
    read_reg(ADDR_CNT_PARTIAL, partial_before);
    write_reg(ADDR_SEQ_TR_ERR_MAX, 32'd0);
    wait_state(SEQ_SIGNAL, LOSS_LIMIT, "timing error: no loss");
    write_reg(ADDR_SEQ_TR_ERR_MAX, 32'hFFFF);
    expect_loss("timing error", reacq);
    reacq++;
    read_reg(ADDR_CNT_PARTIAL, value);
    check(value >= partial_before, "CNT_PARTIAL went back");

    // slip rate above SEQ_SLIP_MAX
    write_reg(ADDR_SEQ_SLIP_MAX, 32'd2);
    release dut.inc_slip_x;
    release dut.inc_slip_y;
    wait_state(SEQ_SIGNAL, 20000, "slips: no loss");
    force dut.inc_slip_x = 9'd0;
    force dut.inc_slip_y = 9'd0;
    expect_loss("slip rate", reacq);
    reacq++;

    // SNR below PMON_SNR_MIN
    write_reg(ADDR_PMON_SNR_MIN, 32'hFFFF);
    wait_state(SEQ_SIGNAL, 20000, "low SNR: no loss");
    write_reg(ADDR_PMON_SNR_MIN, 32'd0);
    expect_loss("low SNR", reacq);
    reacq++;

    // loss of signal
    source = SRC_ZERO;
    expect_loss("loss of signal", reacq);
    reacq++;

    // clipping burst
    source = SRC_CLIP;
    repeat (60) @(posedge clk);
    expect_loss("clipping burst", reacq);
    reacq++;

    // input stall, with a commit written while stalled that must complete
    source = SRC_STALL;
    wait_state(SEQ_SIGNAL, 2 * STALL_CLOCKS, "stall: no loss");
    write_reg(ADDR_CD_TRIM, 32'd1);
    write_reg(ADDR_COMMIT, 32'd1);
    repeat (20) @(posedge clk);
    read_reg(ADDR_STATUS, value);
    check(!value[ST_COMMIT_BUSY], "commit during the stall still busy");
    read_reg(ADDR_IRQ_STATUS, value);
    check(value[IRQ_COMMIT_DONE], "commit during the stall not done");
    expect_loss("input stall", reacq);
    reacq++;

    // format commit during acquisition: LLRs stay off, acquisition restarts from CMA through RADIUS
    source = SRC_ZERO;
    wait_state(SEQ_SIGNAL, LOSS_LIMIT, "format: no loss");
    source = SRC_RANDOM;
    wait_state(SEQ_CMA, LOCK_LIMIT, "format: no CMA");
    repeat (300) @(posedge clk);
    write_reg(ADDR_FORMAT, 32'd1);
    write_reg(ADDR_COMMIT, 32'd1);
    wait_state(SEQ_RADIUS, LOCK_LIMIT, "format: no RADIUS");
    wait_state(SEQ_LOCKED, LOCK_LIMIT, "format: no lock");
    repeat (400) @(posedge clk);
    check(beat_format == 2'd1, $sformatf("beat format %0d after the 16QAM commit", beat_format));
    read_reg(ADDR_CNT_REACQ, value);
    check(value == 32'(reacq + 1), $sformatf("CNT_REACQ %0d after the format run", value));

    // a format commit while LLRs are enabled is refused
    write_reg(ADDR_FORMAT, 32'd0);
    apb_access(1'b1, ADDR_COMMIT, 32'd1, value, err);
    check(err, "format commit accepted while LLRs are enabled");

    if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    $display("%s: %0d beats, %0d locks, %0d clocks", name, beats, first_marks, cycle);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule
