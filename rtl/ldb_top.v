`default_nettype none

module ldb_top #(
    parameter integer LANES = 256
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                adc_valid,
    input  wire [ 8*LANES-1:0] adc_xi,
    input  wire [ 8*LANES-1:0] adc_xq,
    input  wire [ 8*LANES-1:0] adc_yi,
    input  wire [ 8*LANES-1:0] adc_yq,
    output wire [        15:0] tr_phase,
    output wire                tr_valid,
    output wire                m_axis_tvalid,
    input  wire                m_axis_tready,
    output wire [30*LANES-1:0] m_axis_tdata,
    output wire [         2:0] m_axis_tuser,
    input  wire                psel,
    input  wire                penable,
    input  wire                pwrite,
    input  wire [        15:0] paddr,
    input  wire [        31:0] pwdata,
    input  wire [         3:0] pstrb,
    input  wire [         2:0] pprot,
    output wire [        31:0] prdata,
    output wire                pready,
    output wire                pslverr,
    output wire                irq
);

  `include "ldb_params.vh"
  `include "ldb_cap_params.vh"

  localparam integer CLIP_W = $clog2(LANES) + 1;
  localparam integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;
  localparam integer ROT_W = 13;
  localparam integer DD_BUS_W = 2 * SYM_W * UPD;
  localparam integer ROT_BUS_W = 2 * ROT_W * UPD;

  // Reset tree, one leaf per unit. A unit with more reset registers than one net may reach
  // takes one leaf per reset group (the register block, the timing unit, the CD scan and the
  // MIMO), so every clear inside a unit comes straight from its reset input.
  localparam integer RST_INGRESS = 0;
  localparam integer RST_CD_BULK = 1;
  localparam integer RST_SEQ = 2;
  localparam integer RST_DBP_CHAIN = 3;
  localparam integer RST_FOE = 4;
  localparam integer RST_CPR = 5;
  localparam integer RST_DEMAP = 6;
  localparam integer RST_PMON = 7;
  localparam integer RST_LLR_PACK = 8;
  localparam integer RST_CAPTURE = 9;
  localparam integer RST_REGS = 10;
  localparam integer RST_REGS_COPIES = 15;
  localparam integer RST_TIMING = RST_REGS + RST_REGS_COPIES;
  localparam integer RST_TIMING_COPIES = 3;
  localparam integer RST_CD_SCAN = RST_TIMING + RST_TIMING_COPIES;
  localparam integer RST_CD_SCAN_COPIES = 2;
  localparam integer RST_MIMO = RST_CD_SCAN + RST_CD_SCAN_COPIES;
  localparam integer RST_MIMO_COPIES = 10;
  localparam integer RST_COPIES = RST_MIMO + RST_MIMO_COPIES;
  localparam integer RST_DEPTH = 2;

  wire [RST_COPIES-1:0] rst_sync_n;

  ldb_rst_sync #(
      .COPIES(RST_COPIES),
      .DEPTH (RST_DEPTH)
  ) u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // The ADC word waits one clock here. The register block sees adc_valid at the port, one clock
  // ahead of the chain, so it can place the token and commit_now from registers.
  reg               adc_valid_q;
  reg [8*LANES-1:0] adc_xi_q;
  reg [8*LANES-1:0] adc_xq_q;
  reg [8*LANES-1:0] adc_yi_q;
  reg [8*LANES-1:0] adc_yq_q;

  always @(posedge clk or negedge rst_sync_n[RST_INGRESS]) begin
    if (!rst_sync_n[RST_INGRESS]) adc_valid_q <= 1'b0;
    else adc_valid_q <= adc_valid;
  end

  always @(posedge clk) begin
    adc_xi_q <= adc_xi;
    adc_xq_q <= adc_xq;
    adc_yi_q <= adc_yi;
    adc_yq_q <= adc_yq;
  end

  // commit control
  wire ing_token_in;
  wire commit_now;
  wire pk_token_out;
  wire cdc_start;
  wire [15:0] cdc_disp;
  wire cdc_busy;
  wire cdc_done;
  wire regs_commit_busy;
  wire regs_bank_busy;
  wire regs_stall;
  wire [15:0] regs_cd_active;
  wire [15:0] regs_cd_secsum;

  // shadow fields
  wire [14:0] sh_ing_skew_int;
  wire [383:0] sh_ing_skew_coef;
  wire [15:0] sh_cd_disp;
  wire [4:0] sh_cd_trim;
  wire [10:0] sh_cd_edge;
  wire [SECTIONS-1:0] sh_sec_ctrl_bypass;
  wire [SECTIONS-1:0] sh_sec_ctrl_taylor2;
  wire [SECTIONS-1:0] sh_sec_ctrl_smooth_en;
  wire [5*SECTIONS-1:0] sh_sec_ctrl_taps;
  wire [16*SECTIONS-1:0] sh_sec_disp;
  wire [16*SECTIONS-1:0] sh_sec_gamma;
  wire [30*SECTIONS-1:0] sh_sec_smooth;
  wire [260*SECTIONS-1:0] sh_sec_coef;
  wire [3:0] sh_mimo_taps;
  wire [2:0] sh_cpr_win;
  wire [1:0] sh_format;
  wire [11:0] sh_llr_scale;

  // effective and direct fields
  wire cfg_ctrl_auto;
  wire cfg_eff_llr_en;
  wire cfg_eff_tr_en;
  wire cfg_eff_foe_en;
  wire cfg_eff_cpr_en;
  wire [1:0] cfg_eff_mimo_mode;
  wire [15:0] cfg_eff_scan_est;
  wire cfg_ing_ctrl_dc_en;
  wire cfg_ing_ctrl_iq_en;
  wire cfg_ing_ctrl_iq_adapt;
  wire [3:0] cfg_ing_ctrl_dc_shift;
  wire [3:0] cfg_ing_ctrl_iq_shift;
  wire [7:0] cfg_ing_ctrl_clip_freeze;
  wire [3:0] cfg_ing_pwr_win_log2_words;
  wire [15:0] cfg_ing_los_thresh;
  wire [15:0] cfg_ing_los_words;
  wire [27:0] cfg_ing_iq_host_x;
  wire [27:0] cfg_ing_iq_host_y;
  wire [4:0] cfg_tr_gain_kp_shift;
  wire [4:0] cfg_tr_gain_ki_shift;
  wire [15:0] cfg_tr_phase;
  wire tr_phase_wr;
  wire [3:0] cfg_scan_ctrl_log2_blocks;
  wire scan_start;
  wire [15:0] cfg_scan_step_coarse;
  wire [15:0] cfg_scan_step_fine;
  wire [3:0] cfg_mimo_ctrl_mu_shift;
  wire cfg_mimo_ctrl_init_spike;
  wire mimo_init;
  wire [19:0] cfg_mimo_cma_r2;
  wire [15:0] cfg_mimo_sing;
  wire [7:0] cfg_mimo_centre_thresh;
  wire cfg_mimo_centre_en;
  wire [1:0] cfg_mimo_tap_sel_filter;
  wire [3:0] cfg_mimo_tap_sel_tap;
  wire [31:0] cfg_mimo_tap_data;
  wire mimo_tap_wr;
  wire [3:0] cfg_foe_ctrl_log2_avg;
  wire [3:0] cfg_foe_ctrl_gain_shift;
  wire cfg_foe_ctrl_acq;
  wire cfg_foe_ctrl_track;
  wire cfg_foe_ctrl_freeze;
  wire [7:0] cfg_foe_track_gain;
  wire [27:0] st_foe_track_sum;
  wire seq_foe_track;
  wire [9:0] cpr_ft_inc;
  wire cpr_ft_valid;
  wire [23:0] cfg_foe_freq;
  wire foe_freq_wr;
  wire [15:0] cfg_cpr_slip;
  wire [4:0] cfg_pmon_ctrl_log2_symbols;
  wire [15:0] cfg_pmon_snr_min;
  wire pmon_ctrl_wr;
  wire [15:0] cfg_seq_to_signal;
  wire [15:0] cfg_seq_to_scan;
  wire [15:0] cfg_seq_to_timing;
  wire [15:0] cfg_seq_to_cma;
  wire [15:0] cfg_seq_to_freq;
  wire [15:0] cfg_seq_to_radius;
  wire [15:0] cfg_seq_to_dd;
  wire [15:0] cfg_seq_slip_max;
  wire [15:0] cfg_seq_tr_err_max;
  wire [3:0] cfg_cap_ctrl_tap;
  wire cfg_cap_ctrl_pol;
  wire [3:0] cfg_cap_ctrl_trig;
  wire cap_start;
  wire cap_addr_wr;
  wire [5:0] cfg_cap_addr_word;
  wire [15:0] cfg_cap_addr_lane;

  // status and counter increments
  wire [27:0] st_ing_iq_x;
  wire [27:0] st_ing_iq_y;
  wire [79:0] st_ing_power;
  wire [63:0] st_ing_dc;
  wire st_los;
  wire st_cd_bank_sel;
  wire [15:0] st_tr_err;
  wire [31:0] st_mimo_tap;
  wire [23:0] st_foe_est;
  wire [23:0] st_foe_freq;
  wire [15:0] st_cpr_phase_x;
  wire [15:0] st_cpr_phase_y;
  wire [CLIP_W-1:0] inc_clip_xi;
  wire [CLIP_W-1:0] inc_clip_xq;
  wire [CLIP_W-1:0] inc_clip_yi;
  wire [CLIP_W-1:0] inc_clip_yq;
  wire inc_overflow;
  wire inc_partial;

  // sequencer and blind cd scan
  wire seq_llr_en;
  wire seq_tr_en;
  wire seq_foe_en;
  wire seq_foe_acq;
  wire seq_cpr_en;
  wire [1:0] seq_mimo_mode;
  wire seq_mimo_init;
  wire [15:0] seq_scan_est;
  wire [3:0] st_seq_state;
  wire st_locked;
  wire inc_reacq;
  wire ev_lock_lost;
  wire ev_locked;
  wire seq_bank_req;
  wire cdb_bin_valid;
  wire cdb_bin_half;
  wire cdb_bin_valid_early;
  wire cdb_bin_half_early;
  wire regs_bank_done;
  wire regs_bank_swap;
  wire [1:0] regs_format_active;
  wire regs_format_done;
  wire scan_go;
  wire scan_abort;
  wire scan_busy;
  wire scan_done;
  wire scan_host_done;
  wire [15:0] scan_est;
  wire [31:0] st_scan_cost;

  // performance monitor
  wire [31:0] st_pmon_sig_x;
  wire [31:0] st_pmon_err_x;
  wire [31:0] st_pmon_sig_y;
  wire [31:0] st_pmon_err_y;
  wire pmon_snr_low;

  // capture buffer
  wire st_cap_busy;
  wire st_cap_done;
  wire [23:0] st_cap_data;
  wire st_cap_ready;
  wire ev_cap_done;

  // mimo restarts and centering shifts
  wire inc_cma_restart;
  wire inc_mimo_drop;
  wire inc_mimo_repeat;

  // cpr slips
  wire [8:0] inc_slip_x;
  wire [8:0] inc_slip_y;

  // registers
  ldb_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk                       (clk),
      .rst_n                     (rst_sync_n[RST_REGS+:RST_REGS_COPIES]),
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
      .regs_format_active        (regs_format_active),
      .regs_format_done          (regs_format_done),
      .scan_host_done            (scan_host_done),
      .scan_result               (scan_est),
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
      .cap_addr_wr               (cap_addr_wr),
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
      .st_tr_phase               (tr_phase),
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

  // sample ingress
  wire [SMP_BUS_W-1:0] ing_x_out;
  wire [SMP_BUS_W-1:0] ing_y_out;
  wire ing_valid_out;
  wire ing_token_out;

  ldb_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk                       (clk),
      .rst_n                     (rst_sync_n[RST_INGRESS]),
      .ing_xi_in                 (adc_xi_q),
      .ing_xq_in                 (adc_xq_q),
      .ing_yi_in                 (adc_yi_q),
      .ing_yq_in                 (adc_yq_q),
      .ing_valid_in              (adc_valid_q),
      .ing_token_in              (ing_token_in),
      .commit_now                (commit_now),
      .sh_ing_skew_int           (sh_ing_skew_int),
      .sh_ing_skew_coef          (sh_ing_skew_coef),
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
      .ing_x_out                 (ing_x_out),
      .ing_y_out                 (ing_y_out),
      .ing_valid_out             (ing_valid_out),
      .ing_token_out             (ing_token_out),
      .st_ing_iq_x               (st_ing_iq_x),
      .st_ing_iq_y               (st_ing_iq_y),
      .st_ing_power              (st_ing_power),
      .st_ing_dc                 (st_ing_dc),
      .st_los                    (st_los),
      .inc_clip_xi               (inc_clip_xi),
      .inc_clip_xq               (inc_clip_xq),
      .inc_clip_yi               (inc_clip_yi),
      .inc_clip_yq               (inc_clip_yq)
  );

  // bulk cd
  wire [SMP_BUS_W-1:0] cdb_x_out;
  wire [SMP_BUS_W-1:0] cdb_y_out;
  wire cdb_valid_out;
  wire cdb_token_out;
  wire [8*LANES-1:0] cdb_band_x;
  wire [8*LANES-1:0] cdb_band_y;
  wire cdb_bin_token;

  ldb_cd_bulk #(
      .LANES(LANES)
  ) u_cd_bulk (
      .clk                (clk),
      .rst_n              (rst_sync_n[RST_CD_BULK]),
      .cdb_x_in           (ing_x_out),
      .cdb_y_in           (ing_y_out),
      .cdb_valid_in       (ing_valid_out),
      .cdb_token_in       (ing_token_out),
      .cdb_x_out          (cdb_x_out),
      .cdb_y_out          (cdb_y_out),
      .cdb_valid_out      (cdb_valid_out),
      .cdb_token_out      (cdb_token_out),
      .sh_cd_trim         (sh_cd_trim),
      .sh_cd_edge         (sh_cd_edge),
      .commit_now         (commit_now),
      .seq_swap           (regs_bank_swap),
      .cdc_start          (cdc_start),
      .cdc_disp           (cdc_disp),
      .cdc_busy           (cdc_busy),
      .cdc_done           (cdc_done),
      .st_cd_bank_sel     (st_cd_bank_sel),
      .cdb_band_x         (cdb_band_x),
      .cdb_band_y         (cdb_band_y),
      .cdb_bin_valid      (cdb_bin_valid),
      .cdb_bin_half       (cdb_bin_half),
      .cdb_bin_token      (cdb_bin_token),
      .cdb_bin_valid_early(cdb_bin_valid_early),
      .cdb_bin_half_early (cdb_bin_half_early)
  );

  // timing recovery
  ldb_timing #(
      .LANES(LANES)
  ) u_timing (
      .clk                 (clk),
      .rst_n               (rst_sync_n[RST_TIMING+:RST_TIMING_COPIES]),
      .tr_band_x           (cdb_band_x),
      .tr_band_y           (cdb_band_y),
      .tr_bin_valid        (cdb_bin_valid),
      .tr_bin_half         (cdb_bin_half),
      .tr_bin_token        (cdb_bin_token),
      .commit_now          (commit_now),
      .tr_swap             (regs_bank_swap),
      .cdc_disp            (cdc_disp),
      .sh_sec_disp         (sh_sec_disp),
      .sh_sec_ctrl_bypass  (sh_sec_ctrl_bypass),
      .regs_cd_secsum      (regs_cd_secsum),
      .regs_bank_busy      (regs_bank_busy),
      .cfg_eff_tr_en       (cfg_eff_tr_en),
      .cfg_tr_gain_kp_shift(cfg_tr_gain_kp_shift),
      .cfg_tr_gain_ki_shift(cfg_tr_gain_ki_shift),
      .cfg_tr_phase        (cfg_tr_phase),
      .tr_phase_wr         (tr_phase_wr),
      .tr_phase            (tr_phase),
      .tr_valid            (tr_valid),
      .st_tr_err           (st_tr_err)
  );

  ldb_cd_scan #(
      .LANES(LANES)
  ) u_cd_scan (
      .clk                      (clk),
      .rst_n                    (rst_sync_n[RST_CD_SCAN+:RST_CD_SCAN_COPIES]),
      .scan_band_x              (cdb_band_x),
      .scan_band_y              (cdb_band_y),
      .scan_bin_valid           (cdb_bin_valid),
      .scan_bin_half            (cdb_bin_half),
      .scan_start               (scan_go),
      .scan_abort               (scan_abort),
      .cfg_scan_ctrl_log2_blocks(cfg_scan_ctrl_log2_blocks),
      .cfg_scan_step_coarse     (cfg_scan_step_coarse),
      .cfg_scan_step_fine       (cfg_scan_step_fine),
      .scan_busy                (scan_busy),
      .scan_done                (scan_done),
      .scan_est                 (scan_est),
      .st_scan_cost             (st_scan_cost)
  );

  // acquisition sequencer
  ldb_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk                     (clk),
      .rst_n                   (rst_sync_n[RST_SEQ]),
      .cfg_ctrl_auto           (cfg_ctrl_auto),
      .adc_valid               (adc_valid_q),
      .st_los                  (st_los),
      .regs_stall              (regs_stall),
      .st_ing_power            (st_ing_power),
      .cfg_ing_los_thresh      (cfg_ing_los_thresh),
      .inc_clip_xi             (inc_clip_xi),
      .inc_clip_xq             (inc_clip_xq),
      .inc_clip_yi             (inc_clip_yi),
      .inc_clip_yq             (inc_clip_yq),
      .cfg_ing_ctrl_clip_freeze(cfg_ing_ctrl_clip_freeze),
      .scan_bin_valid          (cdb_bin_valid),
      .scan_bin_half           (cdb_bin_half),
      .st_tr_err               (st_tr_err),
      .inc_slip_x              (inc_slip_x),
      .inc_slip_y              (inc_slip_y),
      .inc_cma_restart         (inc_cma_restart),
      .pmon_snr_low            (pmon_snr_low),
      .cfg_foe_ctrl_log2_avg   (cfg_foe_ctrl_log2_avg),
      .regs_format_active      (regs_format_active),
      .regs_format_done        (regs_format_done),
      .cfg_seq_to_signal       (cfg_seq_to_signal),
      .cfg_seq_to_scan         (cfg_seq_to_scan),
      .cfg_seq_to_timing       (cfg_seq_to_timing),
      .cfg_seq_to_cma          (cfg_seq_to_cma),
      .cfg_seq_to_freq         (cfg_seq_to_freq),
      .cfg_seq_to_radius       (cfg_seq_to_radius),
      .cfg_seq_to_dd           (cfg_seq_to_dd),
      .cfg_seq_slip_max        (cfg_seq_slip_max),
      .cfg_seq_tr_err_max      (cfg_seq_tr_err_max),
      .host_scan_start         (scan_start),
      .scan_done               (scan_done),
      .scan_est                (scan_est),
      .scan_start              (scan_go),
      .scan_abort              (scan_abort),
      .scan_host_done          (scan_host_done),
      .seq_bank_req            (seq_bank_req),
      .regs_bank_done          (regs_bank_done),
      .seq_llr_en              (seq_llr_en),
      .seq_tr_en               (seq_tr_en),
      .seq_foe_en              (seq_foe_en),
      .seq_foe_acq             (seq_foe_acq),
      .seq_cpr_en              (seq_cpr_en),
      .seq_foe_track           (seq_foe_track),
      .seq_mimo_mode           (seq_mimo_mode),
      .seq_mimo_init           (seq_mimo_init),
      .seq_scan_est            (seq_scan_est),
      .st_seq_state            (st_seq_state),
      .st_locked               (st_locked),
      .inc_reacq               (inc_reacq),
      .ev_lock_lost            (ev_lock_lost),
      .ev_locked               (ev_locked)
  );

  // back-propagation sections
  wire [SMP_BUS_W-1:0] dbp_x_out;
  wire [SMP_BUS_W-1:0] dbp_y_out;
  wire dbp_valid_out;
  wire dbp_token_out;
  wire [CAP_ROW_W-1:0] cap_bus_cdb;
  wire cap_valid_cdb;
  wire [CAP_ROW_W-1:0] cap_bus_dbp;
  wire cap_valid_dbp;
  wire [CAP_TAP_EN_W-1:0] cap_tap_en;

  ldb_dbp_chain #(
      .LANES(LANES)
  ) u_dbp_chain (
      .clk                  (clk),
      .rst_n                (rst_sync_n[RST_DBP_CHAIN]),
      .commit_now           (commit_now),
      .sh_sec_ctrl_bypass   (sh_sec_ctrl_bypass),
      .sh_sec_ctrl_taylor2  (sh_sec_ctrl_taylor2),
      .sh_sec_ctrl_smooth_en(sh_sec_ctrl_smooth_en),
      .sh_sec_ctrl_taps     (sh_sec_ctrl_taps),
      .sh_sec_gamma         (sh_sec_gamma),
      .sh_sec_smooth        (sh_sec_smooth),
      .sh_sec_coef          (sh_sec_coef),
      .dbp_x_in             (cdb_x_out),
      .dbp_y_in             (cdb_y_out),
      .dbp_valid_in         (cdb_valid_out),
      .dbp_token_in         (cdb_token_out),
      .dbp_x_out            (dbp_x_out),
      .dbp_y_out            (dbp_y_out),
      .dbp_valid_out        (dbp_valid_out),
      .dbp_token_out        (dbp_token_out),
      .dbp_cap_en           (cap_tap_en[CAP_EN_W*CAP_B_SEC0+:CAP_EN_W*SECTIONS]),
      .dbp_cap_in           (cap_bus_cdb),
      .dbp_cap_valid_in     (cap_valid_cdb),
      .dbp_cap_out          (cap_bus_dbp),
      .dbp_cap_valid_out    (cap_valid_dbp)
  );

  // mimo equalizer
  wire [SYM_BUS_W-1:0] mimo_x_out;
  wire [SYM_BUS_W-1:0] mimo_y_out;
  wire mimo_valid_out;
  wire mimo_token_out;
  wire [DD_BUS_W-1:0] cpr_err_x;
  wire [DD_BUS_W-1:0] cpr_err_y;
  wire cpr_err_valid;

  ldb_mimo_eq #(
      .LANES(LANES),
      .UPD  (UPD)
  ) u_mimo (
      .clk                     (clk),
      .rst_n                   (rst_sync_n[RST_MIMO+:RST_MIMO_COPIES]),
      .commit_now              (commit_now),
      .sh_mimo_taps            (sh_mimo_taps),
      .sh_format               (sh_format),
      .cfg_eff_mimo_mode       (cfg_eff_mimo_mode),
      .cfg_mimo_ctrl_mu_shift  (cfg_mimo_ctrl_mu_shift),
      .cfg_mimo_ctrl_init_spike(cfg_mimo_ctrl_init_spike),
      .mimo_init               (mimo_init || seq_mimo_init),
      .cfg_mimo_cma_r2         (cfg_mimo_cma_r2),
      .cfg_mimo_sing           (cfg_mimo_sing),
      .cfg_mimo_centre_thresh  (cfg_mimo_centre_thresh),
      .cfg_mimo_centre_en      (cfg_mimo_centre_en),
      .cfg_mimo_tap_sel_filter (cfg_mimo_tap_sel_filter),
      .cfg_mimo_tap_sel_tap    (cfg_mimo_tap_sel_tap),
      .cfg_mimo_tap_data       (cfg_mimo_tap_data),
      .mimo_tap_wr             (mimo_tap_wr),
      .st_mimo_tap             (st_mimo_tap),
      .mimo_x_in               (dbp_x_out),
      .mimo_y_in               (dbp_y_out),
      .mimo_valid_in           (dbp_valid_out),
      .mimo_token_in           (dbp_token_out),
      .mimo_x_out              (mimo_x_out),
      .mimo_y_out              (mimo_y_out),
      .mimo_valid_out          (mimo_valid_out),
      .mimo_token_out          (mimo_token_out),
      .mup_dd_err_x            (cpr_err_x),
      .mup_dd_err_y            (cpr_err_y),
      .mup_dd_valid            (cpr_err_valid),
      .inc_cma_restart         (inc_cma_restart),
      .inc_mimo_drop           (inc_mimo_drop),
      .inc_mimo_repeat         (inc_mimo_repeat)
  );

  // frequency offset
  wire [SYM_BUS_W-1:0] foe_x_out;
  wire [SYM_BUS_W-1:0] foe_y_out;
  wire foe_valid_out;
  wire foe_token_out;
  wire [ROT_BUS_W-1:0] foe_rot_out;

  ldb_foe #(
      .LANES(LANES),
      .UPD  (UPD)
  ) u_foe (
      .clk                    (clk),
      .rst_n                  (rst_sync_n[RST_FOE]),
      .commit_now             (commit_now),
      .cfg_eff_foe_en         (cfg_eff_foe_en),
      .cfg_foe_ctrl_log2_avg  (cfg_foe_ctrl_log2_avg),
      .cfg_foe_ctrl_gain_shift(cfg_foe_ctrl_gain_shift),
      .cfg_foe_ctrl_acq       (cfg_foe_ctrl_acq),
      .cfg_foe_ctrl_track     (cfg_foe_ctrl_track),
      .cfg_foe_ctrl_freeze    (cfg_foe_ctrl_freeze),
      .cfg_foe_track_gain     (cfg_foe_track_gain),
      .cfg_foe_freq           (cfg_foe_freq),
      .foe_freq_wr            (foe_freq_wr),
      .st_foe_est             (st_foe_est),
      .st_foe_freq            (st_foe_freq),
      .st_foe_track_sum       (st_foe_track_sum),
      .foe_ft_inc             (cpr_ft_inc),
      .foe_ft_valid           (cpr_ft_valid),
      .foe_x_in               (mimo_x_out),
      .foe_y_in               (mimo_y_out),
      .foe_valid_in           (mimo_valid_out),
      .foe_token_in           (mimo_token_out),
      .foe_x_out              (foe_x_out),
      .foe_y_out              (foe_y_out),
      .foe_valid_out          (foe_valid_out),
      .foe_token_out          (foe_token_out),
      .foe_rot_out            (foe_rot_out)
  );

  // carrier phase recovery
  wire [SYM_BUS_W-1:0] cpr_x_out;
  wire [SYM_BUS_W-1:0] cpr_y_out;
  wire cpr_valid_out;
  wire cpr_token_out;

  ldb_cpr #(
      .LANES(LANES),
      .UPD  (UPD),
      .ROT_W(ROT_W)
  ) u_cpr (
      .clk           (clk),
      .rst_n         (rst_sync_n[RST_CPR]),
      .commit_now    (commit_now),
      .sh_cpr_win    (sh_cpr_win),
      .sh_format     (sh_format),
      .cfg_eff_cpr_en(cfg_eff_cpr_en),
      .cpr_x_in      (foe_x_out),
      .cpr_y_in      (foe_y_out),
      .cpr_rot_in    (foe_rot_out),
      .cpr_valid_in  (foe_valid_out),
      .cpr_token_in  (foe_token_out),
      .cpr_x_out     (cpr_x_out),
      .cpr_y_out     (cpr_y_out),
      .cpr_valid_out (cpr_valid_out),
      .cpr_token_out (cpr_token_out),
      .cpr_err_x     (cpr_err_x),
      .cpr_err_y     (cpr_err_y),
      .cpr_err_valid (cpr_err_valid),
      .st_cpr_phase_x(st_cpr_phase_x),
      .st_cpr_phase_y(st_cpr_phase_y),
      .cfg_cpr_slip  (cfg_cpr_slip),
      .inc_slip_x    (inc_slip_x),
      .inc_slip_y    (inc_slip_y),
      .cpr_ft_inc    (cpr_ft_inc),
      .cpr_ft_valid  (cpr_ft_valid)
  );

  // demapper
  wire [TDATA_W-1:0] dmp_llr_out;
  wire [1:0] dmp_format_out;
  wire dmp_valid_out;
  wire dmp_token_out;

  ldb_demap #(
      .LANES(LANES)
  ) u_demap (
      .clk           (clk),
      .rst_n         (rst_sync_n[RST_DEMAP]),
      .commit_now    (commit_now),
      .sh_format     (sh_format),
      .sh_llr_scale  (sh_llr_scale),
      .dmp_x_in      (cpr_x_out),
      .dmp_y_in      (cpr_y_out),
      .dmp_valid_in  (cpr_valid_out),
      .dmp_token_in  (cpr_token_out),
      .dmp_llr_out   (dmp_llr_out),
      .dmp_format_out(dmp_format_out),
      .dmp_valid_out (dmp_valid_out),
      .dmp_token_out (dmp_token_out)
  );

  // performance monitor
  ldb_pmon #(
      .LANES(LANES)
  ) u_pmon (
      .clk                       (clk),
      .rst_n                     (rst_sync_n[RST_PMON]),
      .commit_now                (commit_now),
      .sh_format                 (sh_format),
      .cfg_pmon_ctrl_log2_symbols(cfg_pmon_ctrl_log2_symbols),
      .pmon_ctrl_wr              (pmon_ctrl_wr),
      .cfg_pmon_snr_min          (cfg_pmon_snr_min),
      .pmon_x_in                 (cpr_x_out),
      .pmon_y_in                 (cpr_y_out),
      .pmon_valid_in             (cpr_valid_out),
      .pmon_token_in             (cpr_token_out),
      .st_pmon_sig_x             (st_pmon_sig_x),
      .st_pmon_err_x             (st_pmon_err_x),
      .st_pmon_sig_y             (st_pmon_sig_y),
      .st_pmon_err_y             (st_pmon_err_y),
      .pmon_snr_low              (pmon_snr_low)
  );

  // llr packer and stream output
  ldb_llr_pack #(
      .LANES(LANES)
  ) u_llr_pack (
      .clk           (clk),
      .rst_n         (rst_sync_n[RST_LLR_PACK]),
      .cfg_eff_llr_en(cfg_eff_llr_en),
      .pk_llr_in     (dmp_llr_out),
      .pk_format_in  (dmp_format_out),
      .pk_valid_in   (dmp_valid_out),
      .pk_token_in   (dmp_token_out),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .pk_token_out  (pk_token_out),
      .inc_partial   (inc_partial),
      .inc_overflow  (inc_overflow)
  );

  // capture taps, the sections have theirs in the chain
  localparam [CAP_ROW_W-1:0] CAP_BUS_EMPTY = {CAP_ROW_W{1'b0}};

  wire [CAP_ROW_W-1:0] cap_bus_adc;
  wire cap_valid_adc;
  wire [CAP_ROW_W-1:0] cap_bus_ing;
  wire cap_valid_ing;
  wire [CAP_ROW_W-1:0] cap_bus_mimo;
  wire cap_valid_mimo;
  wire [CAP_ROW_W-1:0] cap_bus_foe;
  wire cap_valid_foe;
  wire [CAP_ROW_W-1:0] cap_bus_cpr;
  wire cap_valid_cpr;
  wire [CAP_ROW_W-1:0] cap_bus_llr;
  wire cap_valid_llr;

  ldb_capture_tap #(
      .LANES   (LANES),
      .SAMPLE_W(ADC_W),
      .ENTRIES (LANES),
      .SPLIT   (1)
  ) u_cap_tap_adc (
      .clk          (clk),
      .cap_x        ({adc_xq, adc_xi}),
      .cap_y        ({adc_yq, adc_yi}),
      .cap_valid    (adc_valid),
      .cap_en       (cap_tap_en[CAP_EN_W*CAP_B_ADC+:CAP_EN_W]),
      .cap_bus_in   (CAP_BUS_EMPTY),
      .cap_valid_in (1'b0),
      .cap_bus_out  (cap_bus_adc),
      .cap_valid_out(cap_valid_adc)
  );

  ldb_capture_tap #(
      .LANES   (LANES),
      .SAMPLE_W(SMP_W),
      .ENTRIES (LANES)
  ) u_cap_tap_ing (
      .clk          (clk),
      .cap_x        (ing_x_out),
      .cap_y        (ing_y_out),
      .cap_valid    (ing_valid_out),
      .cap_en       (cap_tap_en[CAP_EN_W*CAP_B_ING+:CAP_EN_W]),
      .cap_bus_in   (cap_bus_adc),
      .cap_valid_in (cap_valid_adc),
      .cap_bus_out  (cap_bus_ing),
      .cap_valid_out(cap_valid_ing)
  );

  ldb_capture_tap #(
      .LANES   (LANES),
      .SAMPLE_W(SMP_W),
      .ENTRIES (LANES)
  ) u_cap_tap_cdb (
      .clk          (clk),
      .cap_x        (cdb_x_out),
      .cap_y        (cdb_y_out),
      .cap_valid    (cdb_valid_out),
      .cap_en       (cap_tap_en[CAP_EN_W*CAP_B_CDB+:CAP_EN_W]),
      .cap_bus_in   (cap_bus_ing),
      .cap_valid_in (cap_valid_ing),
      .cap_bus_out  (cap_bus_cdb),
      .cap_valid_out(cap_valid_cdb)
  );

  ldb_capture_tap #(
      .LANES   (LANES),
      .SAMPLE_W(SYM_W),
      .ENTRIES (SYMS)
  ) u_cap_tap_mimo (
      .clk          (clk),
      .cap_x        (mimo_x_out),
      .cap_y        (mimo_y_out),
      .cap_valid    (mimo_valid_out),
      .cap_en       (cap_tap_en[CAP_EN_W*CAP_B_MIMO+:CAP_EN_W]),
      .cap_bus_in   (cap_bus_dbp),
      .cap_valid_in (cap_valid_dbp),
      .cap_bus_out  (cap_bus_mimo),
      .cap_valid_out(cap_valid_mimo)
  );

  ldb_capture_tap #(
      .LANES   (LANES),
      .SAMPLE_W(SYM_W),
      .ENTRIES (SYMS)
  ) u_cap_tap_foe (
      .clk          (clk),
      .cap_x        (foe_x_out),
      .cap_y        (foe_y_out),
      .cap_valid    (foe_valid_out),
      .cap_en       (cap_tap_en[CAP_EN_W*CAP_B_FOE+:CAP_EN_W]),
      .cap_bus_in   (cap_bus_mimo),
      .cap_valid_in (cap_valid_mimo),
      .cap_bus_out  (cap_bus_foe),
      .cap_valid_out(cap_valid_foe)
  );

  ldb_capture_tap #(
      .LANES   (LANES),
      .SAMPLE_W(SYM_W),
      .ENTRIES (SYMS)
  ) u_cap_tap_cpr (
      .clk          (clk),
      .cap_x        (cpr_x_out),
      .cap_y        (cpr_y_out),
      .cap_valid    (cpr_valid_out),
      .cap_en       (cap_tap_en[CAP_EN_W*CAP_B_CPR+:CAP_EN_W]),
      .cap_bus_in   (cap_bus_foe),
      .cap_valid_in (cap_valid_foe),
      .cap_bus_out  (cap_bus_cpr),
      .cap_valid_out(cap_valid_cpr)
  );

  ldb_capture_llr #(
      .LANES(LANES)
  ) u_cap_tap_llr (
      .clk           (clk),
      .rst_n         (rst_sync_n[RST_CAPTURE]),
      .cap_llr       (dmp_llr_out),
      .cap_llr_format(dmp_format_out),
      .cap_valid     (dmp_valid_out),
      .cap_en        (cap_tap_en[CAP_EN_W*CAP_B_LLR+:CAP_EN_W]),
      .cap_bus_in    (cap_bus_cpr),
      .cap_valid_in  (cap_valid_cpr),
      .cap_bus_out   (cap_bus_llr),
      .cap_valid_out (cap_valid_llr)
  );

  // capture buffer
  ldb_capture #(
      .LANES(LANES)
  ) u_capture (
      .clk              (clk),
      .rst_n            (rst_sync_n[RST_CAPTURE]),
      .cap_start        (cap_start),
      .cfg_cap_ctrl_tap (cfg_cap_ctrl_tap),
      .cfg_cap_ctrl_pol (cfg_cap_ctrl_pol),
      .cfg_cap_ctrl_trig(cfg_cap_ctrl_trig),
      .cap_addr_wr      (cap_addr_wr),
      .cfg_cap_addr_word(cfg_cap_addr_word),
      .cfg_cap_addr_lane(cfg_cap_addr_lane),
      .st_los           (st_los),
      .ev_lock_lost     (ev_lock_lost),
      .inc_cma_restart  (inc_cma_restart),
      .inc_slip_x       (inc_slip_x),
      .inc_slip_y       (inc_slip_y),
      .cap_bus          (cap_bus_llr),
      .cap_bus_valid    (cap_valid_llr),
      .cap_tap_en       (cap_tap_en),
      .st_cap_busy      (st_cap_busy),
      .st_cap_done      (st_cap_done),
      .st_cap_data      (st_cap_data),
      .st_cap_ready     (st_cap_ready),
      .ev_cap_done      (ev_cap_done)
  );

endmodule

`default_nettype wire
