`default_nettype none

module ldb_regs #(
    parameter integer LANES = 256
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   psel,
    input  wire                   penable,
    input  wire                   pwrite,
    // the byte offset and the protection bits are ignored by the map
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           15:0] paddr,
    input  wire [           31:0] pwdata,
    input  wire [            3:0] pstrb,
    input  wire [            2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           31:0] prdata,
    output wire                   pready,
    output wire                   pslverr,
    output wire                   irq,
    input  wire                   adc_valid,
    output wire                   ing_token_in,
    output wire                   commit_now,
    input  wire                   pk_token_out,
    output wire                   cdc_start,
    output wire [           15:0] cdc_disp,
    input  wire                   cdc_busy,
    input  wire                   cdc_done,
    output wire                   regs_commit_busy,
    output wire                   regs_bank_busy,
    output wire                   regs_stall,
    input  wire                   seq_bank_req,
    input  wire                   cdb_bin_valid,
    input  wire                   cdb_bin_half,
    output wire                   regs_bank_done,
    output wire                   regs_bank_swap,
    output wire [            1:0] regs_format_active,
    output wire                   regs_format_done,
    input  wire                   scan_host_done,
    input  wire [           15:0] scan_result,
    output wire [           15:0] regs_cd_active,
    output wire [           15:0] regs_cd_secsum,
    output wire [           14:0] sh_ing_skew_int,
    output wire [          383:0] sh_ing_skew_coef,
    output wire [           15:0] sh_cd_disp,
    output wire [            4:0] sh_cd_trim,
    output wire [           10:0] sh_cd_edge,
    output wire [            5:0] sh_sec_ctrl_bypass,
    output wire [            5:0] sh_sec_ctrl_taylor2,
    output wire [            5:0] sh_sec_ctrl_smooth_en,
    output wire [           29:0] sh_sec_ctrl_taps,
    output wire [           95:0] sh_sec_disp,
    output wire [           95:0] sh_sec_gamma,
    output wire [          179:0] sh_sec_smooth,
    output wire [         1559:0] sh_sec_coef,
    output wire [            3:0] sh_mimo_taps,
    output wire [            2:0] sh_cpr_win,
    output wire [            1:0] sh_format,
    output wire [           11:0] sh_llr_scale,
    output wire                   cfg_ctrl_auto,
    output wire                   cfg_eff_llr_en,
    output wire                   cfg_eff_tr_en,
    output wire                   cfg_eff_foe_en,
    output wire                   cfg_eff_cpr_en,
    output wire [            1:0] cfg_eff_mimo_mode,
    output wire [           15:0] cfg_eff_scan_est,
    output wire                   cfg_ing_ctrl_dc_en,
    output wire                   cfg_ing_ctrl_iq_en,
    output wire                   cfg_ing_ctrl_iq_adapt,
    output wire [            3:0] cfg_ing_ctrl_dc_shift,
    output wire [            3:0] cfg_ing_ctrl_iq_shift,
    output wire [            7:0] cfg_ing_ctrl_clip_freeze,
    output wire [            3:0] cfg_ing_pwr_win_log2_words,
    output wire [           15:0] cfg_ing_los_thresh,
    output wire [           15:0] cfg_ing_los_words,
    output wire [           27:0] cfg_ing_iq_host_x,
    output wire [           27:0] cfg_ing_iq_host_y,
    output wire [            4:0] cfg_tr_gain_kp_shift,
    output wire [            4:0] cfg_tr_gain_ki_shift,
    output wire [           15:0] cfg_tr_phase,
    output wire                   tr_phase_wr,
    output wire [            3:0] cfg_scan_ctrl_log2_blocks,
    output wire                   scan_start,
    output wire [           15:0] cfg_scan_step_coarse,
    output wire [           15:0] cfg_scan_step_fine,
    output wire [            3:0] cfg_mimo_ctrl_mu_shift,
    output wire                   cfg_mimo_ctrl_init_spike,
    output wire                   mimo_init,
    output wire [           19:0] cfg_mimo_cma_r2,
    output wire [           15:0] cfg_mimo_sing,
    output wire [            7:0] cfg_mimo_centre_thresh,
    output wire                   cfg_mimo_centre_en,
    output wire [            1:0] cfg_mimo_tap_sel_filter,
    output wire [            3:0] cfg_mimo_tap_sel_tap,
    output wire [           31:0] cfg_mimo_tap_data,
    output wire                   mimo_tap_wr,
    output wire [            3:0] cfg_foe_ctrl_log2_avg,
    output wire [            3:0] cfg_foe_ctrl_gain_shift,
    output wire                   cfg_foe_ctrl_acq,
    output wire                   cfg_foe_ctrl_track,
    output wire                   cfg_foe_ctrl_freeze,
    output wire [            7:0] cfg_foe_track_gain,
    output wire [           23:0] cfg_foe_freq,
    output wire                   foe_freq_wr,
    output wire [           15:0] cfg_cpr_slip,
    output wire [            4:0] cfg_pmon_ctrl_log2_symbols,
    output wire [           15:0] cfg_pmon_snr_min,
    output wire                   pmon_ctrl_wr,
    output wire [           15:0] cfg_seq_to_signal,
    output wire [           15:0] cfg_seq_to_scan,
    output wire [           15:0] cfg_seq_to_timing,
    output wire [           15:0] cfg_seq_to_cma,
    output wire [           15:0] cfg_seq_to_freq,
    output wire [           15:0] cfg_seq_to_radius,
    output wire [           15:0] cfg_seq_to_dd,
    output wire [           15:0] cfg_seq_slip_max,
    output wire [           15:0] cfg_seq_tr_err_max,
    output wire [            3:0] cfg_cap_ctrl_tap,
    output wire                   cfg_cap_ctrl_pol,
    output wire [            3:0] cfg_cap_ctrl_trig,
    output wire                   cap_start,
    output wire                   cap_addr_wr,
    output wire [            5:0] cfg_cap_addr_word,
    output wire [           15:0] cfg_cap_addr_lane,
    input  wire                   seq_llr_en,
    input  wire                   seq_tr_en,
    input  wire                   seq_foe_en,
    input  wire                   seq_cpr_en,
    input  wire                   seq_foe_track,
    input  wire [            1:0] seq_mimo_mode,
    input  wire [           15:0] seq_scan_est,
    input  wire [            3:0] st_seq_state,
    input  wire                   st_locked,
    input  wire                   st_los,
    input  wire                   st_cd_bank_sel,
    input  wire                   st_cap_busy,
    input  wire                   st_cap_done,
    input  wire [           23:0] st_cap_data,
    input  wire                   st_cap_ready,
    // bits 15:12 of the ingress status are outside the register fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           27:0] st_ing_iq_x,
    input  wire [           27:0] st_ing_iq_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           79:0] st_ing_power,
    input  wire [           63:0] st_ing_dc,
    input  wire [           15:0] st_tr_phase,
    input  wire [           15:0] st_tr_err,
    input  wire [           31:0] st_scan_cost,
    input  wire [           31:0] st_mimo_tap,
    input  wire [           23:0] st_foe_est,
    input  wire [           23:0] st_foe_freq,
    input  wire [           27:0] st_foe_track_sum,
    input  wire [           15:0] st_cpr_phase_x,
    input  wire [           15:0] st_cpr_phase_y,
    input  wire [           31:0] st_pmon_sig_x,
    input  wire [           31:0] st_pmon_err_x,
    input  wire [           31:0] st_pmon_sig_y,
    input  wire [           31:0] st_pmon_err_y,
    input  wire [$clog2(LANES):0] inc_clip_xi,
    input  wire [$clog2(LANES):0] inc_clip_xq,
    input  wire [$clog2(LANES):0] inc_clip_yi,
    input  wire [$clog2(LANES):0] inc_clip_yq,
    input  wire [            8:0] inc_slip_x,
    input  wire [            8:0] inc_slip_y,
    input  wire                   inc_overflow,
    input  wire                   inc_partial,
    input  wire                   inc_reacq,
    input  wire                   inc_cma_restart,
    input  wire                   inc_mimo_drop,
    input  wire                   inc_mimo_repeat,
    input  wire                   ev_lock_lost,
    input  wire                   ev_locked,
    input  wire                   ev_cap_done
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNTERS = 12;
  localparam [2:0] LAST_SECTION = 3'd5;
  localparam [3:0] LAST_SEC_TAP = 4'd12;

  // Reset copies, the last stage of the reset tree. The block holds over 3,000 reset registers,
  // too many for one net, so each register group has its own copy (the sections one per section
  // and one for the skew coefficients). The top feeds rst_n from the stage before.
  localparam integer RST_ACCESS = 0;
  localparam integer RST_CTRL = 1;
  localparam integer RST_INGRESS = 2;
  localparam integer RST_CD = 3;
  localparam integer RST_RECOVERY = 4;
  localparam integer RST_MONITOR = 5;
  localparam integer RST_EVENTS = 6;
  localparam integer RST_COMMIT = 7;
  localparam integer RST_SECTIONS = 8;
  localparam integer RST_SECTION_COPIES = 7;
  localparam integer RST_COPIES = RST_SECTIONS + RST_SECTION_COPIES;

  wire [RST_COPIES-1:0] rst_copy_n;

  ldb_fanout #(
      .WIDTH      (1),
      .LEAVES     (RST_COPIES),
      .DEPTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rst_copy (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (1'b1),
      .dout (rst_copy_n)
  );

  // apb access
  wire [13:0] word = paddr[15:2];
  wire access = psel && penable && rst_copy_n[RST_ACCESS];
  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire any_strobe = |pstrb;

  wire mapped;
  wire read_only;
  wire shadow;
  wire [31:0] read_value;
  wire error;
  wire write_ok = access && pwrite && !error;
  wire read_ok = access && !pwrite && !error;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    merge = (old_value & ~mask) | (new_value & mask);
  endfunction

  wire [31:0] merged = merge(read_value, pwdata, byte_mask);

  // region decode
  wire [2:0] sec_index = paddr[9:7];
  wire [4:0] sec_word = paddr[6:2];
  wire sec_region = (paddr[15:10] == ADDR_SEC_BASE[15:10]) && (sec_index <= LAST_SECTION);
  wire sec_coef_hit = sec_region && sec_word[4] && (sec_word[3:0] <= LAST_SEC_TAP);
  wire sec_reg_hit = sec_region && (sec_word[4:2] == 3'd0);
  wire [6:0] sec_coef_index = 7'd13 * sec_index + {3'd0, sec_word[3:0]};
  wire skew_coef_hit = (paddr[15:7] == ADDR_ING_SKEW_COEF[15:7]);
  wire [4:0] skew_coef_index = paddr[6:2];
  wire counter_hit = (word >= ADDR_CNT_CLIP_XI[15:2]) && (word <= ADDR_CNT_MIMO_REPEAT[15:2]);
  wire [3:0] counter_index = word[3:0];

  wire hit_commit = (word == ADDR_COMMIT[15:2]);
  wire hit_format = (word == ADDR_FORMAT[15:2]);
  wire hit_cap_data = (word == ADDR_CAP_DATA[15:2]);

  // commit state
  wire commit_busy;
  wire bank_busy;
  wire stall;
  wire commit_done;
  wire [1:0] format_active;
  wire format_changing;
  wire bulk_sat;
  wire [15:0] cd_active;
  wire [15:0] cd_secsum;
  // a bank update reads no shadow field, so only a host commit holds the shadow bank
  wire shadow_hold = commit_busy && !bank_busy;
  wire shadow_write = write_ok && !shadow_hold;

  // control group
  wire ctrl_auto;
  wire [IRQ_BITS-1:0] irq_enable;
  wire [IRQ_BITS-1:0] irq_status;
  wire [15:0] stall_clocks;
  wire eff_llr_en;
  wire ctrl_hit;
  wire ctrl_read_only;
  wire [31:0] ctrl_value;

  ldb_regs_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_copy_n[RST_CTRL]),
      .write          (write_ok),
      .word           (word),
      .merged         (merged),
      .seq_llr_en     (seq_llr_en),
      .seq_tr_en      (seq_tr_en),
      .seq_foe_en     (seq_foe_en),
      .seq_cpr_en     (seq_cpr_en),
      .seq_mimo_mode  (seq_mimo_mode),
      .format_changing(format_changing),
      .commit_busy    (commit_busy),
      .stall          (stall),
      .cdc_busy       (cdc_busy),
      .st_seq_state   (st_seq_state),
      .st_locked      (st_locked),
      .st_los         (st_los),
      .st_cd_bank_sel (st_cd_bank_sel),
      .st_cap_busy    (st_cap_busy),
      .st_cap_done    (st_cap_done),
      .irq_status     (irq_status),
      .ctrl_auto      (ctrl_auto),
      .irq_enable     (irq_enable),
      .stall_clocks   (stall_clocks),
      .eff_llr_en     (eff_llr_en),
      .eff_tr_en      (cfg_eff_tr_en),
      .eff_foe_en     (cfg_eff_foe_en),
      .eff_cpr_en     (cfg_eff_cpr_en),
      .eff_mimo_mode  (cfg_eff_mimo_mode),
      .read_hit       (ctrl_hit),
      .read_only      (ctrl_read_only),
      .read_value     (ctrl_value)
  );

  // ingress group
  wire ing_hit;
  wire ing_read_only;
  wire ing_shadow;
  wire [31:0] ing_value;

  ldb_regs_ingress u_ingress (
      .clk         (clk),
      .rst_n       (rst_copy_n[RST_INGRESS]),
      .write       (write_ok),
      .word        (word),
      .merged      (merged),
      .st_ing_iq_x (st_ing_iq_x),
      .st_ing_iq_y (st_ing_iq_y),
      .st_ing_power(st_ing_power),
      .st_ing_dc   (st_ing_dc),
      .dc_en       (cfg_ing_ctrl_dc_en),
      .iq_en       (cfg_ing_ctrl_iq_en),
      .iq_adapt    (cfg_ing_ctrl_iq_adapt),
      .dc_shift    (cfg_ing_ctrl_dc_shift),
      .iq_shift    (cfg_ing_ctrl_iq_shift),
      .clip_freeze (cfg_ing_ctrl_clip_freeze),
      .pwr_win     (cfg_ing_pwr_win_log2_words),
      .los_thresh  (cfg_ing_los_thresh),
      .los_words   (cfg_ing_los_words),
      .iq_host_x   (cfg_ing_iq_host_x),
      .iq_host_y   (cfg_ing_iq_host_y),
      .skew_int    (sh_ing_skew_int),
      .read_hit    (ing_hit),
      .read_only   (ing_read_only),
      .read_shadow (ing_shadow),
      .read_value  (ing_value)
  );

  // bulk cd, timing and scan group
  wire [15:0] cd_disp;
  wire [5:0] sec_bypass;
  wire [95:0] sec_disp;
  wire cd_hit;
  wire cd_read_only;
  wire cd_shadow;
  wire [31:0] cd_value;

  ldb_regs_cd #(
      .LANES(LANES)
  ) u_cd (
      .clk             (clk),
      .rst_n           (rst_copy_n[RST_CD]),
      .write           (write_ok),
      .word            (word),
      .merged          (merged),
      .ctrl_auto       (ctrl_auto),
      .seq_scan_est    (seq_scan_est),
      .scan_host_done  (scan_host_done),
      .scan_result     (scan_result),
      .cd_active       (cd_active),
      .cd_secsum       (cd_secsum),
      .st_tr_phase     (st_tr_phase),
      .st_tr_err       (st_tr_err),
      .st_scan_cost    (st_scan_cost),
      .cd_disp         (cd_disp),
      .cd_trim         (sh_cd_trim),
      .cd_edge         (sh_cd_edge),
      .tr_kp_shift     (cfg_tr_gain_kp_shift),
      .tr_ki_shift     (cfg_tr_gain_ki_shift),
      .scan_log2_blocks(cfg_scan_ctrl_log2_blocks),
      .scan_coarse     (cfg_scan_step_coarse),
      .scan_fine       (cfg_scan_step_fine),
      .eff_scan_est    (cfg_eff_scan_est),
      .read_hit        (cd_hit),
      .read_only       (cd_read_only),
      .read_shadow     (cd_shadow),
      .read_value      (cd_value)
  );

  // mimo, foe, cpr and output group
  wire [1:0] format;
  wire rcv_hit;
  wire rcv_read_only;
  wire rcv_shadow;
  wire [31:0] rcv_value;

  // FOE_CTRL.ACQ is the sequencer's in automatic mode, set only in FREQ_ACQ
  localparam [3:0] SEQ_STATE_FREQ = 4'd5;
  wire foe_acq_host;
  wire foe_track_host;
  wire foe_freeze_host;

  assign cfg_foe_ctrl_acq = ctrl_auto ? (st_seq_state == SEQ_STATE_FREQ) : foe_acq_host;
  assign cfg_foe_ctrl_track = ctrl_auto ? seq_foe_track : foe_track_host;
  assign cfg_foe_ctrl_freeze = !ctrl_auto && foe_freeze_host;

  ldb_regs_recovery u_recovery (
      .clk            (clk),
      .rst_n          (rst_copy_n[RST_RECOVERY]),
      .write          (write_ok),
      .word           (word),
      .merged         (merged),
      .st_mimo_tap    (st_mimo_tap),
      .st_foe_est     (st_foe_est),
      .st_foe_freq    (st_foe_freq),
      .st_foe_track_sum(st_foe_track_sum),
      .st_cpr_phase_x (st_cpr_phase_x),
      .st_cpr_phase_y (st_cpr_phase_y),
      .mimo_mu_shift  (cfg_mimo_ctrl_mu_shift),
      .mimo_init_spike(cfg_mimo_ctrl_init_spike),
      .mimo_taps      (sh_mimo_taps),
      .mimo_cma_r2    (cfg_mimo_cma_r2),
      .mimo_sing      (cfg_mimo_sing),
      .centre_thresh  (cfg_mimo_centre_thresh),
      .centre_en      (cfg_mimo_centre_en),
      .mimo_tap_filter(cfg_mimo_tap_sel_filter),
      .mimo_tap_index (cfg_mimo_tap_sel_tap),
      .foe_log2_avg   (cfg_foe_ctrl_log2_avg),
      .foe_gain_shift (cfg_foe_ctrl_gain_shift),
      .foe_acq        (foe_acq_host),
      .foe_track      (foe_track_host),
      .foe_freeze     (foe_freeze_host),
      .foe_track_gain (cfg_foe_track_gain),
      .cpr_win        (sh_cpr_win),
      .cpr_slip       (cfg_cpr_slip),
      .format         (format),
      .llr_scale      (sh_llr_scale),
      .read_hit       (rcv_hit),
      .read_only      (rcv_read_only),
      .read_shadow    (rcv_shadow),
      .read_value     (rcv_value)
  );

  // monitor, sequencer and capture group
  wire mon_hit;
  wire mon_read_only;
  wire [31:0] mon_value;

  ldb_regs_monitor u_monitor (
      .clk              (clk),
      .rst_n            (rst_copy_n[RST_MONITOR]),
      .write            (write_ok),
      .read             (read_ok),
      .word             (word),
      .merged           (merged),
      .st_pmon_sig_x    (st_pmon_sig_x),
      .st_pmon_err_x    (st_pmon_err_x),
      .st_pmon_sig_y    (st_pmon_sig_y),
      .st_pmon_err_y    (st_pmon_err_y),
      .eff_scan_est     (cfg_eff_scan_est),
      .st_cap_busy      (st_cap_busy),
      .st_cap_done      (st_cap_done),
      .st_cap_data      (st_cap_data),
      .pmon_log2_symbols(cfg_pmon_ctrl_log2_symbols),
      .pmon_snr_min     (cfg_pmon_snr_min),
      .seq_to_signal    (cfg_seq_to_signal),
      .seq_to_scan      (cfg_seq_to_scan),
      .seq_to_timing    (cfg_seq_to_timing),
      .seq_to_cma       (cfg_seq_to_cma),
      .seq_to_freq      (cfg_seq_to_freq),
      .seq_to_radius    (cfg_seq_to_radius),
      .seq_to_dd        (cfg_seq_to_dd),
      .seq_slip_max     (cfg_seq_slip_max),
      .seq_tr_err_max   (cfg_seq_tr_err_max),
      .cap_tap          (cfg_cap_ctrl_tap),
      .cap_pol          (cfg_cap_ctrl_pol),
      .cap_trig         (cfg_cap_ctrl_trig),
      .cap_word         (cfg_cap_addr_word),
      .cap_lane         (cfg_cap_addr_lane),
      .read_hit         (mon_hit),
      .read_only        (mon_read_only),
      .read_value       (mon_value)
  );

  // sections and skew coefficients
  ldb_regs_sections u_sections (
      .clk            (clk),
      .sec_rst_n      (rst_copy_n[RST_SECTIONS+:RST_SECTION_COPIES]),
      .write          (shadow_write),
      .merged         (merged),
      .sec_index      (sec_index),
      .sec_field      (sec_word[1:0]),
      .sec_reg_hit    (sec_reg_hit),
      .sec_coef_hit   (sec_coef_hit),
      .sec_coef_index (sec_coef_index),
      .skew_coef_hit  (skew_coef_hit),
      .skew_coef_index(skew_coef_index),
      .sec_bypass     (sec_bypass),
      .sec_taylor2    (sh_sec_ctrl_taylor2),
      .sec_smooth_en  (sh_sec_ctrl_smooth_en),
      .sec_taps       (sh_sec_ctrl_taps),
      .sec_disp       (sec_disp),
      .sec_gamma      (sh_sec_gamma),
      .sec_smooth     (sh_sec_smooth),
      .sec_coef       (sh_sec_coef),
      .skew_coef      (sh_ing_skew_coef)
  );

  // read mux
  wire [COUNTERS*32-1:0] counter_values;

  ldb_regs_read u_read (
      .sec_field      (sec_word[1:0]),
      .sec_index      (sec_index),
      .sec_reg_hit    (sec_reg_hit),
      .sec_coef_hit   (sec_coef_hit),
      .sec_coef_index (sec_coef_index),
      .skew_coef_hit  (skew_coef_hit),
      .skew_coef_index(skew_coef_index),
      .counter_hit    (counter_hit),
      .counter_index  (counter_index),
      .counter_values (counter_values),
      .sec_bypass     (sec_bypass),
      .sec_taylor2    (sh_sec_ctrl_taylor2),
      .sec_smooth_en  (sh_sec_ctrl_smooth_en),
      .sec_taps       (sh_sec_ctrl_taps),
      .sec_disp       (sec_disp),
      .sec_gamma      (sh_sec_gamma),
      .sec_smooth     (sh_sec_smooth),
      .sec_coef       (sh_sec_coef),
      .skew_coef      (sh_ing_skew_coef),
      .ctrl_hit       (ctrl_hit),
      .ctrl_read_only (ctrl_read_only),
      .ctrl_value     (ctrl_value),
      .ing_hit        (ing_hit),
      .ing_read_only  (ing_read_only),
      .ing_shadow     (ing_shadow),
      .ing_value      (ing_value),
      .cd_hit         (cd_hit),
      .cd_read_only   (cd_read_only),
      .cd_shadow      (cd_shadow),
      .cd_value       (cd_value),
      .rcv_hit        (rcv_hit),
      .rcv_read_only  (rcv_read_only),
      .rcv_shadow     (rcv_shadow),
      .rcv_value      (rcv_value),
      .mon_hit        (mon_hit),
      .mon_read_only  (mon_read_only),
      .mon_value      (mon_value),
      .mapped         (mapped),
      .read_only      (read_only),
      .shadow         (shadow),
      .read_value     (read_value)
  );

  // access rules
  wire commit_request = hit_commit && pstrb[0] && pwdata[COMMIT_BIT];
  wire commit_refused = commit_busy || ((format != format_active) && eff_llr_en);
  wire format_three = hit_format && pstrb[0] && (pwdata[1:0] == 2'd3);
  wire cap_tap_change = (word == ADDR_CAP_CTRL[15:2]) && pstrb[0] &&
      ((pwdata[CAP_CTRL_TAP_LSB+:4] != cfg_cap_ctrl_tap) ||
      (pwdata[CAP_CTRL_POL_BIT] != cfg_cap_ctrl_pol));

  assign error = !mapped || (pwrite && read_only) || (pwrite && shadow && shadow_hold) ||
      (pwrite && commit_request && commit_refused) || (pwrite && format_three) ||
      (pwrite && cap_tap_change && st_cap_busy) || (!pwrite && hit_cap_data && st_cap_busy);

  // a capture read waits for its read-out pipeline
  wire cap_wait = access && !pwrite && hit_cap_data && st_cap_done && !st_cap_busy && !st_cap_ready;

  assign pready  = rst_copy_n[RST_ACCESS] && !cap_wait;
  assign pslverr = access && error;
  assign prdata  = (read_ok && !cap_wait) ? read_value : 32'd0;

  // counters and interrupt
  wire counter_write = write_ok && any_strobe && counter_hit;
  wire irq_status_write = write_ok && (word == ADDR_IRQ_STATUS[15:2]);
  wire [IRQ_BITS-1:0] irq_clear = irq_status_write ? (pwdata[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]) :
      {IRQ_BITS{1'b0}};

  // clip counts widened to the counter increment
  wire [8:0] clip_xi = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_xi};
  wire [8:0] clip_xq = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_xq};
  wire [8:0] clip_yi = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_yi};
  wire [8:0] clip_yq = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_yq};

  ldb_regs_events u_events (
      .clk            (clk),
      .rst_n          (rst_copy_n[RST_EVENTS]),
      .counter_clear  (counter_write),
      .counter_index  (counter_index),
      .irq_clear      (irq_clear),
      .inc_clip_xi    (clip_xi),
      .inc_clip_xq    (clip_xq),
      .inc_clip_yi    (clip_yi),
      .inc_clip_yq    (clip_yq),
      .inc_slip_x     (inc_slip_x),
      .inc_slip_y     (inc_slip_y),
      .inc_overflow   (inc_overflow),
      .inc_partial    (inc_partial),
      .inc_reacq      (inc_reacq),
      .inc_cma_restart(inc_cma_restart),
      .inc_mimo_drop  (inc_mimo_drop),
      .inc_mimo_repeat(inc_mimo_repeat),
      .ev_lock_lost   (ev_lock_lost),
      .ev_locked      (ev_locked),
      .ev_cap_done    (ev_cap_done),
      .st_los         (st_los),
      .commit_done    (commit_done),
      .bulk_sat       (bulk_sat),
      .counter_values (counter_values),
      .irq_status     (irq_status)
  );

  assign irq = |(irq_status & irq_enable);

  // commit
  ldb_regs_commit #(
      .LANES(LANES)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_copy_n[RST_COMMIT]),
      .commit_req     (write_ok && commit_request),
      .stall_clocks   (stall_clocks),
      .auto_mode      (ctrl_auto),
      .scan_est       (cfg_eff_scan_est),
      .sh_cd_disp     (cd_disp),
      .sh_sec_bypass  (sec_bypass),
      .sh_sec_disp    (sec_disp),
      .sh_format      (format),
      .adc_valid      (adc_valid),
      .pk_token_out   (pk_token_out),
      .cdc_done       (cdc_done),
      .bank_req       (seq_bank_req),
      .bin_valid      (cdb_bin_valid),
      .bin_half       (cdb_bin_half),
      .ing_token_in   (ing_token_in),
      .commit_now     (commit_now),
      .commit_done    (commit_done),
      .bank_done      (regs_bank_done),
      .bank_swap      (regs_bank_swap),
      .cdc_start      (cdc_start),
      .cdc_disp       (cdc_disp),
      .busy           (commit_busy),
      .bank_busy      (bank_busy),
      .stall          (stall),
      .cd_active      (cd_active),
      .cd_secsum      (cd_secsum),
      .format_active  (format_active),
      .format_changing(format_changing),
      .bulk_sat       (bulk_sat)
  );

  // write pulses
  assign tr_phase_wr = write_ok && (word == ADDR_TR_PHASE[15:2]) && (|pstrb[1:0]);
  assign cfg_tr_phase = (st_tr_phase & ~byte_mask[15:0]) | (pwdata[15:0] & byte_mask[15:0]);
  assign foe_freq_wr = write_ok && (word == ADDR_FOE_FREQ[15:2]) && (|pstrb[2:0]);
  assign cfg_foe_freq = (st_foe_freq & ~byte_mask[23:0]) | (pwdata[23:0] & byte_mask[23:0]);
  assign mimo_tap_wr = write_ok && (word == ADDR_MIMO_TAP_DATA[15:2]) && any_strobe;
  assign cfg_mimo_tap_data = merge(st_mimo_tap, pwdata, byte_mask);
  assign mimo_init = write_ok && (word == ADDR_MIMO_CTRL[15:2]) && pstrb[1] &&
      pwdata[MIMO_CTRL_INIT_BIT];
  assign scan_start = write_ok && (word == ADDR_SCAN_CTRL[15:2]) && pstrb[0] &&
      pwdata[SCAN_CTRL_START_BIT];
  assign pmon_ctrl_wr = write_ok && (word == ADDR_PMON_CTRL[15:2]) && pstrb[0];
  assign cap_start = write_ok && (word == ADDR_CAP_CTRL[15:2]) && pstrb[0] &&
      pwdata[CAP_CTRL_START_BIT];
  assign cap_addr_wr = write_ok && (word == ADDR_CAP_ADDR[15:2]);

  // outputs
  assign regs_commit_busy = commit_busy;
  assign regs_bank_busy = bank_busy;
  assign regs_stall = stall;
  assign regs_cd_active = cd_active;
  assign regs_cd_secsum = cd_secsum;
  assign regs_format_active = format_active;
  assign regs_format_done = commit_done && format_changing;
  assign sh_cd_disp = cd_disp;
  assign sh_sec_ctrl_bypass = sec_bypass;
  assign sh_sec_disp = sec_disp;
  assign sh_format = format;
  assign cfg_ctrl_auto = ctrl_auto;
  assign cfg_eff_llr_en = eff_llr_en;

endmodule

`default_nettype wire
