// STATUS.SEQ_STATE
localparam int SEQ_SIGNAL = 1;
localparam int SEQ_SCAN = 2;
localparam int SEQ_TIMING = 3;
localparam int SEQ_CMA = 4;
localparam int SEQ_RADIUS = 6;
localparam int SEQ_LOCKED = 8;

localparam int ST_COMMIT_BUSY = 0;
localparam int VALID_PERCENT = 80;
localparam int SAMPLE_PEAK = 100;
localparam int STALL_CLOCKS = 200;
localparam int LOCK_LIMIT = 40000;

// Every access is followed by an idle clock, so a STATUS poll reads every third clock and a
// commit takes a steady number of polls.
task automatic write_reg(input logic [15:0] address, input logic [31:0] data,
                         input bit expect_error = 1'b0);
  logic [31:0] read_data;
  logic error;
  apb_transfer(1'b1, address, data, 4'hF, read_data, error);
  @(negedge clk);
  check(error === expect_error, $sformatf(
        "write of 0x%04h: PSLVERR %0b, expected %0b", address, error, expect_error));
endtask

task automatic read_reg(input logic [15:0] address, output logic [31:0] data);
  logic error;
  apb_transfer(1'b0, address, 32'd0, 4'h0, data, error);
  @(negedge clk);
  check(error === 1'b0, $sformatf("read of 0x%04h refused", address));
endtask

task automatic wait_state(input int state, input int limit, input string what);
  int waited = 0;
  while (dut.st_seq_state != 4'(state)) begin
    @(posedge clk);
    waited++;
    if (waited > limit)
      $fatal(1, "%s: %s, state %0d after %0d clocks", bench, what, dut.st_seq_state, waited);
  end
endtask

// random samples below the clip level, valid in VALID_PERCENT of the clocks
task automatic drive_random();
  adc_source = ADC_RANDOM;
  adc_peak = SAMPLE_PEAK;
  adc_gap_percent = 100 - VALID_PERCENT;
  adc_on = 1'b1;
endtask

task automatic start_block();
  reset_block(4);
  drive_random();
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
endtask
