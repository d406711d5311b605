module tb_seq_bank;
  parameter int LANES = 16;

  `include "ldb_regmap.vh"

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int VALID_PERCENT = 80;
  localparam int STALL_CLOCKS = 200;
  localparam int LOCK_LIMIT = 40000;
  localparam int SEQ_SCAN = 2;
  localparam int SEQ_TIMING = 3;
  localparam int ST_COMMIT_BUSY = 0;
  localparam int BLOCKS_COMPARED = 400;
  localparam int BAND_W = 8 * LANES;
  localparam int OFFSETS = LANES / 4;
  localparam int LOG2_N = $clog2(4 * LANES);
  // clock 0 of the block to the first clock that shows its e in TR_ERR (timing page, Latency)
  localparam int ERROR_LATENCY = 1 + 4 + $clog2(LANES / 4) + 2;
  localparam longint DISP_CONSTANT = 1015068;

  import "DPI-C" function chandle ldbm_dpi_tr_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_tr_load(
    input chandle handle,
    input int link_disp
  );
  import "DPI-C" function int ldbm_dpi_tr_block(
    input chandle handle,
    input bit [BAND_W-1:0] x0,
    input bit [BAND_W-1:0] y0,
    input bit [BAND_W-1:0] x1,
    input bit [BAND_W-1:0] y1
  );
  import "DPI-C" function void ldbm_dpi_tr_update(
    input chandle handle,
    input int error,
    input int kp_shift,
    input int ki_shift
  );
  import "DPI-C" function int ldbm_dpi_tr_phase(input chandle handle);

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

  // random samples, which the scan turns into some estimate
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
    for (int i = 0; i < LANES; i++) word[8*i+:8] = 8'($urandom_range(200) - 100);
    return word;
  endfunction

  always @(negedge clk) begin
    adc_xi <= lane_word();
    adc_xq <= lane_word();
    adc_yi <= lane_word();
    adc_yq <= lane_word();
    adc_valid <= rst_n && ($urandom_range(99) < VALID_PERCENT);
  end

  // apb master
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

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] wdata,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, wdata, rdata, err);
    check(err == expect_err, $sformatf("write of 0x%04h: PSLVERR %0b, expected %0b", addr, err,
                                       expect_err));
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
      if (waited > limit) $fatal(1, "%s: %s, state %0d after %0d clocks", name, what,
                                 dut.st_seq_state, waited);
    end
  endtask

  // correction table value of phase index theta: quarter-wave cosine, half rounded up
  function automatic int cos_entry(input int r);
    return int'($floor(1024.0 * $cos(2.0 * 3.14159265358979323846 * r / 1024.0) + 0.5));
  endfunction

  function automatic int cos_of(input int theta);
    int t;
    t = theta & 1023;
    if (t <= 256) return cos_entry(t);
    if (t < 512) return -cos_entry(512 - t);
    if (t <= 768) return -cos_entry(t - 512);
    return cos_entry(1024 - t);
  endfunction

  // c(delta) for link dispersion d, packed as in the correction copy (sin high, cos low)
  function automatic logic [24*OFFSETS-1:0] expected_correction(input int d);
    logic [24*OFFSETS-1:0] value;
    for (int k = 0; k < OFFSETS; k++) begin
      longint delta;
      longint numerator;
      longint theta;
      delta = k - LANES / 8;
      numerator = -DISP_CONSTANT * longint'(d) * delta + (longint'(1) << (13 + LOG2_N));
      theta = numerator >>> (14 + LOG2_N);
      value[24*k+:12] = 12'(cos_of(int'(theta & 1023)));
      value[24*k+12+:12] = 12'(cos_of(int'((theta - 256) & 1023)));
    end
    return value;
  endfunction

  function automatic int sext16(input logic [31:0] value);
    return int'($signed(value[15:0]));
  endfunction

  // dispersion in effect from the readbacks, and the correction the timing unit holds for it
  task automatic check_correction(input string when, output int link);
    logic [31:0] active;
    logic [31:0] secsum;
    read_reg(ADDR_CD_ACTIVE, active);
    read_reg(ADDR_CD_SECSUM, secsum);
    link = sext16(active) + sext16(secsum);
    check(dut.u_timing.corr_active == expected_correction(link), $sformatf(
          "%s: correction does not match CD_ACTIVE %0d plus CD_SECSUM %0d", when, sext16(active),
          sext16(secsum)));
  endtask

  // the bank target is formed from the sections of the manual commit, which stay active
  localparam int ACTIVE_SECSUM = 25;

  function automatic int bank_link(input int estimate);
    int target;
    target = estimate - ACTIVE_SECSUM;
    if (target > 32767) target = 32767;
    if (target < -32767) target = -32767;
    return target + ACTIVE_SECSUM;
  endfunction

  // detector and loop against the model, from CD_SCAN on
  chandle model;
  bit compare_on = 1'b0;
  bit swapped = 1'b0;
  int swap_cycle = -1;
  int blocks_compared = 0;
  int updates_compared = 0;
  int tr_valid_before_swap = 0;
  bit [BAND_W-1:0] band_x0;
  bit [BAND_W-1:0] band_y0;
  int block_start;
  int error_cycle_q[$];
  int error_value_q[$];
  int phase_cycle_q[$];
  int phase_value_q[$];

  always @(negedge clk) begin
    if (rst_n) begin
      if (dut.regs_bank_swap && !swapped) begin
        swapped = 1'b1;
        swap_cycle = cycle;
        ldbm_dpi_tr_load(model, bank_link(int'($signed(dut.seq_scan_est))));
      end
      if (tr_valid && !swapped) tr_valid_before_swap++;

      // blocks: clock 0 then clock 1 of the same block
      if (dut.cdb_bin_valid && !dut.cdb_bin_half) begin
        band_x0 = dut.cdb_band_x;
        band_y0 = dut.cdb_band_y;
        block_start = cycle;
      end else if (dut.cdb_bin_valid && dut.cdb_bin_half && compare_on &&
                   blocks_compared < BLOCKS_COMPARED) begin
        error_value_q.push_back(ldbm_dpi_tr_block(model, band_x0, band_y0, dut.cdb_band_x,
                                                  dut.cdb_band_y));
        error_cycle_q.push_back(block_start + ERROR_LATENCY);
        blocks_compared++;
      end

      // the error shows, and updates the loop if TR_EN is set in that clock
      if (error_cycle_q.size() != 0 && error_cycle_q[0] == cycle) begin
        check(sext16(32'(dut.st_tr_err)) == error_value_q[0], $sformatf(
              "TR_ERR %0d in clock %0d, model %0d", $signed(dut.st_tr_err), cycle,
              error_value_q[0]));
        if (dut.cfg_eff_tr_en) begin
          ldbm_dpi_tr_update(model, error_value_q[0], int'(dut.cfg_tr_gain_kp_shift),
                             int'(dut.cfg_tr_gain_ki_shift));
          phase_cycle_q.push_back(cycle + 3);
          phase_value_q.push_back(ldbm_dpi_tr_phase(model));
        end
        void'(error_cycle_q.pop_front());
        void'(error_value_q.pop_front());
      end

      if (phase_cycle_q.size() != 0 && phase_cycle_q[0] == cycle) begin
        check(tr_valid && tr_phase == 16'(phase_value_q[0]), $sformatf(
              "clock %0d: tr_valid %0b phase %h, model %h", cycle, tr_valid, tr_phase,
              16'(phase_value_q[0])));
        updates_compared++;
        void'(phase_cycle_q.pop_front());
        void'(phase_value_q.pop_front());
      end else if (compare_on && tr_valid) begin
        check(1'b0, $sformatf("clock %0d: tr_valid without a model update", cycle));
      end
    end
  end

  initial begin
    logic [31:0] value;
    int link;
    int scan_est;
    int writes_in_bank;
    if (!$value$plusargs("NAME=%s", name)) name = "seq_bank_hold";
    model = ldbm_dpi_tr_new(LANES);

    #0.1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    force dut.inc_slip_x = 9'd0;
    force dut.inc_slip_y = 9'd0;
    write_reg(ADDR_PMON_SNR_MIN, 32'd0);
    write_reg(ADDR_ING_PWR_WIN, 32'd2);
    write_reg(ADDR_ING_LOS, {16'd2, 16'h0100});
    write_reg(ADDR_STALL_CLOCKS, STALL_CLOCKS);
    write_reg(ADDR_SCAN_CTRL, 32'h0000_0300);
    write_reg(ADDR_SEQ_TR_ERR_MAX, 32'hFFFF);

    // active sections 0 and 2 from a manual commit
    write_reg(ADDR_SEC_BASE, 32'h1900);
    write_reg(ADDR_SEC_BASE + 4, 32'd40);
    write_reg(ADDR_SEC_BASE + 2 * SEC_STRIDE, 32'h1900);
    write_reg(ADDR_SEC_BASE + 2 * SEC_STRIDE + 4, 32'hFFF1);
    write_reg(ADDR_SEC_BASE + SEC_STRIDE + 4, 32'hFF38);
    write_reg(ADDR_COMMIT, 32'd1);
    do read_reg(ADDR_STATUS, value); while (value[ST_COMMIT_BUSY]);
    read_reg(ADDR_CD_SECSUM, value);
    check(sext16(value) == ACTIVE_SECSUM, $sformatf("CD_SECSUM %0d after the manual commit",
                                                    sext16(value)));
    check_correction("after the manual commit", link);
    check(link == ACTIVE_SECSUM, "manual commit link dispersion");

    // host edits in the shadow while the sequencer scans, never committed
    write_reg(ADDR_CTRL, 32'd1);
    wait_state(SEQ_SCAN, LOCK_LIMIT, "no CD_SCAN");
    $display("%s: CD_SCAN in clock %0d", name, cycle);
    ldbm_dpi_tr_load(model, ACTIVE_SECSUM);
    compare_on = 1'b1;
    write_reg(ADDR_SEC_BASE + 4, 32'd300);
    write_reg(ADDR_SEC_BASE + SEC_STRIDE, 32'h1900);

    // one more edit, and a refused COMMIT, inside the bank update
    writes_in_bank = 0;
    wait (dut.regs_bank_busy);
    $display("%s: bank update from clock %0d", name, cycle);
    if (!dut.regs_bank_swap) begin
      write_reg(ADDR_SEC_BASE + 2 * SEC_STRIDE + 4, 32'd500);
      writes_in_bank++;
    end
    if (dut.regs_bank_busy) begin
      write_reg(ADDR_COMMIT, 32'd1, 1'b1);
      writes_in_bank++;
    end
    check(writes_in_bank > 0, "no access inside the bank update");
    wait (!dut.regs_bank_busy);
    repeat (2) @(posedge clk);
    check(swapped, "bank update ended without a swap");
    read_reg(ADDR_SEC_BASE + 4, value);
    check(value == 32'd300, "shadow edit of section 0 lost");
    read_reg(ADDR_SEC_BASE + SEC_STRIDE, value);
    check(value == 32'h1900, "shadow edit of section 1 lost");

    // the correction is that of SCAN_EST, the bank target plus the active sections
    scan_est = int'($signed(dut.seq_scan_est));
    read_reg(ADDR_CD_SECSUM, value);
    check(sext16(value) == ACTIVE_SECSUM, "CD_SECSUM changed by the bank update");
    check_correction("after the bank update", link);
    check(link == bank_link(scan_est), $sformatf(
          "link dispersion %0d after the bank update, SCAN_EST %0d", link, scan_est));

    // more edits while the loop runs on the active values
    wait_state(SEQ_TIMING, LOCK_LIMIT, "no TIMING_LOCK");
    write_reg(ADDR_SEC_BASE + 3 * SEC_STRIDE, 32'h1900);
    write_reg(ADDR_SEC_BASE + 3 * SEC_STRIDE + 4, 32'd777);
    while (blocks_compared < BLOCKS_COMPARED || error_cycle_q.size() != 0 ||
           phase_cycle_q.size() != 0)
    @(posedge clk);
    compare_on = 1'b0;
    check_correction("after the loop ran", link);
    check(link == bank_link(scan_est), "link dispersion moved while the edits were held");

    // the host commit brings the edits into use
    write_reg(ADDR_COMMIT, 32'd1);
    do read_reg(ADDR_STATUS, value); while (value[ST_COMMIT_BUSY]);
    read_reg(ADDR_CD_SECSUM, value);
    check(sext16(value) == 300 - 200 + 500 + 777, $sformatf("CD_SECSUM %0d after the host commit",
                                                            sext16(value)));
    check_correction("after the host commit", link);
    check(link == scan_est, "link dispersion after the host commit");

    check(tr_valid_before_swap == 0, "loop updated before the bank swap");
    check(updates_compared > 100, $sformatf("only %0d loop updates compared", updates_compared));
    $display("%s: SCAN_EST %0d, swap in clock %0d, %0d blocks and %0d loop updates compared", name,
             scan_est, swap_cycle, blocks_compared, updates_compared);
    if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule
