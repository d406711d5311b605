module tb_seq_top;

  import ldb_tb_pkg::*;

  parameter int LANES = 16;

  localparam int WATCHDOG_CLOCKS = 400000;
  localparam int LOSS_LIMIT = 400;

  localparam int IRQ_LOCK_LOST = 1;
  localparam int IRQ_LOCKED = 6;
  localparam int IRQ_COMMIT_DONE = 8;
  localparam int EFF_LLR_EN = 1;

  `include "ldb_tb_top.svh"
  `include "tb_seq_host.svh"

  localparam int BULK_LIMIT = 7500 * LANES / 256;

  typedef enum int {
    SRC_RANDOM,
    SRC_ZERO,
    SRC_CLIP,
    SRC_STALL
  } source_t;

  string name;
  int first_marks = 0;
  logic [1:0] beat_format;

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
    beat_format = user[1:0];
    if (user[2]) begin
      first_marks++;
      $display("%0d: first beat", cycle);
    end
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
  endfunction

  task automatic drive(input source_t source);
    if (source == SRC_ZERO || source == SRC_CLIP) begin
      adc_source = ADC_LEVEL;
      adc_level  = (source == SRC_CLIP) ? 8'd127 : 8'd0;
      adc_on     = 1'b1;
    end else begin
      drive_random();
      adc_on = (source != SRC_STALL);
    end
  endtask

  // state and enable changes for the log
  logic [3:0] state_q;
  logic llr_q;
  always @(posedge clk) begin
    state_q <= dut.st_seq_state;
    llr_q   <= dut.cfg_eff_llr_en;
    if (dut.st_seq_state != state_q) $display("%0d: state %0d", cycle, dut.st_seq_state);
    if (dut.cfg_eff_llr_en != llr_q) $display("%0d: LLR enable %0b", cycle, dut.cfg_eff_llr_en);
  end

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
    check(value == 32'(reacq_before + 1), $sformatf(
          "%s: CNT_REACQ %0d, expected %0d", cause, value, reacq_before + 1));
    llr_seen = first_marks;
    drive(SRC_RANDOM);
    wait_state(SEQ_LOCKED, LOCK_LIMIT, {cause, ": no new lock"});
    repeat (400) @(posedge clk);
    check(first_marks == llr_seen + 1, {cause, ": first beat after the new lock not marked"});
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] partial_before;
    logic err;
    int reacq;
    int bulk_expected;
    if (!$value$plusargs("NAME=%s", name)) name = "seq_top";
    bench = name;
    watchdog_limit = WATCHDOG_CLOCKS;
    reacq = 0;

    start_block();
    write_reg(ADDR_IRQ_ENABLE, 32'h1FF);
    write_reg(ADDR_CTRL, 32'd1);

    // walk to lock; the bank update puts the estimate less the section sum in use, without a
    // commit, saturated to the bulk range
    wait_state(SEQ_TIMING, LOCK_LIMIT, "no TIMING_LOCK");
    read_reg(ADDR_CD_ACTIVE, value);
    bulk_expected = $signed(dut.u_cd_scan.scan_est);
    if (bulk_expected > BULK_LIMIT) bulk_expected = BULK_LIMIT;
    if (bulk_expected < -BULK_LIMIT) bulk_expected = -BULK_LIMIT;
    check($signed(value[15:0]) == bulk_expected, $sformatf(
          "CD_ACTIVE %0d, scan estimate %0d, bulk range %0d", $signed(value[15:0]),
          $signed(dut.u_cd_scan.scan_est), BULK_LIMIT));
    read_reg(ADDR_IRQ_STATUS, value);
    check(!value[IRQ_COMMIT_DONE], "bank update set COMMIT_DONE");
    wait_state(SEQ_LOCKED, LOCK_LIMIT, "no first lock");
    read_reg(ADDR_IRQ_STATUS, value);
    check(value[IRQ_LOCKED], "LOCKED interrupt not set");
    check(irq, "irq low with LOCKED enabled");
    write_reg(ADDR_IRQ_STATUS, 32'h1FF);
    repeat (400) @(posedge clk);
    check(beats_taken > 0 && first_marks == 1, $sformatf(
          "%0d beats, %0d marked first", beats_taken, first_marks));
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
    drive(SRC_ZERO);
    expect_loss("loss of signal", reacq);
    reacq++;

    // clipping burst
    drive(SRC_CLIP);
    repeat (60) @(posedge clk);
    expect_loss("clipping burst", reacq);
    reacq++;

    // input stall, with a commit written while stalled that must complete
    drive(SRC_STALL);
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
    drive(SRC_ZERO);
    wait_state(SEQ_SIGNAL, LOSS_LIMIT, "format: no loss");
    drive(SRC_RANDOM);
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
    apb_transfer(1'b1, ADDR_COMMIT, 32'd1, 4'hF, value, err);
    check(err, "format commit accepted while LLRs are enabled");

    $display("%s: %0d beats, %0d locks, %0d clocks", name, beats_taken, first_marks, cycle);
    finish_run(name);
  end

endmodule
