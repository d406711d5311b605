module tb_trm;
  import ldb_tb_pkg::*;

  parameter int LANES = 16;
  parameter int BLOCKS = 1500;

  localparam int BAND_W = 8 * LANES;
  localparam int MAX_CYCLES = 100000;
  localparam int SETTLE = 20;
  // clock 1 of the block, the port samples, four stages, the adder levels, the two-clock sum and e
  localparam int ERROR_LATENCY = 1 + 1 + 4 + $clog2(LANES / 4) + 2;

  import "DPI-C" function chandle ldbm_dpi_tr_new(input int lanes);
  import "DPI-C" function int ldbm_dpi_tr_link(
    input int bulk,
    input bit [95:0] sec_disp,
    input bit [5:0] bypass
  );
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
  import "DPI-C" function void ldbm_dpi_tr_write(
    input chandle handle,
    input int phase
  );
  import "DPI-C" function int ldbm_dpi_tr_phase(input chandle handle);

  localparam real HALF_PERIOD = 1.0;

  `include "ldb_tb_unit.svh"

  logic [BAND_W-1:0] tr_band_x;
  logic [BAND_W-1:0] tr_band_y;
  logic tr_bin_valid;
  logic tr_bin_half;
  logic tr_bin_token;
  logic commit_now;
  logic [15:0] cdc_disp;
  logic [95:0] sh_sec_disp;
  logic [5:0] sh_sec_ctrl_bypass;
  logic [15:0] regs_cd_secsum;
  logic regs_bank_busy;
  logic tr_swap;
  logic cfg_eff_tr_en;
  logic [4:0] cfg_tr_gain_kp_shift;
  logic [4:0] cfg_tr_gain_ki_shift;
  logic [15:0] cfg_tr_phase;
  logic tr_phase_wr;
  logic [15:0] tr_phase;
  logic tr_valid;
  logic [15:0] st_tr_err;

  ldb_timing #(
    .LANES(LANES)
  ) u_dut (
    .clk(clk),
    .rst_n({3{rst_n}}),
    .tr_band_x(tr_band_x),
    .tr_band_y(tr_band_y),
    .tr_bin_valid(tr_bin_valid),
    .tr_bin_half(tr_bin_half),
    .tr_bin_token(tr_bin_token),
    .commit_now(commit_now),
    .tr_swap(tr_swap),
    .cdc_disp(cdc_disp),
    .sh_sec_disp(sh_sec_disp),
    .sh_sec_ctrl_bypass(sh_sec_ctrl_bypass),
    .regs_cd_secsum(regs_cd_secsum),
    .regs_bank_busy(regs_bank_busy),
    .cfg_eff_tr_en(cfg_eff_tr_en),
    .cfg_tr_gain_kp_shift(cfg_tr_gain_kp_shift),
    .cfg_tr_gain_ki_shift(cfg_tr_gain_ki_shift),
    .cfg_tr_phase(cfg_tr_phase),
    .tr_phase_wr(tr_phase_wr),
    .tr_phase(tr_phase),
    .tr_valid(tr_valid),
    .st_tr_err(st_tr_err)
  );

  chandle model;
  int cycle;
  int blocks;
  int updates;
  int writes;
  int cancelled;
  int commits;
  int immediate_commits;
  int half;
  int gap;
  int error_latency;
  int token_cycle;
  bit [BAND_W-1:0] band[4];
  bit pending_write;
  bit write_due;
  logic [15:0] write_phase_due;
  int settings_cycle;

  // sequencer bank updates with host edits held in the shadow
  bit bank_mode;
  bit late_mode;
  bit stall_hold;
  int settings_lead;
  bit bank_ending;
  string test_name;
  int bank_start_cycle;
  int bank_swaps;
  int bank_swaps_at_stall;
  int host_edits;
  int active_secsum;

  // blocks whose error has not updated the model yet
  int block_error_q[$];
  int block_cycle_q[$];
  // tr_valid events, the phase with the TR_ERR of three clocks before, which a host write leaves out
  word_scoreboard #(
      .SAMPLES (1),
      .SAMPLE_W(16),
      .SIDE_W  (32)
  ) event_sb;
  int err_history[int];

  function automatic bit [BAND_W-1:0] random_band();
    bit [BAND_W-1:0] value;
    int limit;
    limit = ($urandom_range(9) == 0) ? 32767 : 3000;
    for (int part = 0; part < LANES / 2; part++) value[16*part+:16] = 16'(uniform(limit));
    return value;
  endfunction

  function automatic int link_disp();
    return ldbm_dpi_tr_link(int'(cdc_disp), sh_sec_disp, sh_sec_ctrl_bypass);
  endfunction

  function automatic int section_sum(input bit [95:0] disp, input bit [5:0] bypass);
    int sum;
    sum = 0;
    for (int s = 0; s < 6; s++) if (!bypass[s]) sum += int'($signed(disp[16*s+:16]));
    if (sum > 32767) sum = 32767;
    if (sum < -32767) sum = -32767;
    return sum;
  endfunction

  // a host commit makes the shadow sections active
  task automatic commit_sections();
    active_secsum = section_sum(sh_sec_disp, sh_sec_ctrl_bypass);
    regs_cd_secsum <= 16'(active_secsum);
  endtask

  // the swap brings the bank target with the sections already active
  function automatic int bank_link_disp();
    return int'($signed(cdc_disp)) + active_secsum;
  endfunction

  task automatic host_edit();
    for (int s = 0; s < 6; s++) sh_sec_disp[16*s+:16] = 16'(uniform(150));
    sh_sec_ctrl_bypass = 6'($urandom);
    settings_cycle = cycle;
    host_edits++;
  endtask

  // the bank busy input falls in the clock after the swap
  task automatic bank_step();
    if (bank_ending) begin
      regs_bank_busy <= 1'b0;
      bank_ending = 1'b0;
    end else if (!regs_bank_busy) begin
      if (token_cycle < 0 && $urandom_range(199) == 0) begin
        regs_bank_busy <= 1'b1;
        bank_start_cycle = cycle;
        cdc_disp = 16'(uniform(468));
        settings_cycle = cycle;
      end
    end else if ($urandom_range(7) == 0) host_edit();
  endtask

  function automatic bit bank_ready();
    return regs_bank_busy && !bank_ending && cycle - bank_start_cycle > SETTLE;
  endfunction

  task automatic bank_swap(input bit at_stall);
    tr_swap <= 1'b1;
    ldbm_dpi_tr_load(model, bank_link_disp());
    bank_ending = 1'b1;
    settings_cycle = cycle;
    bank_swaps++;
    if (at_stall) bank_swaps_at_stall++;
  endtask

  // the corrections follow the settings a few clocks late, so a commit waits for them
  task automatic new_settings();
    settings_cycle = cycle;
    cdc_disp = 16'(uniform(468));
    for (int s = 0; s < 6; s++) sh_sec_disp[16*s+:16] = 16'(uniform(150));
    sh_sec_ctrl_bypass = 6'($urandom);
  endtask

  // start of a block: both clocks are driven back to back
  task automatic start_block();
    int token;
    int error;
    for (int part = 0; part < 4; part++) band[part] = random_band();
    token = (token_cycle < 0 && !regs_bank_busy && cycle - settings_cycle > SETTLE &&
             $urandom_range(15) == 0) ? 1 : 0;
    if (token != 0) begin
      ldbm_dpi_tr_load(model, link_disp());
      commit_sections();
      token_cycle = cycle;
      commits++;
    end else if (bank_ready()) bank_swap(1'b0);
    error = ldbm_dpi_tr_block(model, band[0], band[1], band[2], band[3]);
    tr_bin_valid <= 1'b1;
    tr_bin_half <= 1'b0;
    tr_bin_token <= token[0];
    tr_band_x <= band[0];
    tr_band_y <= band[1];
    block_error_q.push_back(error);
    block_cycle_q.push_back(cycle);
    half = 1;
    blocks++;
  endtask

  // model loop, clock by clock: updates land two clocks after the error shows
  task automatic run_model(bit write);
    int error_cycle;
    if (error_latency >= 0) begin
      while (block_cycle_q.size() != 0 && block_cycle_q[0] + error_latency + 2 <= cycle) begin
        error_cycle = block_cycle_q[0] + error_latency;
        if (write && error_cycle >= cycle - 2) break;
        ldbm_dpi_tr_update(model, block_error_q[0], cfg_tr_gain_kp_shift, cfg_tr_gain_ki_shift);
        event_sb.push(16'(ldbm_dpi_tr_phase(model)), 32'(block_error_q[0]), error_cycle + 3);
        void'(block_error_q.pop_front());
        void'(block_cycle_q.pop_front());
        updates++;
      end
    end
    if (write) begin
      while (block_cycle_q.size() != 0 && block_cycle_q[0] + error_latency <= cycle) begin
        void'(block_error_q.pop_front());
        void'(block_cycle_q.pop_front());
        cancelled++;
      end
      ldbm_dpi_tr_write(model, int'(write_phase_due));
      event_sb.push(16'(ldbm_dpi_tr_phase(model)), '0, cycle + 1, '1, '0);
      writes++;
    end
  endtask

  task automatic check_events();
    err_history[cycle] = int'($signed(st_tr_err));
    if (tr_valid !== 1'b1) begin
      void'(event_sb.missed(cycle));
      return;
    end
    void'(event_sb.compare(tr_phase, err_history.exists(cycle - 3) ? 32'(err_history[cycle-3]) : '0,
                           cycle));
  endtask

  task automatic drive();
    bit write;
    tr_bin_valid <= 1'b0;
    tr_bin_half <= $urandom_range(1);
    tr_bin_token <= $urandom_range(1);
    tr_band_x <= random_band();
    tr_band_y <= random_band();
    tr_phase_wr <= 1'b0;
    commit_now <= 1'b0;
    tr_swap <= 1'b0;
    if (bank_mode) bank_step();

    // the token block settles before the settings change again
    if (token_cycle >= 0 && cycle - token_cycle > 60) begin
      token_cycle = -1;
      new_settings();
    end

    write = error_latency >= 0 && $urandom_range(60) == 0;
    if (write) begin
      cfg_tr_phase = 16'($urandom);
      tr_phase_wr <= 1'b1;
    end

    if (half == 1) begin
      tr_bin_valid <= 1'b1;
      tr_bin_half <= 1'b1;
      tr_bin_token <= 1'b0;
      tr_band_x <= band[2];
      tr_band_y <= band[3];
      half = 0;
    end else if (blocks < BLOCKS) begin
      if (gap > 0) begin
        gap--;
        if (stall_hold) begin
          if (gap == 0) stall_hold = 1'b0;
        end else begin
          if (gap == settings_lead && token_cycle < 0 && !regs_bank_busy) new_settings();
          if (gap == 0 && bank_ready()) bank_swap(1'b1);
          else if (gap == 0 && token_cycle < 0 && !regs_bank_busy && block_cycle_q.size() == 0 &&
                   cycle - settings_cycle >= settings_lead) begin
            commit_now <= 1'b1;
            ldbm_dpi_tr_load(model, link_disp());
            commit_sections();
            immediate_commits++;

            // the stall goes on, so the correction has time to settle before the next bins
            if (late_mode) begin
              gap = 10;
              stall_hold = 1'b1;
            end
          end
        end
      end else if ($urandom_range(99) == 0 && error_latency >= 0) gap = 40 + $urandom_range(20);
      else if ($urandom_range(2) != 0) start_block();
    end
    if (write) pending_write = 1'b1;
  endtask

  initial begin
    model = ldbm_dpi_tr_new(LANES);
    tr_bin_valid = 1'b0;
    tr_bin_half = 1'b0;
    tr_bin_token = 1'b0;
    tr_band_x = '0;
    tr_band_y = '0;
    commit_now = 1'b0;
    tr_swap = 1'b0;
    regs_bank_busy = 1'b0;
    regs_cd_secsum = '0;
    active_secsum = 0;
    bank_mode = $test$plusargs("BANK");
    late_mode = $test$plusargs("LATE");
    stall_hold = 1'b0;
    settings_lead = late_mode ? 3 : SETTLE + 1;
    bank_ending = 1'b0;
    test_name = LANES == 16 ? "trm" : $sformatf("trm_l%0d", LANES);
    void'($value$plusargs("NAME=%s", test_name));
    cfg_eff_tr_en = 1'b1;
    cfg_tr_gain_kp_shift = 5'd5;
    cfg_tr_gain_ki_shift = 5'd12;
    cfg_tr_phase = '0;
    tr_phase_wr = 1'b0;
    write_due = 1'b0;
    write_phase_due = '0;
    error_latency = ERROR_LATENCY;
    token_cycle = -1;
    new_settings();
    // built after the last random draw of this process, which its seeding would move
    bench = "timing";
    event_sb = new("tr_valid event", "TR_ERR three clocks before");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      check_events();
      drive();
      // the unit samples the write at its port, so the model takes it a clock later
      run_model(write_due);
      write_due = pending_write;
      write_phase_due = cfg_tr_phase;
      pending_write = 1'b0;
      if (blocks >= BLOCKS && half == 0 && block_cycle_q.size() == 0 && event_sb.pending() == 0 &&
          !write_due)
        finish_test();
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
  end

  task automatic finish_test();
    $display("timing: %0d blocks, %0d loop updates, %0d writes cancelling %0d updates, %0d commits by token, %0d by commit_now",
             blocks, updates, writes, cancelled, commits, immediate_commits);
    if (updates < 100 || writes < 5 || commits < 5 || immediate_commits < 1)
      fail("too few updates, writes or commits");
    if (bank_mode) begin
      $display("timing: %0d bank swaps (%0d at a stall), %0d host edits held in the shadow",
               bank_swaps, bank_swaps_at_stall, host_edits);
      if (bank_swaps < 5 || bank_swaps_at_stall < 1 || host_edits < 20)
        fail("too few bank swaps or host edits");
    end
    finish_run(test_name);
  endtask

endmodule
