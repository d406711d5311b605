module tb_regs #(
    parameter int LANES = 16
);

  import ldb_tb_pkg::*;

  localparam int GEN_CLOCKS = 40;
  localparam int NEVER = 32'h7FFF_FFFF;
  localparam int WATCHDOG_CLOCKS = 200000;

  // register kinds
  localparam int K_RW = 0;
  localparam int K_SH = 1;
  localparam int K_RO = 2;
  localparam int K_CNT = 3;
  localparam int K_W1C = 4;
  localparam int K_WO = 5;
  localparam int K_UNIT = 6;

  logic clk = 1'b0;
  logic rst_n_async;
  wire  rst_n;

  always #5 clk = !clk;

  // apb
  logic psel, penable, pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  wire  [31:0] prdata;
  wire pready, pslverr, irq;

  // chain side
  logic adc_valid;
  logic pk_token_out;
  logic cdc_busy, cdc_done;
  wire ing_token_in, commit_now, cdc_start;
  wire [15:0] cdc_disp;
  wire regs_commit_busy, regs_stall;
  wire regs_bank_busy, regs_bank_done, regs_bank_swap;
  logic seq_bank_req = 1'b0;
  logic cdb_bin_valid_early = 1'b0;
  logic cdb_bin_half_early = 1'b0;
  logic [1:0] bin_valid_pipe = 2'b00;
  logic [1:0] bin_half_pipe = 2'b00;
  wire cdb_bin_valid = bin_valid_pipe[1];
  wire cdb_bin_half = bin_half_pipe[1];
  wire [15:0] regs_cd_active, regs_cd_secsum;

  // unit status and sequencer
  logic seq_llr_en, seq_tr_en, seq_foe_en, seq_cpr_en, seq_foe_acq, seq_foe_track;
  logic [ 1:0] seq_mimo_mode;
  logic [15:0] seq_scan_est;
  logic [ 3:0] st_seq_state;
  logic st_locked, st_los, st_cd_bank_sel, st_cap_busy, st_cap_done, st_cap_ready;
  logic [23:0] st_cap_data, st_foe_est, st_foe_freq;
  logic [27:0] st_foe_track_sum;
  logic [27:0] st_ing_iq_x, st_ing_iq_y;
  logic [79:0] st_ing_power;
  logic [63:0] st_ing_dc;
  logic [15:0] st_tr_phase, st_tr_err, st_cpr_phase_x, st_cpr_phase_y;
  logic [31:0] st_scan_cost, st_mimo_tap, st_pmon_sig_x, st_pmon_err_x, st_pmon_sig_y;
  logic [31:0] st_pmon_err_y;
  logic [$clog2(LANES):0] inc_clip_xi, inc_clip_xq, inc_clip_yi, inc_clip_yq;
  logic [8:0] inc_slip_x, inc_slip_y;
  logic inc_overflow, inc_partial, inc_reacq, inc_cma_restart;
  logic inc_mimo_drop, inc_mimo_repeat;
  logic ev_lock_lost, ev_locked, ev_cap_done;

  // unit side outputs
  wire [ 14:0] sh_ing_skew_int;
  wire [383:0] sh_ing_skew_coef;
  wire [ 15:0] sh_cd_disp;
  wire [  4:0] sh_cd_trim;
  wire [ 10:0] sh_cd_edge;
  wire [5:0] sh_sec_ctrl_bypass, sh_sec_ctrl_taylor2, sh_sec_ctrl_smooth_en;
  wire [29:0] sh_sec_ctrl_taps;
  wire [95:0] sh_sec_disp, sh_sec_gamma;
  wire [179:0] sh_sec_smooth;
  wire [1559:0] sh_sec_coef;
  wire [3:0] sh_mimo_taps;
  wire [2:0] sh_cpr_win;
  wire [1:0] sh_format;
  wire [11:0] sh_llr_scale;
  wire cfg_ctrl_auto, cfg_eff_llr_en, cfg_eff_tr_en, cfg_eff_foe_en, cfg_eff_cpr_en;
  wire [ 1:0] cfg_eff_mimo_mode;
  wire [15:0] cfg_eff_scan_est;
  wire cfg_ing_ctrl_dc_en, cfg_ing_ctrl_iq_en, cfg_ing_ctrl_iq_adapt;
  wire [3:0] cfg_ing_ctrl_dc_shift, cfg_ing_ctrl_iq_shift;
  wire [7:0] cfg_ing_ctrl_clip_freeze;
  wire [3:0] cfg_ing_pwr_win_log2_words;
  wire [15:0] cfg_ing_los_thresh, cfg_ing_los_words;
  wire [27:0] cfg_ing_iq_host_x, cfg_ing_iq_host_y;
  wire [4:0] cfg_tr_gain_kp_shift, cfg_tr_gain_ki_shift;
  wire [15:0] cfg_tr_phase;
  wire tr_phase_wr;
  wire [3:0] cfg_scan_ctrl_log2_blocks;
  wire scan_start;
  wire [15:0] cfg_scan_step_coarse, cfg_scan_step_fine;
  wire [3:0] cfg_mimo_ctrl_mu_shift;
  wire cfg_mimo_ctrl_init_spike, mimo_init;
  wire [19:0] cfg_mimo_cma_r2;
  wire [15:0] cfg_mimo_sing;
  wire [7:0] cfg_mimo_centre_thresh;
  wire cfg_mimo_centre_en;
  wire [1:0] cfg_mimo_tap_sel_filter;
  wire [3:0] cfg_mimo_tap_sel_tap;
  wire [31:0] cfg_mimo_tap_data;
  wire mimo_tap_wr;
  wire [3:0] cfg_foe_ctrl_log2_avg, cfg_foe_ctrl_gain_shift;
  wire cfg_foe_ctrl_acq;
  wire cfg_foe_ctrl_track;
  wire cfg_foe_ctrl_freeze;
  wire [7:0] cfg_foe_track_gain;
  wire [23:0] cfg_foe_freq;
  wire foe_freq_wr;
  wire [15:0] cfg_cpr_slip;
  wire [4:0] cfg_pmon_ctrl_log2_symbols;
  wire [15:0] cfg_pmon_snr_min;
  wire pmon_ctrl_wr;
  wire [15:0] cfg_seq_to_signal, cfg_seq_to_scan, cfg_seq_to_timing, cfg_seq_to_cma;
  wire [15:0] cfg_seq_to_freq, cfg_seq_to_radius, cfg_seq_to_dd, cfg_seq_slip_max;
  wire [15:0] cfg_seq_tr_err_max;
  wire [3:0] cfg_cap_ctrl_tap;
  wire cfg_cap_ctrl_pol;
  wire [3:0] cfg_cap_ctrl_trig;
  wire cap_start;
  wire [5:0] cfg_cap_addr_word;
  wire [15:0] cfg_cap_addr_lane;

  // as in the top, the block takes one leaf per reset group, and the bench one more
  wire [14:0] rst_group_n;

  ldb_rst_sync #(
      .COPIES(16),
      .DEPTH (2)
  ) u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_async),
      .rst_n_out({rst_group_n, rst_n})
  );

  ldb_regs #(
      .LANES(LANES)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_group_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .irq                       (irq),
      .adc_valid                 (adc_valid),
      .ing_token_in              (ing_token_in),
      .commit_now                (commit_now),
      .pk_token_out              (pk_token_out),
      .cdc_start                 (cdc_start),
      .cdc_disp                  (cdc_disp),
      .cdc_busy                  (cdc_busy),
      .cdc_done                  (cdc_done),
      .regs_commit_busy          (regs_commit_busy),
      .regs_bank_busy            (regs_bank_busy),
      .regs_stall                (regs_stall),
      .seq_bank_req              (seq_bank_req),
      .cdb_bin_valid_early       (cdb_bin_valid_early),
      .cdb_bin_half_early        (cdb_bin_half_early),
      .regs_bank_done            (regs_bank_done),
      .regs_bank_swap            (regs_bank_swap),
      .regs_format_active        (),
      .regs_format_done          (),
      .scan_host_done            (1'b0),
      .scan_result               (16'd0),
      .regs_cd_active            (regs_cd_active),
      .regs_cd_secsum            (regs_cd_secsum),
      .sh_ing_skew_int           (sh_ing_skew_int),
      .sh_ing_skew_coef          (sh_ing_skew_coef),
      .sh_cd_disp                (sh_cd_disp),
      .sh_cd_trim                (sh_cd_trim),
      .sh_cd_edge                (sh_cd_edge),
      .sh_sec_ctrl_bypass        (sh_sec_ctrl_bypass),
      .sh_sec_ctrl_taylor2       (sh_sec_ctrl_taylor2),
      .sh_sec_ctrl_smooth_en     (sh_sec_ctrl_smooth_en),
      .sh_sec_ctrl_taps          (sh_sec_ctrl_taps),
      .sh_sec_disp               (sh_sec_disp),
      .sh_sec_gamma              (sh_sec_gamma),
      .sh_sec_smooth             (sh_sec_smooth),
      .sh_sec_coef               (sh_sec_coef),
      .sh_mimo_taps              (sh_mimo_taps),
      .sh_cpr_win                (sh_cpr_win),
      .sh_format                 (sh_format),
      .sh_llr_scale              (sh_llr_scale),
      .cfg_ctrl_auto             (cfg_ctrl_auto),
      .cfg_eff_llr_en            (cfg_eff_llr_en),
      .cfg_eff_tr_en             (cfg_eff_tr_en),
      .cfg_eff_foe_en            (cfg_eff_foe_en),
      .cfg_eff_cpr_en            (cfg_eff_cpr_en),
      .cfg_eff_mimo_mode         (cfg_eff_mimo_mode),
      .cfg_eff_scan_est          (cfg_eff_scan_est),
      .cfg_ing_ctrl_dc_en        (cfg_ing_ctrl_dc_en),
      .cfg_ing_ctrl_iq_en        (cfg_ing_ctrl_iq_en),
      .cfg_ing_ctrl_iq_adapt     (cfg_ing_ctrl_iq_adapt),
      .cfg_ing_ctrl_dc_shift     (cfg_ing_ctrl_dc_shift),
      .cfg_ing_ctrl_iq_shift     (cfg_ing_ctrl_iq_shift),
      .cfg_ing_ctrl_clip_freeze  (cfg_ing_ctrl_clip_freeze),
      .cfg_ing_pwr_win_log2_words(cfg_ing_pwr_win_log2_words),
      .cfg_ing_los_thresh        (cfg_ing_los_thresh),
      .cfg_ing_los_words         (cfg_ing_los_words),
      .cfg_ing_iq_host_x         (cfg_ing_iq_host_x),
      .cfg_ing_iq_host_y         (cfg_ing_iq_host_y),
      .cfg_tr_gain_kp_shift      (cfg_tr_gain_kp_shift),
      .cfg_tr_gain_ki_shift      (cfg_tr_gain_ki_shift),
      .cfg_tr_phase              (cfg_tr_phase),
      .tr_phase_wr               (tr_phase_wr),
      .cfg_scan_ctrl_log2_blocks (cfg_scan_ctrl_log2_blocks),
      .scan_start                (scan_start),
      .cfg_scan_step_coarse      (cfg_scan_step_coarse),
      .cfg_scan_step_fine        (cfg_scan_step_fine),
      .cfg_mimo_ctrl_mu_shift    (cfg_mimo_ctrl_mu_shift),
      .cfg_mimo_ctrl_init_spike  (cfg_mimo_ctrl_init_spike),
      .mimo_init                 (mimo_init),
      .cfg_mimo_cma_r2           (cfg_mimo_cma_r2),
      .cfg_mimo_sing             (cfg_mimo_sing),
      .cfg_mimo_centre_thresh    (cfg_mimo_centre_thresh),
      .cfg_mimo_centre_en        (cfg_mimo_centre_en),
      .cfg_mimo_tap_sel_filter   (cfg_mimo_tap_sel_filter),
      .cfg_mimo_tap_sel_tap      (cfg_mimo_tap_sel_tap),
      .cfg_mimo_tap_data         (cfg_mimo_tap_data),
      .mimo_tap_wr               (mimo_tap_wr),
      .cfg_foe_ctrl_log2_avg     (cfg_foe_ctrl_log2_avg),
      .cfg_foe_ctrl_gain_shift   (cfg_foe_ctrl_gain_shift),
      .cfg_foe_ctrl_acq          (cfg_foe_ctrl_acq),
      .cfg_foe_ctrl_track        (cfg_foe_ctrl_track),
      .cfg_foe_ctrl_freeze       (cfg_foe_ctrl_freeze),
      .cfg_foe_track_gain        (cfg_foe_track_gain),
      .cfg_foe_freq              (cfg_foe_freq),
      .foe_freq_wr               (foe_freq_wr),
      .cfg_cpr_slip              (cfg_cpr_slip),
      .cfg_pmon_ctrl_log2_symbols(cfg_pmon_ctrl_log2_symbols),
      .cfg_pmon_snr_min          (cfg_pmon_snr_min),
      .pmon_ctrl_wr              (pmon_ctrl_wr),
      .cfg_seq_to_signal         (cfg_seq_to_signal),
      .cfg_seq_to_scan           (cfg_seq_to_scan),
      .cfg_seq_to_timing         (cfg_seq_to_timing),
      .cfg_seq_to_cma            (cfg_seq_to_cma),
      .cfg_seq_to_freq           (cfg_seq_to_freq),
      .cfg_seq_to_radius         (cfg_seq_to_radius),
      .cfg_seq_to_dd             (cfg_seq_to_dd),
      .cfg_seq_slip_max          (cfg_seq_slip_max),
      .cfg_seq_tr_err_max        (cfg_seq_tr_err_max),
      .cfg_cap_ctrl_tap          (cfg_cap_ctrl_tap),
      .cfg_cap_ctrl_pol          (cfg_cap_ctrl_pol),
      .cfg_cap_ctrl_trig         (cfg_cap_ctrl_trig),
      .cap_start                 (cap_start),
      .cfg_cap_addr_word         (cfg_cap_addr_word),
      .cfg_cap_addr_lane         (cfg_cap_addr_lane),
      .seq_llr_en                (seq_llr_en),
      .seq_tr_en                 (seq_tr_en),
      .seq_foe_en                (seq_foe_en),
      .seq_foe_acq               (seq_foe_acq),
      .seq_cpr_en                (seq_cpr_en),
      .seq_foe_track             (seq_foe_track),
      .seq_mimo_mode             (seq_mimo_mode),
      .seq_scan_est              (seq_scan_est),
      .st_seq_state              (st_seq_state),
      .st_locked                 (st_locked),
      .st_los                    (st_los),
      .st_cd_bank_sel            (st_cd_bank_sel),
      .st_cap_busy               (st_cap_busy),
      .st_cap_done               (st_cap_done),
      .st_cap_data               (st_cap_data),
      .st_cap_ready              (st_cap_ready),
      .st_ing_iq_x               (st_ing_iq_x),
      .st_ing_iq_y               (st_ing_iq_y),
      .st_ing_power              (st_ing_power),
      .st_ing_dc                 (st_ing_dc),
      .st_tr_phase               (st_tr_phase),
      .st_tr_err                 (st_tr_err),
      .st_scan_cost              (st_scan_cost),
      .st_mimo_tap               (st_mimo_tap),
      .st_foe_est                (st_foe_est),
      .st_foe_freq               (st_foe_freq),
      .st_foe_track_sum          (st_foe_track_sum),
      .st_cpr_phase_x            (st_cpr_phase_x),
      .st_cpr_phase_y            (st_cpr_phase_y),
      .st_pmon_sig_x             (st_pmon_sig_x),
      .st_pmon_err_x             (st_pmon_err_x),
      .st_pmon_sig_y             (st_pmon_sig_y),
      .st_pmon_err_y             (st_pmon_err_y),
      .inc_clip_xi               (inc_clip_xi),
      .inc_clip_xq               (inc_clip_xq),
      .inc_clip_yi               (inc_clip_yi),
      .inc_clip_yq               (inc_clip_yq),
      .inc_slip_x                (inc_slip_x),
      .inc_slip_y                (inc_slip_y),
      .inc_overflow              (inc_overflow),
      .inc_partial               (inc_partial),
      .inc_reacq                 (inc_reacq),
      .inc_cma_restart           (inc_cma_restart),
      .inc_mimo_drop             (inc_mimo_drop),
      .inc_mimo_repeat           (inc_mimo_repeat),
      .ev_lock_lost              (ev_lock_lost),
      .ev_locked                 (ev_locked),
      .ev_cap_done               (ev_cap_done)
  );

  bind ldb_regs ldb_apb_chk u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n[RST_ACCESS]),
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
      .rst_n           (rst_n[RST_ACCESS]),
      .adc_valid       (adc_valid),
      .ing_token_in    (ing_token_in),
      .commit_now      (commit_now),
      .pk_token_out    (pk_token_out),
      .cdc_start       (cdc_start),
      .regs_commit_busy(regs_commit_busy),
      .regs_stall      (regs_stall),
      .regs_bank_done  (regs_bank_done)
  );

  // bookkeeping
  string test_name;
  int cycle = 0;
  int first_clock_after_reset = -1;
  logic rst_n_seen = 1'b0;


  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: test did not finish");
  end

  // reset edge
  always @(posedge clk) begin
    if (rst_n && !rst_n_seen) first_clock_after_reset <= cycle;
    rst_n_seen <= rst_n;
  end

  // traffic
  bit traffic_on = 1'b0;
  int valid_percent = 70;

  always @(posedge clk) begin
    adc_valid <= traffic_on && ($urandom_range(99) < valid_percent);
  end

  // command pulses
  int tr_phase_writes = 0, foe_freq_writes = 0, mimo_tap_writes = 0;
  int mimo_inits = 0, scan_starts = 0, cap_starts = 0, pmon_ctrl_writes = 0;
  logic [15:0] last_tr_phase;
  logic [23:0] last_foe_freq;
  logic [31:0] last_mimo_tap;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tr_phase_wr) begin
        tr_phase_writes++;
        last_tr_phase = cfg_tr_phase;
      end
      if (foe_freq_wr) begin
        foe_freq_writes++;
        last_foe_freq = cfg_foe_freq;
      end
      if (mimo_tap_wr) begin
        mimo_tap_writes++;
        last_mimo_tap = cfg_mimo_tap_data;
      end
      if (mimo_init) mimo_inits++;
      if (scan_start) scan_starts++;
      if (cap_start) cap_starts++;
      if (pmon_ctrl_wr) pmon_ctrl_writes++;
    end
  end

  // chain model: generator, token placement, stall and packer
  int stall_setting = 1024;
  int words = 0;
  int expect_place_from = NEVER;
  int expect_now_from = NEVER;
  int pk_words = 4;
  int pk_count = 0;
  int gen_remaining = 0;
  int gen_starts = 0;
  int gen_start_clock = 0;
  int start_meets_done = 0;
  int tokens = 0;
  int commit_nows = 0;
  int completions = 0;
  logic [15:0] gen_disp;
  bit model_busy = 1'b0;
  bit commit_active = 1'b0;
  bit token_seen = 1'b0;
  bit token_pending = 1'b0;
  bit bank_running = 1'b0;
  bit bins_on = 1'b0;
  int bank_dones = 0;
  int bank_swaps = 0;

  // The chain sees each ADC word one clock after the register block, and the commit outputs are
  // aligned with the chain. The packer token reaches the state machine one clock after the port.
  logic adc_valid_chain = 1'b0;
  logic pk_token_q = 1'b0;
  logic bank_req_q = 1'b0;
  logic bank_done_q = 1'b0;
  logic bank_done_qq = 1'b0;
  logic bank_req_drop = 1'b0;
  int idle_chain = 0;
  int stall_setting_last = 1024;

  always @(posedge clk) begin
    adc_valid_chain <= dut.rst_n[dut.RST_COMMIT] && adc_valid;
    pk_token_q <= pk_token_out;
    bank_req_q <= seq_bank_req;
    bank_done_q <= regs_bank_done;
    bank_done_qq <= bank_done_q;
  end

  // block bins at the bank multiply, two clocks per block, flagged two clocks ahead
  always @(posedge clk) begin
    cdb_bin_valid_early <= bins_on && !cdb_bin_valid_early;
    if (cdb_bin_valid_early) cdb_bin_half_early <= !cdb_bin_half_early;
    bin_valid_pipe <= {bin_valid_pipe[0], cdb_bin_valid_early};
    bin_half_pipe <= {bin_half_pipe[0], cdb_bin_half_early};
  end

  always @(posedge clk) begin
    bit stalled;
    bit even;
    bit commit_decoding;

    if (!rst_n) begin
      cdc_busy <= 1'b0;
      cdc_done <= 1'b0;
      pk_token_out <= 1'b0;
      gen_remaining = 0;
      words = 0;
      model_busy = 1'b0;
      commit_active = 1'b0;
      token_seen = 1'b0;
      token_pending = 1'b0;
      bank_running = 1'b0;
      seq_bank_req <= 1'b0;
      bank_req_drop <= 1'b0;
      expect_place_from = NEVER;
      idle_chain = 0;
      stall_setting_last = 1024;
    end else begin
      // STALL counts the clocks without a word at the ingress input
      stalled = (idle_chain >= stall_setting_last);
      // a COMMIT in its first access clock, which holds off a bank update
      commit_decoding = psel && penable && !pready && pwrite && paddr == 16'h000C && pstrb[0] &&
          pwdata[0] && !model_busy;
      even = (words % 2 == 0);

      check(regs_stall == stalled, $sformatf("STALL output at clock %0d", cycle));
      check(regs_commit_busy == model_busy, $sformatf("COMMIT_BUSY at clock %0d", cycle));
      check(regs_bank_busy == bank_running, $sformatf("bank busy output at clock %0d", cycle));

      // sequencer bank update, taken when no commit is pending
      if (regs_bank_swap) begin
        bank_swaps++;
        check(bank_running && !cdc_busy &&
              (stalled || cdb_bin_valid && !cdb_bin_half),
              $sformatf("bank swap not expected at clock %0d", cycle));
      end
      if (regs_bank_done) begin
        bank_dones++;
        check(bank_running, $sformatf("bank done outside a bank update at clock %0d", cycle));
        bank_running = 1'b0;
        model_busy = 1'b0;
        bank_req_drop <= 1'b1;
      end else if (bank_req_q && !bank_done_q && !bank_done_qq && !model_busy && !commit_decoding) begin
        bank_running = 1'b1;
        model_busy = 1'b1;
      end

      // the sequencer drops its request in the clock after it samples the done
      if (bank_req_drop) begin
        seq_bank_req <= 1'b0;
        bank_req_drop <= 1'b0;
      end

      // generator
      if (cdc_start && cdc_done) start_meets_done++;
      cdc_done <= 1'b0;
      if (cdc_start) begin
        check(model_busy, "generator started outside a commit");
        gen_starts++;
        gen_start_clock = cycle;
        gen_disp = cdc_disp;
        gen_remaining = GEN_CLOCKS;
        cdc_busy <= 1'b1;
        expect_place_from = NEVER;
      end else if (gen_remaining > 0) begin
        check(cdc_disp == gen_disp, "cdc_disp changed while the generator runs");
        gen_remaining--;
        if (gen_remaining == 0) begin
          cdc_done <= 1'b1;
          cdc_busy <= 1'b0;
          expect_place_from = cycle + 4;
        end
      end

      // token
      if (ing_token_in) begin
        tokens++;
        check(adc_valid_chain, "token without a valid word");
        check(even, "token on an odd word");
        check(commit_active && !token_seen && cycle >= expect_place_from, $sformatf(
              "token not expected at clock %0d", cycle));
        token_seen = 1'b1;
        token_pending = 1'b1;
        pk_count = 0;
      end else if (commit_active && !token_seen && cycle >= expect_place_from && adc_valid_chain &&
                   even) begin
        check(1'b0, $sformatf("token missing on the even word at clock %0d", cycle));
      end

      // commit_now
      if (commit_now) begin
        commit_nows++;
        check(commit_active && cycle >= expect_place_from && cycle >= expect_now_from && stalled &&
              !adc_valid_chain, $sformatf("commit_now not expected at clock %0d", cycle));
        token_pending = 1'b0;
      end else if (commit_active && cycle >= expect_place_from && cycle >= expect_now_from && stalled &&
                   !adc_valid_chain) begin
        check(1'b0, $sformatf("commit_now missing at clock %0d", cycle));
      end

      // packer
      pk_token_out <= 1'b0;
      if (pk_token_out) check(token_seen && model_busy, "pk_token_out outside a commit");
      if (pk_token_q || commit_now) begin
        completions++;
        model_busy = 1'b0;
        commit_active = 1'b0;
        expect_place_from = NEVER;
      end
      if (token_pending && !ing_token_in && adc_valid_chain) begin
        pk_count++;
        if (pk_count == pk_words) begin
          pk_token_out <= 1'b1;
          token_pending = 1'b0;
        end
      end

      if (adc_valid_chain) words++;
      stall_setting_last = stall_setting;
      // the stall counter leaves reset with the commit state machine
      if (adc_valid_chain || !dut.rst_n[dut.RST_COMMIT]) idle_chain = 0;
      else if (idle_chain < 65535) idle_chain++;
    end
  end

  // apb master
  logic [31:0] last_rdata;
  logic last_err;
  int last_edge;

  `include "ldb_tb_apb.svh"

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    apb_transfer(write, addr, data, strb, last_rdata, last_err);
    #1;
    last_edge = cycle;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
    if (addr == 16'h001C && !last_err && strb == 4'hF) stall_setting = int'(data[15:0]);
    check(last_err == expect_err, $sformatf("PSLVERR %0b on write of %h", last_err, addr));
    check(last_rdata == 32'd0, $sformatf("PRDATA not zero on write of %h", addr));
  endtask

  task automatic rd(input logic [15:0] addr, input logic [31:0] expected,
                    input bit expect_err = 1'b0);
    apb(1'b0, addr, 32'd0, 4'h0);
    check(last_err == expect_err, $sformatf("PSLVERR %0b on read of %h", last_err, addr));
    check(last_rdata == expected, $sformatf(
          "read %h gave %h, expected %h", addr, last_rdata, expected));
  endtask

  task automatic clocks(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // a write whose access phase meets one clock of an increment or event
  task automatic wr_meeting(input logic [15:0] addr, input logic [31:0] data, input int which);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    // the event in the second access clock reaches the register at the edge of the clear
    @(negedge clk);
    if (which == 0) inc_overflow = 1'b1;
    else inc_clip_xi = 7;
    @(negedge clk);
    inc_overflow = 1'b0;
    inc_clip_xi  = '0;
    check(pready && !pslverr, "write meeting an event");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  localparam int E_OVERFLOW = 0;
  localparam int E_LOCK_LOST = 1;
  localparam int E_CMA_RESTART = 2;
  localparam int E_CAP_DONE = 3;
  localparam int E_LOCKED = 4;
  localparam int E_PARTIAL = 5;
  localparam int E_REACQ = 6;

  task automatic drive_event(input int which, input logic value);
    case (which)
      E_OVERFLOW: inc_overflow = value;
      E_LOCK_LOST: ev_lock_lost = value;
      E_CMA_RESTART: inc_cma_restart = value;
      E_CAP_DONE: ev_cap_done = value;
      E_LOCKED: ev_locked = value;
      E_PARTIAL: inc_partial = value;
      default: inc_reacq = value;
    endcase
  endtask

  task automatic pulse(input int which);
    @(negedge clk);
    drive_event(which, 1'b1);
    @(negedge clk);
    drive_event(which, 1'b0);
  endtask

  task automatic add_clip(input logic [8:0] xi, input logic [8:0] xq, input logic [8:0] yi,
                          input logic [8:0] yq);
    @(negedge clk);
    inc_clip_xi = $bits(inc_clip_xi)'(xi);
    inc_clip_xq = $bits(inc_clip_xq)'(xq);
    inc_clip_yi = $bits(inc_clip_yi)'(yi);
    inc_clip_yq = $bits(inc_clip_yq)'(yq);
    @(negedge clk);
    inc_clip_xi = '0;
    inc_clip_xq = '0;
    inc_clip_yi = '0;
    inc_clip_yq = '0;
  endtask

  task automatic apply_reset(input int hold);
    @(negedge clk);
    #2;
    rst_n_async = 1'b0;
    #1;
    check(!pready, "PREADY low as reset is asserted");
    repeat (hold) @(negedge clk);
    rst_n_async   = 1'b1;
    stall_setting = 1024;
  endtask

  task automatic reset_and_wait;
    apply_reset(3);
    wait (rst_n);
    clocks(1);
  endtask

  // accepted commit: busy from the clock after the write, the first token a clock after PLACE
  task automatic commit_ok;
    wr(16'h000C, 32'd1);
    model_busy = 1'b1;
    commit_active = 1'b1;
    token_seen = 1'b0;
    expect_place_from = last_edge + 3;
    expect_now_from = last_edge + 9;
  endtask

  task automatic wait_commit_done;
    int guard;
    guard = 0;
    while (model_busy) begin
      clocks(1);
      guard++;
      if (guard > 5000) $fatal(1, "commit did not complete");
    end
    clocks(1);
  endtask

  // register table from the interface specification
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset_value;
    logic [31:0] mask;
    int kind;
  } reg_entry_t;

  reg_entry_t table_entries[$];

  task automatic add(input logic [15:0] addr, input logic [31:0] reset_value,
                     input logic [31:0] mask, input int kind);
    reg_entry_t entry;
    entry.addr = addr;
    entry.reset_value = reset_value;
    entry.mask = mask;
    entry.kind = kind;
    table_entries.push_back(entry);
  endtask

  task automatic build_table;
    add(16'h0000, 32'h4C44_4250, 32'h0, K_RO);
    add(16'h0004, 32'h0001_0000 | 32'(LANES), 32'h0, K_RO);
    add(16'h0008, 32'h0, 32'h7F, K_RW);
    add(16'h000C, 32'h0, 32'h0, K_WO);
    add(16'h0010, 32'h0, 32'h0, K_RO);
    add(16'h0014, 32'h0, 32'h3FF, K_W1C);
    add(16'h0018, 32'h0, 32'h3FF, K_RW);
    add(16'h001C, 32'd1024, 32'hFFFF, K_RW);
    add(16'h0020, 32'h0, 32'h0, K_RO);
    for (int i = 0; i < 12; i++) add(16'h0080 + 16'(4 * i), 32'h0, 32'h0, K_CNT);
    add(16'h0100, 32'h0004_0CA3, 32'h00FF_0FF7, K_RW);
    add(16'h0104, 32'd6, 32'hF, K_RW);
    add(16'h0108, 32'h0040_0100, 32'hFFFF_FFFF, K_RW);
    add(16'h0110, 32'd2048, 32'h0FFF_0FFF, K_RW);
    add(16'h0114, 32'd2048, 32'h0FFF_0FFF, K_RW);
    add(16'h0118, 32'd2048, 32'h0, K_RO);
    add(16'h011C, 32'd2048, 32'h0, K_RO);
    for (int i = 0; i < 4; i++) add(16'h0120 + 16'(4 * i), 32'h0, 32'h0, K_RO);
    for (int i = 0; i < 4; i++) add(16'h0130 + 16'(4 * i), 32'h0, 32'h0, K_RO);
    add(16'h0140, 32'h0, 32'h7777, K_SH);
    for (int i = 0; i < 32; i++)
      add(16'h0180 + 16'(4 * i), (i % 8 == 3) ? 32'd1024 : 32'd0, 32'hFFF, K_SH);
    add(16'h0200, 32'h0, 32'hFFFF, K_SH);
    add(16'h0204, 32'h0, 32'h1F, K_SH);
    add(16'h0208, 32'(2 * LANES), 32'h7FF, K_SH);
    add(16'h0210, 32'h0, 32'h0, K_RO);
    add(16'h0214, 32'h0, 32'h0, K_RO);
    add(16'h0220, 32'h0E06, 32'h1F1F, K_RW);
    add(16'h0224, 32'h0, 32'h0, K_UNIT);
    add(16'h0228, 32'h0, 32'h0, K_RO);
    add(16'h0240, 32'h0700, 32'h0F00, K_RW);
    add(16'h0244, 32'h0019_0096, 32'hFFFF_FFFF, K_RW);
    add(16'h0248, 32'h0, 32'hFFFF, K_RW);
    add(16'h024C, 32'h0, 32'h0, K_RO);
    for (int s = 0; s < 6; s++) begin
      logic [15:0] base;
      base = 16'h0400 + 16'(s * 16'h80);
      add(base + 16'h00, 32'h1901, 32'h1F07, K_SH);
      add(base + 16'h04, 32'h0, 32'hFFFF, K_SH);
      add(base + 16'h08, 32'h0, 32'hFFFF, K_SH);
      add(base + 16'h0C, 32'd512, 32'h3FFF_FFFF, K_SH);
      for (int j = 0; j < 13; j++)
      add(base + 16'h40 + 16'(4 * j), (j == 0) ? 32'd256 : 32'd0, 32'h03FF_03FF, K_SH);
    end
    add(16'h0800, 32'h020A, 32'h020F, K_RW);
    add(16'h0804, 32'd15, 32'hF, K_SH);
    add(16'h0808, 32'd524288, 32'hF_FFFF, K_RW);
    add(16'h080C, 32'd4096, 32'hFFFF, K_RW);
    add(16'h0810, 32'h0, 32'h0F03, K_RW);
    add(16'h0814, 32'h0, 32'h0, K_UNIT);
    add(16'h0818, 32'h0110, 32'h01FF, K_RW);
    add(16'h0900, 32'h0001_0404, 32'h0007_0F0F, K_RW);
    add(16'h0904, 32'h0, 32'h0, K_UNIT);
    add(16'h0908, 32'h0, 32'h0, K_RO);
    add(16'h090C, 32'd32, 32'd96, K_RW);
    add(16'h0910, 32'h0, 32'h0, K_RO);
    add(16'h0A00, 32'd7, 32'h7, K_SH);
    add(16'h0A04, 32'h1C00, 32'hFFFF, K_RW);
    add(16'h0A08, 32'h0, 32'h0, K_RO);
    add(16'h0A0C, 32'h0, 32'h0, K_RO);
    add(16'h0B00, 32'h0, 32'h3, K_SH);
    add(16'h0B04, 32'd256, 32'hFFF, K_SH);
    add(16'h0C00, 32'd12, 32'h1F, K_RW);
    for (int i = 0; i < 4; i++) add(16'h0C04 + 16'(4 * i), 32'h0, 32'h0, K_RO);
    add(16'h0C14, 32'd1024, 32'hFFFF, K_RW);
    add(16'h0C18, 32'h0, 32'h0, K_RO);
    add(16'h0D00, 32'd512, 32'hFFFF, K_RW);
    add(16'h0D04, 32'd9000, 32'hFFFF, K_RW);
    add(16'h0D08, 32'd6000, 32'hFFFF, K_RW);
    add(16'h0D0C, 32'd10000, 32'hFFFF, K_RW);
    add(16'h0D10, 32'd2000, 32'hFFFF, K_RW);
    add(16'h0D14, 32'd5000, 32'hFFFF, K_RW);
    add(16'h0D18, 32'd5000, 32'hFFFF, K_RW);
    add(16'h0D1C, 32'd16, 32'hFFFF, K_RW);
    add(16'h0D20, 32'h2000, 32'hFFFF, K_RW);
    add(16'h0E00, 32'h0, 32'h0F3E, K_RW);
    add(16'h0E04, 32'h0, 32'h0, K_RO);
    add(16'h0E08, 32'h0, 32'h00FF_FF3F, K_RW);
    add(16'h0E0C, 32'h0, 32'h0, K_RO);
  endtask

  logic [15:0] unmapped[] = '{
      16'h0024,
      16'h007C,
      16'h00B0,
      16'h010C,
      16'h0144,
      16'h017C,
      16'h020C,
      16'h0218,
      16'h0250,
      16'h0410,
      16'h043C,
      16'h0474,
      16'h04FC,
      16'h0700,
      16'h0740,
      16'h07FC,
      16'h081C,
      16'h0914,
      16'h0A10,
      16'h0B08,
      16'h0C1C,
      16'h0D24,
      16'h0E10,
      16'h0F00,
      16'h1000,
      16'h8000,
      16'hFFFC
  };

  // tests
  task automatic test_first_access;
    // the access waits in its access phase through reset
    fork
      apply_reset(4);
      begin
        @(negedge clk);
        rd(16'h0000, 32'h4C44_4250);
      end
    join
    check(last_edge - 2 == first_clock_after_reset,
          "read completes in the second clock after reset");
    rd(16'h001C, 32'd1024);

    // a write in the first clock after reset
    apply_reset(3);
    fork
      wr(16'h0200, 32'h0000_1357);
    join
    check(last_edge - 2 == first_clock_after_reset,
          "write completes in the second clock after reset");
    rd(16'h0200, 32'h0000_1357);
  endtask

  task automatic test_reset_values;
    reset_and_wait();
    foreach (table_entries[i]) begin
      rd(table_entries[i].addr, table_entries[i].reset_value);
    end
    check(sh_cd_edge == 11'(2 * LANES) && sh_sec_ctrl_bypass == 6'h3F && sh_mimo_taps == 4'd15,
          "shadow outputs at reset");
    check(
        sh_sec_coef[19:0] == 20'd256 && sh_sec_coef[20*13+:20] == 20'd256 &&
              sh_sec_coef[39:20] == 20'd0,
        "SEC_COEF outputs at reset");
    check(
        sh_ing_skew_coef[12*3+:12] == 12'd1024 && sh_ing_skew_coef[12*11+:12] == 12'd1024 &&
              sh_ing_skew_coef[11:0] == 12'd0,
        "ING_SKEW_COEF outputs at reset");
    check(
        cfg_ing_ctrl_dc_en && cfg_ing_ctrl_iq_en && cfg_ing_ctrl_dc_shift == 4'd10 &&
              cfg_ing_ctrl_clip_freeze == 8'd4,
        "ING_CTRL outputs at reset");
    check(!irq && !ing_token_in && !commit_now && !cdc_start, "quiet outputs after reset");
  endtask

  task automatic test_access_types;
    int start_scan, start_cap, start_init, start_pmon;
    reset_and_wait();
    start_scan = scan_starts;
    start_cap  = cap_starts;
    start_init = mimo_inits;
    foreach (table_entries[i]) begin
      logic [15:0] addr;
      addr = table_entries[i].addr;
      case (table_entries[i].kind)
        K_RW, K_SH: begin
          if (addr == 16'h0B00) begin
            wr(addr, 32'hFFFF_FFFF, 1'b1);
            rd(addr, 32'h0);
            wr(addr, 32'h2);
            rd(addr, 32'h2);
          end else begin
            wr(addr, 32'hFFFF_FFFF);
            rd(addr, table_entries[i].mask);
          end
          wr(addr, 32'h0);
          rd(addr, 32'h0);
          wr(addr, table_entries[i].reset_value);
          rd(addr, table_entries[i].reset_value);
        end
        K_RO: begin
          wr(addr, 32'hFFFF_FFFF, 1'b1);
          rd(addr, table_entries[i].reset_value);
        end
        K_WO: begin
          rd(addr, 32'h0);
        end
        default: ;
      endcase
    end
    check(scan_starts == start_scan + 1, "one SCAN_CTRL.START pulse");
    check(cap_starts == start_cap + 1, "one CAP_CTRL.START pulse");
    check(mimo_inits == start_init + 1, "one MIMO_CTRL.INIT pulse");

    // registers that read back their unit
    st_tr_phase = 16'h1234;
    st_foe_freq = 24'h12_3456;
    st_mimo_tap = 32'h1122_3344;
    rd(16'h0224, 32'h1234);
    rd(16'h0904, 32'h0012_3456);
    rd(16'h0814, 32'h1122_3344);
    wr(16'h0224, 32'h0000_ABCD, 1'b0, 4'b0001);
    check(tr_phase_writes == 1 && last_tr_phase == 16'h12CD, "TR_PHASE byte write pulse");
    wr(16'h0224, 32'h0000_ABCD);
    check(tr_phase_writes == 2 && last_tr_phase == 16'hABCD, "TR_PHASE write pulse");
    wr(16'h0904, 32'h00AA_BB00, 1'b0, 4'b0110);
    check(foe_freq_writes == 1 && last_foe_freq == 24'hAA_BB56, "FOE_FREQ byte write pulse");
    wr(16'h0904, 32'hFF00_0000, 1'b0, 4'b1000);
    check(foe_freq_writes == 1, "FOE_FREQ write of byte 3 alone has no effect");
    start_pmon = pmon_ctrl_writes;
    wr(16'h0C00, 32'h0000_0005, 1'b0, 4'b0001);
    check(pmon_ctrl_writes == start_pmon + 1, "PMON_CTRL write pulse");
    wr(16'h0C00, 32'h0000_0300, 1'b0, 4'b0010);
    check(pmon_ctrl_writes == start_pmon + 1, "PMON_CTRL write without byte 0 has no pulse");
    rd(16'h0C00, 32'h0000_0005);
    wr(16'h0810, 32'h0000_0E02);
    check(cfg_mimo_tap_sel_filter == 2'd2 && cfg_mimo_tap_sel_tap == 4'd14, "MIMO_TAP_SEL outputs");
    wr(16'h0814, 32'hAABB_CCDD, 1'b0, 4'b1010);
    check(mimo_tap_writes == 1 && last_mimo_tap == 32'hAA22_CC44, "MIMO_TAP_DATA byte write pulse");
    rd(16'h0814, 32'h1122_3344);
    wr(16'h0800, 32'h0000_0100, 1'b0, 4'b0001);
    check(mimo_inits == start_init + 1, "MIMO INIT needs its byte strobe");
    wr(16'h0800, 32'h0000_0300, 1'b0, 4'b0010);
    check(mimo_inits == start_init + 2, "MIMO INIT with its strobe");
    rd(16'h0800, 32'h0000_0200);
  endtask

  task automatic test_strobes;
    reset_and_wait();
    wr(16'h0108, 32'hAABB_CCDD, 1'b0, 4'b0100);
    rd(16'h0108, 32'h00BB_0100);
    wr(16'h0108, 32'hAABB_CCDD, 1'b0, 4'b1001);
    rd(16'h0108, 32'hAABB_01DD);
    check(cfg_ing_los_thresh == 16'h01DD && cfg_ing_los_words == 16'hAABB, "ING_LOS outputs");
    wr(16'h0244, 32'h1111_2222, 1'b0, 4'b0010);
    rd(16'h0244, 32'h0019_2296);
    wr(16'h0400 + 16'h100 + 16'h54, 32'hFFFF_0155, 1'b0, 4'b0011);
    rd(16'h0554, 32'h0000_0155);
    wr(16'h0554, 32'h02AA_FFFF, 1'b0, 4'b1100);
    rd(16'h0554, 32'h02AA_0155);
    check(sh_sec_coef[20*(13*2+5)+:20] == {10'h2AA, 10'h155}, "SEC_COEF output of section 2 tap 5");
    wr(16'h0200, 32'hFFFF_FFFF, 1'b0, 4'b0000);
    rd(16'h0200, 32'h0);
    wr(16'h050C, 32'h3FFF_FFFF, 1'b0, 4'b1000);
    rd(16'h050C, 32'h3F00_0200);
    check(sh_sec_smooth[30*2+:30] == 30'h3F00_0200, "SEC_SMOOTH output of section 2");
    wr(16'h0140, 32'h0000_7531);
    check(sh_ing_skew_int == 15'h7531, "ING_SKEW_INT output");
    wr(16'h0110, 32'h0ABC_0123);
    check(cfg_ing_iq_host_x == 28'hABC_0123, "ING_IQ_HOST_X output");
  endtask

  task automatic test_errors;
    reset_and_wait();
    foreach (unmapped[i]) begin
      rd(unmapped[i], 32'h0, 1'b1);
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    rd(16'h0000, 32'h4C44_4250);

    // byte offset bits are ignored
    rd(16'h0003, 32'h4C44_4250);
    rd(16'h001E, 32'd1024);

    // format 3
    wr(16'h0B00, 32'h1);
    wr(16'h0B00, 32'h3, 1'b1);
    rd(16'h0B00, 32'h1);
    wr(16'h0B00, 32'h0);

    // capture data
    st_cap_data = 24'hABC123;
    rd(16'h0E0C, 32'h00AB_C123);
    st_cap_busy = 1'b1;
    rd(16'h0E0C, 32'h0, 1'b1);
    rd(16'h0E04, 32'h1);
    rd(16'h0010, 32'h0000_1000);
    st_cap_busy = 1'b0;
    st_cap_done = 1'b1;
    rd(16'h0E04, 32'h2);
    rd(16'h0010, 32'h0000_2000);
    st_cap_done = 1'b0;
    rd(16'h0E0C, 32'h00AB_C123);

    // a capture read with DONE waits for the read-out, other reads do not
    st_cap_done = 1'b1;
    st_cap_ready = 1'b0;
    begin
      int held_from;
      held_from = cycle;
      rd(16'h0E04, 32'h2);
      check(last_edge - held_from <= 4, "CAP_STATUS read held");
      held_from = cycle;
      fork
        begin
          clocks(5);
          st_cap_ready = 1'b1;
        end
        rd(16'h0E0C, 32'h00AB_C123);
      join
      check(last_edge - held_from >= 5, $sformatf(
            "CAP_DATA read completed %0d clocks after its start, before the read-out was ready",
            last_edge - held_from));
    end
    st_cap_done = 1'b0;
    st_cap_data = 24'h0;

    // status and read-only inputs
    st_seq_state = 4'd8;
    st_locked = 1'b1;
    st_cd_bank_sel = 1'b1;
    rd(16'h0010, 32'h0000_0814);
    st_seq_state = 4'd0;
    st_locked = 1'b0;
    st_cd_bank_sel = 1'b0;
    st_ing_power = {20'h4_4444, 20'h3_3333, 20'h2_2222, 20'h1_1111};
    st_ing_dc = {16'hD444, 16'hD333, 16'hD222, 16'hD111};
    rd(16'h0128, 32'h0003_3333);
    rd(16'h013C, 32'h0000_D444);
    st_ing_iq_y = 28'hFED_F321;
    rd(16'h011C, 32'h0FED_0321);
    st_scan_cost = 32'hDEAD_BEEF;
    rd(16'h024C, 32'hDEAD_BEEF);
    wr(16'h024C, 32'h0, 1'b1);
    rd(16'h024C, 32'hDEAD_BEEF);
    st_pmon_err_y = 32'h1234_5678;
    rd(16'h0C10, 32'h0);
    rd(16'h0C0C, 32'h0);
    rd(16'h0C10, 32'h1234_5678);
    st_tr_err = 16'h8765;
    st_foe_est = 24'hFEDCBA;
    st_cpr_phase_x = 16'hA5A5;
    st_cpr_phase_y = 16'h5A5A;
    st_pmon_sig_x = 32'h0102_0304;
    st_pmon_err_x = 32'hF0E0_D0C0;
    st_pmon_sig_y = 32'h7FFF_0001;
    rd(16'h0228, 32'h0000_8765);
    rd(16'h0908, 32'h00FE_DCBA);
    st_foe_track_sum = 28'hFED_CBA9;
    rd(16'h0910, 32'h0FED_CBA9);
    wr(16'h0910, 32'h0, 1'b1);
    st_foe_track_sum = 28'h0;
    rd(16'h0A08, 32'h0000_A5A5);
    rd(16'h0A0C, 32'h0000_5A5A);
    rd(16'h0C04, 32'h0102_0304);
    st_pmon_err_x = 32'h0BAD_0BAD;
    rd(16'h0C08, 32'hF0E0_D0C0);
    rd(16'h0C04, 32'h0102_0304);
    rd(16'h0C08, 32'h0BAD_0BAD);
    rd(16'h0C0C, 32'h7FFF_0001);
    rd(16'h0C10, 32'h1234_5678);
    wr(16'h0908, 32'h0, 1'b1);
    wr(16'h0A08, 32'h0, 1'b1);
    st_tr_err = 16'h0;
    st_foe_est = 24'h0;
    st_cpr_phase_x = 16'h0;
    st_cpr_phase_y = 16'h0;
    st_pmon_sig_x = 32'h0;
    st_pmon_err_x = 32'h0;
    st_pmon_sig_y = 32'h0;
    st_ing_power = '0;
    st_ing_dc = '0;
    st_ing_iq_y = 28'd2048;
    st_scan_cost = 32'h0;
    st_pmon_err_y = 32'h0;
  endtask

  task automatic test_irq;
    reset_and_wait();
    wr(16'h0018, 32'h1FF);
    check(!irq, "no interrupt without status");
    pulse(E_OVERFLOW);
    clocks(1);
    rd(16'h0014, 32'h001);
    check(irq, "interrupt from OVERFLOW");
    wr(16'h0014, 32'h001);
    rd(16'h0014, 32'h000);
    check(!irq, "interrupt cleared");

    pulse(E_LOCK_LOST);
    @(negedge clk);
    st_los = 1'b1;
    pulse(E_CMA_RESTART);
    pulse(E_CAP_DONE);
    @(negedge clk);
    inc_slip_y = 9'd3;
    @(negedge clk);
    inc_slip_y = 9'd0;
    pulse(E_LOCKED);
    pulse(E_PARTIAL);
    clocks(1);
    rd(16'h0014, 32'h0FE);

    // los is an edge
    wr(16'h0014, 32'h004);
    rd(16'h0014, 32'h0FA);
    clocks(3);
    rd(16'h0014, 32'h0FA);
    @(negedge clk);
    st_los = 1'b0;

    // strobes select the cleared bytes
    wr(16'h0014, 32'h1FF, 1'b0, 4'b0010);
    rd(16'h0014, 32'h0FA);
    wr(16'h0014, 32'h0F0, 1'b0, 4'b0001);
    rd(16'h0014, 32'h00A);

    // enable masks, seen on irq one clock after the write
    wr(16'h0018, 32'h004);
    clocks(1);
    check(!irq, "interrupt masked");
    wr(16'h0018, 32'h008);
    clocks(1);
    check(irq, "interrupt enabled by bit 3");
    wr(16'h0014, 32'h1FF);
    clocks(1);
    check(!irq, "interrupt cleared by W1C");

    // an event in the clock of the clear
    wr_meeting(16'h0014, 32'h001, 0);
    rd(16'h0014, 32'h001);
    wr(16'h0014, 32'h001);
    rd(16'h0014, 32'h000);
  endtask

  task automatic test_counters;
    int sum_xi;
    reset_and_wait();
    sum_xi = 0;
    for (int i = 0; i < 20; i++) begin
      logic [8:0] value;
      value = 9'($urandom_range(LANES));
      sum_xi += value;
      add_clip(value, 9'd1, 9'd2, 9'd16);
    end
    pulse(E_OVERFLOW);
    pulse(E_PARTIAL);
    pulse(E_PARTIAL);
    pulse(E_REACQ);
    pulse(E_CMA_RESTART);
    @(negedge clk);
    inc_mimo_drop = 1'b1;
    @(negedge clk);
    inc_mimo_drop = 1'b0;
    inc_mimo_repeat = 1'b1;
    @(negedge clk);
    @(negedge clk);
    inc_mimo_repeat = 1'b0;
    inc_slip_x = 9'd5;
    inc_slip_y = 9'd2;
    @(negedge clk);
    inc_slip_x = 9'd0;
    inc_slip_y = 9'd0;
    clocks(1);
    rd(16'h0080, 32'(sum_xi));
    rd(16'h0084, 32'd20);
    rd(16'h0088, 32'd40);
    rd(16'h008C, 32'd320);
    rd(16'h0090, 32'd1);
    rd(16'h0094, 32'd2);
    rd(16'h0098, 32'd1);
    rd(16'h009C, 32'd1);
    rd(16'h00A0, 32'd5);
    rd(16'h00A4, 32'd2);
    rd(16'h00A8, 32'd1);
    rd(16'h00AC, 32'd2);

    // clears
    wr(16'h0084, 32'h0, 1'b0, 4'b0000);
    rd(16'h0084, 32'd20);
    wr(16'h0084, 32'h0, 1'b0, 4'b1000);
    rd(16'h0084, 32'd0);
    rd(16'h0088, 32'd40);
    wr_meeting(16'h0080, 32'h0, 1);
    rd(16'h0080, 32'd7);

    // saturation
    @(negedge clk);
    dut.u_events.g_counter[0].u_counter.count = 32'hFFFF_FFF0;
    dut.u_events.g_counter[4].u_counter.count = 32'hFFFF_FFFE;
    add_clip(9'd9, 9'd0, 9'd0, 9'd0);
    rd(16'h0080, 32'hFFFF_FFF9);
    add_clip(9'd16, 9'd0, 9'd0, 9'd0);
    rd(16'h0080, 32'hFFFF_FFFF);
    add_clip(9'd1, 9'd0, 9'd0, 9'd0);
    rd(16'h0080, 32'hFFFF_FFFF);
    pulse(E_OVERFLOW);
    rd(16'h0090, 32'hFFFF_FFFF);
    pulse(E_OVERFLOW);
    rd(16'h0090, 32'hFFFF_FFFF);
    wr(16'h0090, 32'h1);
    rd(16'h0090, 32'h0);
  endtask

  task automatic test_effective;
    logic [3:0] acq_states[5] = '{4'd4, 4'd5, 4'd6, 4'd7, 4'd8};
    reset_and_wait();
    wr(16'h0008, 32'h5E);
    rd(16'h0020, 32'h5E);
    check(
        cfg_eff_llr_en && cfg_eff_tr_en && cfg_eff_foe_en && cfg_eff_cpr_en &&
              cfg_eff_mimo_mode == 2'd2 && !cfg_ctrl_auto,
        "manual effective fields");
    wr(16'h0248, 32'h0000_0123);
    clocks(1);
    check(cfg_eff_scan_est == 16'h0123, "manual SCAN_EST in effect");
    rd(16'h0C18, 32'h0000_0123);
    seq_llr_en = 1'b0;
    seq_tr_en = 1'b1;
    seq_foe_en = 1'b0;
    seq_cpr_en = 1'b1;
    seq_mimo_mode = 2'd3;
    seq_scan_est = 16'h1234;
    wr(16'h0008, 32'h5F);
    rd(16'h0020, 32'h74);
    seq_foe_en = 1'b1;
    seq_llr_en = 1'b1;
    rd(16'h0020, 32'h7E);
    check(cfg_eff_foe_en && cfg_eff_llr_en, "sequencer FOE_EN and LLR_EN in effect");
    seq_foe_en = 1'b0;
    seq_llr_en = 1'b0;
    rd(16'h0008, 32'h5F);
    check(cfg_ctrl_auto && cfg_eff_scan_est == 16'h1234 && cfg_eff_mimo_mode == 2'd3,
          "automatic effective fields");

    // FOE_CTRL.ACQ follows the sequencer in automatic mode, set in FREQ_ACQ only, one clock late
    wr(16'h0900, 32'h0000_0404);
    foreach (acq_states[k]) begin
      st_seq_state = acq_states[k];
      seq_foe_acq = (acq_states[k] == 4'd5);
      clocks(1);
      check(cfg_foe_ctrl_acq == (acq_states[k] == 4'd5),
            $sformatf("sequencer ACQ in state %0d", acq_states[k]));
    end
    rd(16'h0900, 32'h0000_0404);
    wr(16'h0008, 32'h01);
    rd(16'h0008, 32'h01);
    rd(16'h0020, 32'h74);
    wr(16'h0248, 32'h0000_0456);
    rd(16'h0248, 32'h0000_0456);
    check(cfg_eff_scan_est == 16'h1234, "host SCAN_EST kept in automatic mode");
    rd(16'h0C18, 32'h0000_1234);
    wr(16'h0008, 32'h00);
    rd(16'h0020, 32'h00);
    check(cfg_eff_scan_est == 16'h0456, "host SCAN_EST back in effect");
    rd(16'h0C18, 32'h0000_0456);
    st_seq_state = 4'd5;
    seq_foe_acq = 1'b1;
    clocks(1);
    check(!cfg_foe_ctrl_acq, "host ACQ of 0 in manual mode");
    wr(16'h0900, 32'h0001_0404);
    st_seq_state = 4'd7;
    seq_foe_acq = 1'b0;
    clocks(1);
    check(cfg_foe_ctrl_acq, "host ACQ of 1 in manual mode");

    // FOE_TRACK.GAIN is limited to 96
    wr(16'h090C, 32'd95);
    rd(16'h090C, 32'd95);
    check(cfg_foe_track_gain == 8'd95, "gain of 95 in use");
    wr(16'h090C, 32'd96);
    rd(16'h090C, 32'd96);
    wr(16'h090C, 32'd97);
    rd(16'h090C, 32'd96);
    check(cfg_foe_track_gain == 8'd96, "gain of 97 stored as 96");
    wr(16'h090C, 32'h0000_01FF);
    rd(16'h090C, 32'd96);
    wr(16'h090C, 32'd32);

    // TRACK is the sequencer's in automatic mode, FREEZE acts in manual mode only
    wr(16'h0900, 32'h0006_0404);
    seq_foe_track = 1'b0;
    clocks(1);
    check(cfg_foe_ctrl_track && cfg_foe_ctrl_freeze, "host TRACK and FREEZE in manual mode");
    wr(16'h0008, 32'h01);
    clocks(1);
    check(!cfg_foe_ctrl_track && !cfg_foe_ctrl_freeze, "sequencer TRACK of 0, no FREEZE in automatic mode");
    seq_foe_track = 1'b1;
    clocks(1);
    check(cfg_foe_ctrl_track, "sequencer TRACK of 1 in automatic mode");
    rd(16'h0900, 32'h0006_0404);
    wr(16'h0900, 32'h0000_0404);
    clocks(1);
    check(cfg_foe_ctrl_track && !cfg_foe_ctrl_freeze, "host TRACK of 0 ignored in automatic mode");
    wr(16'h0008, 32'h00);
    clocks(1);
    check(!cfg_foe_ctrl_track && !cfg_foe_ctrl_freeze, "host TRACK of 0 back in manual mode");
    seq_foe_track = 1'b0;
    wr(16'h0900, 32'h0001_0404);
    st_seq_state = 4'd0;
    seq_tr_en = 1'b0;
    seq_cpr_en = 1'b0;
    seq_mimo_mode = 2'd0;
    seq_scan_est = 16'h0;
  endtask

  task automatic test_commits;
    int starts;
    int bulk_max = 7500 * LANES / 256;
    int bulk_in_range = bulk_max - 10;
    logic [15:0] beyond[3] = '{16'h7FFF, 16'(bulk_max + 1), 16'h8000};
    logic [15:0] bulk_end[3] = '{16'(bulk_max), 16'(bulk_max), 16'(-bulk_max)};
    reset_and_wait();
    traffic_on = 1'b1;
    valid_percent = 70;
    pk_words = 20;
    wr(16'h0018, 32'h100);

    // plain commit
    wr(16'h0408, 32'h0055);
    starts = gen_starts;
    commit_ok();
    rd(16'h0010, 32'h1);
    wait_commit_done();
    check(gen_starts == starts, "no bank for a commit of other fields");
    rd(16'h0014, 32'h100);
    check(irq, "COMMIT_DONE interrupt");
    wr(16'h0014, 32'h100);

    // second commit two clocks after the first
    commit_ok();
    wr(16'h000C, 32'h1, 1'b1);
    wait_commit_done();

    // dispersion write two clocks after a commit
    commit_ok();
    wr(16'h0200, 32'h0000_0777, 1'b1);
    wr(16'h0804, 32'h7, 1'b1);
    wr(16'h0400, 32'h0, 1'b1);
    rd(16'h0200, 32'h0);
    rd(16'h0400, 32'h1901);
    wait_commit_done();
    wr(16'h0014, 32'h100);

    // commit with a new bulk dispersion
    wr(16'h0200, 32'(bulk_in_range));
    starts = gen_starts;
    commit_ok();
    clocks(5);
    cdc_busy_read();
    wait_commit_done();
    check(gen_starts == starts + 1 && gen_disp == bulk_in_range, "generator started with CD_DISP");
    rd(16'h0210, 32'(bulk_in_range));
    check(regs_cd_active == bulk_in_range, "CD_ACTIVE output");

    // the same value again needs no bank
    starts = gen_starts;
    commit_ok();
    wait_commit_done();
    check(gen_starts == starts, "no bank for an unchanged dispersion");

    // negative dispersion
    wr(16'h0200, 32'(-bulk_in_range) & 32'hFFFF);
    starts = gen_starts;
    commit_ok();
    wait_commit_done();
    check(gen_starts == starts + 1 && gen_disp == 16'(-bulk_in_range), "negative dispersion generated");
    rd(16'h0210, 32'(-bulk_in_range) & 32'hFFFF);
    rd(16'h0014, 32'h100);
    wr(16'h0014, 32'h100);

    // beyond the range: saturated, BULK_SAT set, and set again by a saturated value equal to CD_ACTIVE
    wr(16'h0018, 32'h200);
    foreach (beyond[i]) begin
      wr(16'h0200, 32'(beyond[i]));
      starts = gen_starts;
      commit_ok();
      wait_commit_done();
      check(gen_starts == starts + (i == 1 ? 0 : 1) && gen_disp == bulk_end[i],
            $sformatf("CD_DISP %h saturated to the range end", beyond[i]));
      rd(16'h0210, 32'(bulk_end[i]));
      rd(16'h0014, 32'h300);
      check(irq, "interrupt from BULK_SAT");
      wr(16'h0014, 32'h300);
      clocks(1);
      check(!irq, "BULK_SAT cleared");
    end

    // the range ends themselves are in range
    wr(16'h0200, 32'(bulk_max));
    commit_ok();
    wait_commit_done();
    check(gen_disp == 16'(bulk_max), "upper range end generated");
    rd(16'h0014, 32'h100);
    wr(16'h0014, 32'h100);
    wr(16'h0018, 32'h100);
  endtask

  // every shadow register is refused for the whole commit
  task automatic test_busy_refusals;
    int nows;
    reset_and_wait();
    traffic_on = 1'b1;
    pk_words = 100000;
    nows = commit_nows;
    commit_ok();
    foreach (table_entries[i]) begin
      if (table_entries[i].kind == K_SH) begin
        wr(table_entries[i].addr,
           (table_entries[i].addr == 16'h0B00) ? 32'h1 : ~table_entries[i].reset_value, 1'b1);
        rd(table_entries[i].addr, table_entries[i].reset_value);
      end
    end
    wr(16'h0B00, 32'h3, 1'b1);
    wr(16'h000C, 32'h1, 1'b1);
    wr(16'h000C, 32'h0);
    check(regs_commit_busy, "commit still in flight");
    traffic_on = 1'b0;
    wait_commit_done();
    check(commit_nows == nows + 1, "long commit ended by commit_now");
    pk_words = 4;
  endtask

  // shadow writes during a sequencer bank update
  task automatic test_bank_shadow;
    int starts;
    int swaps;
    reset_and_wait();
    traffic_on = 1'b1;
    pk_words   = 4;

    // active sections: section 0 counted with 100
    wr(16'h0400, 32'h1900);
    wr(16'h0404, 32'd100);
    wr(16'h0484, 32'd50);
    seq_scan_est = 16'd400;
    wr(16'h0008, 32'h1);
    commit_ok();
    wait_commit_done();
    rd(16'h0210, 32'd300);
    rd(16'h0214, 32'd100);

    // host edits held in the shadow while the bank update runs
    seq_scan_est = 16'd500;
    starts = gen_starts;
    swaps = bank_swaps;
    @(negedge clk);
    seq_bank_req = 1'b1;
    wait (regs_commit_busy);
    clocks(1);
    check(regs_bank_busy, "bank busy while the bank update runs");
    wr(16'h0404, 32'd500);
    wr(16'h0480, 32'h1900);
    wr(16'h0200, 32'h0000_0123);
    wr(16'h000C, 32'h1, 1'b1);
    rd(16'h0404, 32'd500);
    rd(16'h0480, 32'h1900);
    check(regs_commit_busy && regs_bank_busy, "bank update still running after the edits");
    bins_on = 1'b1;
    wait (bank_dones == 1);
    clocks(2);
    bins_on = 1'b0;
    check(gen_starts == starts + 1 && gen_disp == 16'd400,
          "bank target from the active section sum, not the shadow edits");
    check(bank_swaps == swaps + 1, "one bank swap");
    check(!regs_bank_busy && !regs_commit_busy, "bank update ended");
    rd(16'h0210, 32'd400);
    rd(16'h0214, 32'd100);
    rd(16'h0404, 32'd500);
    rd(16'h0200, 32'h0000_0123);

    // the next host commit takes the edits
    commit_ok();
    wait_commit_done();
    check(gen_starts == starts + 2 && gen_disp == 16'hFFCE, "commit takes the shadow edits");
    rd(16'h0210, 32'h0000_FFCE);
    rd(16'h0214, 32'd550);

    // unchanged target: done without a bank, shadow writes still taken
    starts = gen_starts;
    @(negedge clk);
    seq_bank_req = 1'b1;
    wait (bank_dones == 2);
    clocks(2);
    check(gen_starts == starts && bank_swaps == swaps + 1, "no bank for an unchanged target");
    wr(16'h0404, 32'd70);
    rd(16'h0404, 32'd70);

    // a write whose access phase is inside the bank update
    seq_scan_est = 16'd450;
    @(negedge clk);
    seq_bank_req = 1'b1;
    wr(16'h0504, 32'd33);
    check(regs_bank_busy, "write inside the bank update");
    rd(16'h0504, 32'd33);
    bins_on = 1'b1;
    wait (bank_dones == 3);
    clocks(2);
    bins_on = 1'b0;
    check(gen_disp == 16'hFF9C, "second bank target from the active section sum");
    rd(16'h0214, 32'd550);
    seq_scan_est = 16'd0;
    wr(16'h0008, 32'h0);
  endtask

  task automatic cdc_busy_read;
    rd(16'h0010, 32'h3);
  endtask

  task automatic test_stall;
    int nows;

    // commit before the first valid word after reset
    traffic_on = 1'b0;
    reset_and_wait();
    wr(16'h001C, 32'd40);
    stall_setting = 40;
    nows = commit_nows;
    commit_ok();
    wait_commit_done();
    check(commit_nows == nows + 1, "commit before any valid word ends through commit_now");

    reset_and_wait();
    traffic_on = 1'b1;
    pk_words   = 4;
    wr(16'h001C, 32'd40);
    stall_setting = 40;

    // commit while stalled
    traffic_on = 1'b0;
    clocks(60);
    rd(16'h0010, 32'h20);
    nows = commit_nows;
    commit_ok();
    wait_commit_done();
    check(commit_nows == nows + 1, "commit completed by commit_now");
    rd(16'h0014, 32'h100);

    // bank generation first, then commit_now
    wr(16'h0200, 32'h0000_0159);
    nows = commit_nows;
    commit_ok();
    wait_commit_done();
    check(commit_nows == nows + 1 && gen_disp == 16'h0159, "commit_now after the bank");
    rd(16'h0210, 32'h0000_0159);

    // token in flight when the input stops
    traffic_on = 1'b1;
    pk_words   = 100000;
    clocks(10);
    nows = commit_nows;
    commit_ok();
    wait (token_seen);
    clocks(1);
    traffic_on = 1'b0;
    wait_commit_done();
    check(commit_nows == nows + 1, "token in flight ended by commit_now");

    // the stall ends on the next valid word
    traffic_on = 1'b1;
    clocks(5);
    rd(16'h0010, 32'h0);
    pk_words = 4;
  endtask

  task automatic test_automatic;
    int starts;
    reset_and_wait();
    traffic_on = 1'b1;
    pk_words   = 4;

    // sections 0 and 2 counted, section 1 bypassed
    wr(16'h0400, 32'h1900);
    wr(16'h0404, 32'd100);
    wr(16'h0484, 32'd50);
    wr(16'h0500, 32'h1900);
    wr(16'h0504, 32'hFFE2);
    seq_scan_est = 16'd400;
    wr(16'h0008, 32'h1);
    starts = gen_starts;
    commit_ok();
    clocks(10);
    check(gen_starts == starts + 1 && gen_disp == 16'd330, "automatic bulk dispersion");
    seq_scan_est = 16'd420;
    wait_commit_done();
    check(gen_starts == starts + 2 && gen_disp == 16'd350,
          "generator restarted on a new SCAN_EST");
    rd(16'h0210, 32'd350);
    rd(16'h0214, 32'd70);
    check(regs_cd_secsum == 16'd70, "CD_SECSUM output");

    // a bypass change with the estimate unchanged still moves the bulk filter
    wr(16'h0400, 32'h1901);
    starts = gen_starts;
    commit_ok();
    wait_commit_done();
    check(gen_starts == starts + 1 && gen_disp == 16'd450, "bypass change writes a new bank");
    rd(16'h0210, 32'd450);
    rd(16'h0214, 32'hFFE2);
    wr(16'h0400, 32'h1900);

    // a restart whose start meets the done of the run it replaces
    starts = gen_starts;
    seq_scan_est = 16'd380;
    commit_ok();
    wait (gen_starts == starts + 1);
    wait (cycle == gen_start_clock + GEN_CLOCKS - 2);
    #1 seq_scan_est = 16'd400;
    wait_commit_done();
    check(gen_starts == starts + 2 && gen_disp == 16'd330 && start_meets_done == 1,
          "restart in the clock of the old done");
    rd(16'h0210, 32'd330);

    // saturation of the sum and the difference
    seq_scan_est = 16'd0;
    for (int s = 0; s < 6; s++) begin
      wr(16'h0400 + 16'(s * 16'h80), 32'h1900);
      wr(16'h0404 + 16'(s * 16'h80), 32'h8000);
    end
    commit_ok();
    wait_commit_done();
    check(gen_disp == 16'(7500 * LANES / 256), "bulk dispersion saturated to the range");
    rd(16'h0210, 32'(7500 * LANES / 256));
    rd(16'h0214, 32'h8001);
    seq_scan_est = 16'd0;
  endtask

  task automatic test_format;
    reset_and_wait();
    traffic_on = 1'b1;
    pk_words   = 20;

    // refused while LLRs are on
    wr(16'h0008, 32'h2);
    wr(16'h0B00, 32'h1);
    wr(16'h000C, 32'h1, 1'b1);
    rd(16'h0010, 32'h0);

    // accepted when FORMAT is unchanged
    wr(16'h0B00, 32'h0);
    commit_ok();
    wait_commit_done();

    // LLR enable held low through a format commit
    wr(16'h0008, 32'h0);
    wr(16'h0B00, 32'h2);
    commit_ok();
    wr(16'h0008, 32'h2);
    rd(16'h0020, 32'h0);
    check(!cfg_eff_llr_en, "LLR enable held during the format commit");
    wait_commit_done();
    rd(16'h0020, 32'h2);
    check(cfg_eff_llr_en, "LLR enable after the format commit");
    wr(16'h0B00, 32'h1);
    wr(16'h000C, 32'h1, 1'b1);

    // the sequencer's LLR enable counts too
    wr(16'h0008, 32'h1);
    seq_llr_en = 1'b1;
    wr(16'h000C, 32'h1, 1'b1);
    seq_llr_en = 1'b0;
    commit_ok();
    wait_commit_done();
    check(sh_format == 2'd1, "FORMAT output");
  endtask

  task automatic test_reset_in_traffic;
    reset_and_wait();
    traffic_on = 1'b1;
    wr(16'h0200, 32'h0000_1111);
    wr(16'h0018, 32'h1FF);
    pulse(E_OVERFLOW);
    commit_ok();
    clocks(7);
    apply_reset(5);
    check(!pready && !regs_commit_busy && !ing_token_in && !commit_now && !irq,
          "outputs quiet in reset");
    wait (rst_n);
    rd(16'h0010, 32'h0);
    rd(16'h0200, 32'h0);
    rd(16'h0210, 32'h0);
    rd(16'h0014, 32'h0);
    commit_ok();
    wait_commit_done();
    traffic_on = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("NAME=%s", test_name)) test_name = "regs";
    bench = test_name;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'h0;
    seq_llr_en = 1'b0;
    seq_tr_en = 1'b0;
    seq_foe_en = 1'b0;
    seq_foe_acq = 1'b0;
    seq_cpr_en = 1'b0;
    seq_foe_track = 1'b0;
    seq_mimo_mode = 2'd0;
    seq_scan_est = 16'h0;
    st_seq_state = 4'd0;
    st_locked = 1'b0;
    st_los = 1'b0;
    st_cd_bank_sel = 1'b0;
    st_cap_busy = 1'b0;
    st_cap_done = 1'b0;
    st_cap_ready = 1'b1;
    st_cap_data = 24'h0;
    st_ing_iq_x = 28'd2048;
    st_ing_iq_y = 28'd2048;
    st_ing_power = '0;
    st_ing_dc = '0;
    st_tr_phase = 16'h0;
    st_tr_err = 16'h0;
    st_scan_cost = 32'h0;
    st_mimo_tap = 32'h0;
    st_foe_est = 24'h0;
    st_foe_freq = 24'h0;
    st_foe_track_sum = 28'h0;
    st_cpr_phase_x = 16'h0;
    st_cpr_phase_y = 16'h0;
    st_pmon_sig_x = 32'h0;
    st_pmon_err_x = 32'h0;
    st_pmon_sig_y = 32'h0;
    st_pmon_err_y = 32'h0;
    inc_clip_xi = '0;
    inc_clip_xq = '0;
    inc_clip_yi = '0;
    inc_clip_yq = '0;
    inc_slip_x = 9'd0;
    inc_slip_y = 9'd0;
    inc_overflow = 1'b0;
    inc_partial = 1'b0;
    inc_reacq = 1'b0;
    inc_cma_restart = 1'b0;
    inc_mimo_drop = 1'b0;
    inc_mimo_repeat = 1'b0;
    ev_lock_lost = 1'b0;
    ev_locked = 1'b0;
    ev_cap_done = 1'b0;
    rst_n_async = 1'b1;
    #1 rst_n_async = 1'b0;
    build_table();

    test_first_access();
    test_reset_values();
    test_access_types();
    test_strobes();
    test_errors();
    test_irq();
    test_counters();
    test_effective();
    test_commits();
    test_busy_refusals();
    test_stall();
    test_automatic();
    test_bank_shadow();
    test_format();
    test_reset_in_traffic();

    check(tokens > 0 && commit_nows > 0 && completions > 0, "commit paths exercised");
    finish_run(test_name);
  end

endmodule
