module tb_seq_bank;

  import ldb_tb_pkg::*;

  parameter int LANES = 16;

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int BLOCKS_COMPARED = 400;
  localparam int BAND_W = 8 * LANES;
  localparam int OFFSETS = LANES / 4;
  localparam int LOG2_N = $clog2(4 * LANES);
  // clock 0 of the block to the first clock that shows its e in TR_ERR (timing page, Latency)
  localparam int ERROR_LATENCY = 1 + 1 + 4 + $clog2(LANES / 4) + 2;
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

  `include "ldb_tb_top.svh"
  `include "tb_seq_host.svh"

  string name;

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
  endfunction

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
          "%s: correction does not match CD_ACTIVE %0d plus CD_SECSUM %0d",
          when,
          sext16(
              active
          ),
          sext16(
              secsum
          )
          ));
  endtask

  // the bank target is formed from the sections of the manual commit, which stay active
  localparam int ACTIVE_SECSUM = 25;

  localparam int BULK_MAX = 7500 * LANES / 256;

  // the bulk is saturated to its range, and the sections keep their own sum
  function automatic int bulk_of(input int estimate, input int secsum);
    int target;
    target = estimate - secsum;
    if (target > BULK_MAX) target = BULK_MAX;
    if (target < -BULK_MAX) target = -BULK_MAX;
    return target;
  endfunction

  function automatic int link_of(input int estimate, input int secsum);
    return bulk_of(estimate, secsum) + secsum;
  endfunction

  function automatic int bank_link(input int estimate);
    return link_of(estimate, ACTIVE_SECSUM);
  endfunction

  // detector and loop against the model, from CD_SCAN on
  chandle model;
  bit compare_on = 1'b0;
  bit swapped = 1'b0;
  longint swap_cycle = -1;
  bit bank_done = 1'b0;
  longint bank_busy_cycle = -1;
  longint bank_done_cycle = -1;
  int blocks_compared = 0;
  int updates_compared = 0;
  int tr_valid_before_done = 0;
  bit [BAND_W-1:0] band_x0;
  bit [BAND_W-1:0] band_y0;
  longint block_start;
  longint error_cycle_q[$];
  int error_value_q[$];
  longint phase_cycle_q[$];
  int phase_value_q[$];

  // loop settings of the clock before, as the timing unit samples them
  logic tr_en_q = 1'b0;
  logic [4:0] kp_shift_q = '0;
  logic [4:0] ki_shift_q = '0;

  always @(posedge clk) begin
    tr_en_q    <= dut.cfg_eff_tr_en;
    kp_shift_q <= dut.cfg_tr_gain_kp_shift;
    ki_shift_q <= dut.cfg_tr_gain_ki_shift;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (dut.regs_bank_swap && !swapped) begin
        swapped = 1'b1;
        swap_cycle = cycle;
        ldbm_dpi_tr_load(model, bank_link(int'($signed(dut.seq_scan_est))));
      end
      if (dut.regs_bank_busy && bank_busy_cycle < 0) bank_busy_cycle = cycle;
      if (dut.regs_bank_busy && dut.regs_bank_done && !bank_done) begin
        bank_done = 1'b1;
        bank_done_cycle = cycle;
      end
      if (tr_valid && !bank_done) tr_valid_before_done++;

      // blocks: clock 0 then clock 1 of the same block
      if (dut.cdb_bin_valid && !dut.cdb_bin_half) begin
        band_x0 = dut.cdb_band_x;
        band_y0 = dut.cdb_band_y;
        block_start = cycle;
      end else if (dut.cdb_bin_valid && dut.cdb_bin_half && compare_on &&
                   blocks_compared < BLOCKS_COMPARED) begin
        error_value_q.push_back(ldbm_dpi_tr_block(
                                model, band_x0, band_y0, dut.cdb_band_x, dut.cdb_band_y));
        error_cycle_q.push_back(block_start + ERROR_LATENCY);
        blocks_compared++;
      end

      // the error shows, and updates the loop if TR_EN was set in the clock before, which the
      // timing unit samples
      if (error_cycle_q.size() != 0 && error_cycle_q[0] == cycle) begin
        check(sext16(32'(dut.st_tr_err)) == error_value_q[0], $sformatf(
              "TR_ERR %0d in clock %0d, model %0d", $signed(dut.st_tr_err), cycle, error_value_q[0]
              ));
        if (tr_en_q) begin
          ldbm_dpi_tr_update(model, error_value_q[0], int'(kp_shift_q), int'(ki_shift_q));
          phase_cycle_q.push_back(cycle + 3);
          phase_value_q.push_back(ldbm_dpi_tr_phase(model));
        end
        void'(error_cycle_q.pop_front());
        void'(error_value_q.pop_front());
      end

      if (phase_cycle_q.size() != 0 && phase_cycle_q[0] == cycle) begin
        check(tr_valid && tr_phase == 16'(phase_value_q[0]), $sformatf(
              "clock %0d: tr_valid %0b phase %h, model %h",
              cycle,
              tr_valid,
              tr_phase,
              16'(phase_value_q[0])
              ));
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
    int bulk_before;
    int scan_est;
    int writes_in_bank;
    if (!$value$plusargs("NAME=%s", name)) name = "seq_bank_hold";
    bench = name;
    watchdog_limit = WATCHDOG_CLOCKS;
    model = ldbm_dpi_tr_new(LANES);

    start_block();

    // active sections 0 and 2 from a manual commit
    write_reg(ADDR_SEC_BASE, 32'h1900);
    write_reg(ADDR_SEC_BASE + 4, 32'd40);
    write_reg(ADDR_SEC_BASE + 2 * SEC_STRIDE, 32'h1900);
    write_reg(ADDR_SEC_BASE + 2 * SEC_STRIDE + 4, 32'hFFF1);
    write_reg(ADDR_SEC_BASE + SEC_STRIDE + 4, 32'hFF38);
    write_reg(ADDR_COMMIT, 32'd1);
    do read_reg(ADDR_STATUS, value); while (value[ST_COMMIT_BUSY]);
    read_reg(ADDR_CD_SECSUM, value);
    check(sext16(value) == ACTIVE_SECSUM, $sformatf(
          "CD_SECSUM %0d after the manual commit", sext16(value)));
    check_correction("after the manual commit", link);
    check(link == ACTIVE_SECSUM, "manual commit link dispersion");
    bulk_before = link - ACTIVE_SECSUM;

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
    check(bank_done, "bank update ended without regs_bank_done");

    // a target equal to CD_ACTIVE writes no bank and ends two clocks after the request is taken
    scan_est = int'($signed(dut.seq_scan_est));
    if (bulk_of(scan_est, ACTIVE_SECSUM) != bulk_before) begin
      check(swapped, "bank update ended without a swap");
      check(swap_cycle == bank_done_cycle, $sformatf(
            "swap in clock %0d, regs_bank_done in clock %0d", swap_cycle, bank_done_cycle));
    end else begin
      check(!swapped, $sformatf("bank swapped for a target equal to CD_ACTIVE %0d", bulk_before));
      check(bank_done_cycle == bank_busy_cycle + 1, $sformatf(
            "target equal to CD_ACTIVE: busy from clock %0d, regs_bank_done in clock %0d",
            bank_busy_cycle,
            bank_done_cycle
            ));
    end
    read_reg(ADDR_SEC_BASE + 4, value);
    check(value == 32'd300, "shadow edit of section 0 lost");
    read_reg(ADDR_SEC_BASE + SEC_STRIDE, value);
    check(value == 32'h1900, "shadow edit of section 1 lost");

    // the correction is that of SCAN_EST, the bank target plus the active sections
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
    check(sext16(value) == 300 - 200 + 500 + 777, $sformatf(
          "CD_SECSUM %0d after the host commit", sext16(value)));
    check_correction("after the host commit", link);
    check(link == link_of(scan_est, 300 - 200 + 500 + 777), "link dispersion after the host commit");

    check(tr_valid_before_done == 0, "loop updated before the bank update ended");
    check(updates_compared > 100, $sformatf("only %0d loop updates compared", updates_compared));
    $display("%s: SCAN_EST %0d, bank done in clock %0d, swap in clock %0d, %0d blocks and %0d loop updates compared",
             name, scan_est, bank_done_cycle, swap_cycle, blocks_compared, updates_compared);
    finish_run(name);
  end

endmodule
