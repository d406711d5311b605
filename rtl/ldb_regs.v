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
    output wire [            1:0] cfg_mimo_tap_sel_filter,
    output wire [            3:0] cfg_mimo_tap_sel_tap,
    output wire [           31:0] cfg_mimo_tap_data,
    output wire                   mimo_tap_wr,
    output wire [            3:0] cfg_foe_ctrl_log2_avg,
    output wire [            3:0] cfg_foe_ctrl_gain_shift,
    output wire                   cfg_foe_ctrl_acq,
    output wire [           23:0] cfg_foe_freq,
    output wire                   foe_freq_wr,
    output wire [           15:0] cfg_cpr_slip,
    output wire [            4:0] cfg_pmon_ctrl_log2_symbols,
    output wire [           15:0] cfg_pmon_snr_min,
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
    output wire [            2:0] cfg_cap_ctrl_trig,
    output wire                   cap_start,
    output wire [            5:0] cfg_cap_addr_word,
    output wire [           15:0] cfg_cap_addr_lane,
    input  wire                   seq_llr_en,
    input  wire                   seq_tr_en,
    input  wire                   seq_foe_en,
    input  wire                   seq_cpr_en,
    input  wire [            1:0] seq_mimo_mode,
    input  wire [           15:0] seq_scan_est,
    input  wire [            3:0] st_seq_state,
    input  wire                   st_locked,
    input  wire                   st_los,
    input  wire                   st_cd_bank_sel,
    input  wire                   st_cap_busy,
    input  wire                   st_cap_done,
    input  wire [           23:0] st_cap_data,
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
    input  wire                   ev_lock_lost,
    input  wire                   ev_locked,
    input  wire                   ev_cap_done
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RST_CD_EDGE_VALUE = 2 * LANES;
  localparam [10:0] RST_CD_EDGE = RST_CD_EDGE_VALUE[10:0];
  localparam integer SECTIONS = 6;
  localparam integer SKEW_COEFS = 32;
  localparam integer SKEW_COEF_W = 12;
  localparam integer COEF_W = 20;
  localparam integer COUNTERS = 10;
  localparam integer LANES_VALUE = LANES;
  localparam [8:0] LANES_FIELD = LANES_VALUE[8:0];
  localparam [2:0] LAST_SECTION = 3'd5;
  localparam [3:0] LAST_SEC_TAP = 4'd12;

  // apb access
  wire [13:0] word = paddr[15:2];
  wire access = psel && penable && rst_n;
  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire any_strobe = |pstrb;

  reg mapped;
  reg read_only;
  reg shadow;
  reg [31:0] read_value;
  wire error;
  wire write_ok = access && pwrite && !error;
  wire read_ok = access && !pwrite && !error;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    merge = (old_value & ~mask) | (new_value & mask);
  endfunction

  // region decode
  wire [2:0] sec_index = paddr[9:7];
  wire [4:0] sec_word = paddr[6:2];
  wire sec_region = (paddr[15:10] == ADDR_SEC_BASE[15:10]) && (sec_index <= LAST_SECTION);
  wire sec_coef_hit = sec_region && sec_word[4] && (sec_word[3:0] <= LAST_SEC_TAP);
  wire sec_reg_hit = sec_region && (sec_word[4:2] == 3'd0);
  wire [6:0] sec_coef_index = 7'd13 * sec_index + {3'd0, sec_word[3:0]};
  wire skew_coef_hit = (paddr[15:7] == ADDR_ING_SKEW_COEF[15:7]);
  wire [4:0] skew_coef_index = paddr[6:2];
  wire power_hit = (paddr[15:4] == ADDR_ING_POWER[15:4]);
  wire dc_hit = (paddr[15:4] == ADDR_ING_DC[15:4]);
  wire [1:0] lane = paddr[3:2];

  wire hit_commit = (word == ADDR_COMMIT[15:2]);
  wire hit_format = (word == ADDR_FORMAT[15:2]);
  wire hit_cap_data = (word == ADDR_CAP_DATA[15:2]);

  // storage, control and status
  reg ctrl_auto;
  reg ctrl_llr_en;
  reg ctrl_tr_en;
  reg ctrl_foe_en;
  reg ctrl_cpr_en;
  reg [1:0] ctrl_mimo_mode;
  reg [IRQ_BITS-1:0] irq_enable;
  reg [15:0] stall_clocks;

  // storage, ingress
  reg ing_dc_en;
  reg ing_iq_en;
  reg ing_iq_adapt;
  reg [3:0] ing_dc_shift;
  reg [3:0] ing_iq_shift;
  reg [7:0] ing_clip_freeze;
  reg [3:0] ing_pwr_win;
  reg [15:0] ing_los_thresh;
  reg [15:0] ing_los_words;
  reg [23:0] ing_iq_host_x;
  reg [23:0] ing_iq_host_y;
  reg [11:0] ing_skew_int;

  // storage, bulk cd, timing and scan
  reg [15:0] cd_disp;
  reg [4:0] cd_trim;
  reg [10:0] cd_edge;
  reg [4:0] tr_kp_shift;
  reg [4:0] tr_ki_shift;
  reg [3:0] scan_log2_blocks;
  reg [15:0] scan_coarse;
  reg [15:0] scan_fine;
  reg [15:0] scan_est;

  // storage, mimo to capture
  reg [3:0] mimo_mu_shift;
  reg mimo_init_spike;
  reg [3:0] mimo_taps;
  reg [19:0] mimo_cma_r2;
  reg [15:0] mimo_sing;
  reg [1:0] mimo_tap_filter;
  reg [3:0] mimo_tap_index;
  reg [3:0] foe_log2_avg;
  reg [3:0] foe_gain_shift;
  reg foe_acq;
  reg [2:0] cpr_win;
  reg [15:0] cpr_slip;
  reg [1:0] format;
  reg [11:0] llr_scale;
  reg [4:0] pmon_log2_symbols;
  reg [15:0] pmon_snr_min;
  reg [15:0] seq_to_signal;
  reg [15:0] seq_to_scan;
  reg [15:0] seq_to_timing;
  reg [15:0] seq_to_cma;
  reg [15:0] seq_to_freq;
  reg [15:0] seq_to_radius;
  reg [15:0] seq_to_dd;
  reg [15:0] seq_slip_max;
  reg [15:0] seq_tr_err_max;
  reg [3:0] cap_tap;
  reg cap_pol;
  reg [2:0] cap_trig;
  reg [5:0] cap_word;
  reg [15:0] cap_lane;

  // commit block
  wire commit_busy;
  wire stall;
  wire commit_done;
  wire [1:0] format_active;
  wire format_changing;
  wire [15:0] cd_active;
  wire [15:0] cd_secsum;

  // effective sequencer fields
  wire eff_llr_en = (ctrl_auto ? seq_llr_en : ctrl_llr_en) && !format_changing;
  wire eff_tr_en = ctrl_auto ? seq_tr_en : ctrl_tr_en;
  wire eff_foe_en = ctrl_auto ? seq_foe_en : ctrl_foe_en;
  wire eff_cpr_en = ctrl_auto ? seq_cpr_en : ctrl_cpr_en;
  wire [1:0] eff_mimo_mode = ctrl_auto ? seq_mimo_mode : ctrl_mimo_mode;
  wire [15:0] eff_scan_est = ctrl_auto ? seq_scan_est : scan_est;

  // register images
  wire [31:0] image_ctrl = {
    25'd0, ctrl_mimo_mode, ctrl_cpr_en, ctrl_foe_en, ctrl_tr_en, ctrl_llr_en, ctrl_auto
  };
  wire [31:0] image_ctrl_eff = {
    25'd0, eff_mimo_mode, eff_cpr_en, eff_foe_en, eff_tr_en, eff_llr_en, 1'b0
  };
  wire [31:0] image_status = {
    18'd0,
    st_cap_done,
    st_cap_busy,
    st_seq_state,
    2'd0,
    stall,
    st_locked,
    st_los,
    st_cd_bank_sel,
    cdc_busy,
    commit_busy
  };
  wire [31:0] image_ing_ctrl = {
    8'd0,
    ing_clip_freeze,
    4'd0,
    ing_iq_shift,
    ing_dc_shift,
    1'b0,
    ing_iq_adapt,
    ing_iq_en,
    ing_dc_en
  };
  wire [31:0] image_ing_skew_int = {
    17'd0,
    ing_skew_int[11:9],
    1'b0,
    ing_skew_int[8:6],
    1'b0,
    ing_skew_int[5:3],
    1'b0,
    ing_skew_int[2:0]
  };
  wire [31:0] image_tr_gain = {19'd0, tr_ki_shift, 3'd0, tr_kp_shift};
  wire [31:0] image_scan_ctrl = {20'd0, scan_log2_blocks, 8'd0};
  wire [31:0] image_mimo_ctrl = {22'd0, mimo_init_spike, 1'b0, 4'd0, mimo_mu_shift};
  wire [31:0] image_mimo_tap_sel = {20'd0, mimo_tap_index, 6'd0, mimo_tap_filter};
  wire [31:0] image_foe_ctrl = {15'd0, foe_acq, 4'd0, foe_gain_shift, 4'd0, foe_log2_avg};
  wire [31:0] image_cap_ctrl = {21'd0, cap_trig, 2'd0, cap_pol, cap_tap, 1'b0};
  wire [31:0] image_cap_addr = {8'd0, cap_lane, 2'd0, cap_word};

  // sections
  wire [5:0] sec_bypass;
  wire [5:0] sec_taylor2;
  wire [5:0] sec_smooth_en;
  wire [29:0] sec_taps;
  wire [95:0] sec_disp;
  wire [95:0] sec_gamma;
  wire [179:0] sec_smooth;
  wire [SECTIONS*SEC_COEF_TAPS*COEF_W-1:0] sec_coef;
  wire [SKEW_COEFS*SKEW_COEF_W-1:0] skew_coef;

  // read copies padded to the index range, so no select runs past the end
  wire [7:0] read_bypass = {2'd0, sec_bypass};
  wire [7:0] read_taylor2 = {2'd0, sec_taylor2};
  wire [7:0] read_smooth_en = {2'd0, sec_smooth_en};
  wire [39:0] read_taps = {10'd0, sec_taps};
  wire [127:0] read_disp = {32'd0, sec_disp};
  wire [127:0] read_gamma = {32'd0, sec_gamma};
  wire [239:0] read_smooth = {60'd0, sec_smooth};
  wire [128*COEF_W-1:0] read_coef = {{(128 - SECTIONS * SEC_COEF_TAPS) * COEF_W{1'b0}}, sec_coef};

  wire shadow_write = write_ok && !commit_busy;
  wire [31:0] image_sec_ctrl = {
    19'd0,
    read_taps[5*sec_index+:5],
    5'd0,
    read_smooth_en[sec_index],
    read_taylor2[sec_index],
    read_bypass[sec_index]
  };
  wire [31:0] image_sec_coef = {
    6'd0, read_coef[COEF_W*sec_coef_index+10+:10], 6'd0, read_coef[COEF_W*sec_coef_index+:10]
  };
  wire [31:0] merged = merge(read_value, pwdata, byte_mask);

  ldb_regs_sections u_sections (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .sec_taylor2    (sec_taylor2),
      .sec_smooth_en  (sec_smooth_en),
      .sec_taps       (sec_taps),
      .sec_disp       (sec_disp),
      .sec_gamma      (sec_gamma),
      .sec_smooth     (sec_smooth),
      .sec_coef       (sec_coef),
      .skew_coef      (skew_coef)
  );

  // counters
  wire counter_hit = (word >= ADDR_CNT_CLIP_XI[15:2]) && (word <= ADDR_CNT_SLIP_Y[15:2]);
  wire [3:0] counter_index = word[3:0];
  wire [COUNTERS*32-1:0] counter_values;
  wire [IRQ_BITS-1:0] irq_status;
  wire [16*32-1:0] read_counters = {{(16 - COUNTERS) * 32{1'b0}}, counter_values};
  wire [31:0] counter_value = read_counters[32*counter_index+:32];
  wire counter_write = write_ok && any_strobe && counter_hit;


  // read decode
  always @(*) begin
    mapped = 1'b1;
    read_only = 1'b0;
    shadow = 1'b0;
    read_value = 32'd0;

    case (word)
      ADDR_ID[15:2]: begin
        read_value = RST_ID;
        read_only  = 1'b1;
      end
      ADDR_PARAMS[15:2]: begin
        read_value = {RST_VERSION, 7'd0, LANES_FIELD};
        read_only  = 1'b1;
      end
      ADDR_CTRL[15:2]: read_value = image_ctrl;
      ADDR_COMMIT[15:2]: read_value = 32'd0;
      ADDR_STATUS[15:2]: begin
        read_value = image_status;
        read_only  = 1'b1;
      end
      ADDR_IRQ_STATUS[15:2]: read_value = {23'd0, irq_status};
      ADDR_IRQ_ENABLE[15:2]: read_value = {23'd0, irq_enable};
      ADDR_STALL_CLOCKS[15:2]: read_value = {16'd0, stall_clocks};
      ADDR_CTRL_EFF[15:2]: begin
        read_value = image_ctrl_eff;
        read_only  = 1'b1;
      end

      ADDR_ING_CTRL[15:2]: read_value = image_ing_ctrl;
      ADDR_ING_PWR_WIN[15:2]: read_value = {28'd0, ing_pwr_win};
      ADDR_ING_LOS[15:2]: read_value = {ing_los_words, ing_los_thresh};
      ADDR_ING_IQ_HOST_X[15:2]: read_value = {4'd0, cfg_ing_iq_host_x};
      ADDR_ING_IQ_HOST_Y[15:2]: read_value = {4'd0, cfg_ing_iq_host_y};
      ADDR_ING_IQ_X[15:2]: begin
        read_value = {4'd0, st_ing_iq_x[27:16], 4'd0, st_ing_iq_x[11:0]};
        read_only  = 1'b1;
      end
      ADDR_ING_IQ_Y[15:2]: begin
        read_value = {4'd0, st_ing_iq_y[27:16], 4'd0, st_ing_iq_y[11:0]};
        read_only  = 1'b1;
      end
      ADDR_ING_SKEW_INT[15:2]: begin
        read_value = image_ing_skew_int;
        shadow = 1'b1;
      end

      ADDR_CD_DISP[15:2]: begin
        read_value = {16'd0, cd_disp};
        shadow = 1'b1;
      end
      ADDR_CD_TRIM[15:2]: begin
        read_value = {27'd0, cd_trim};
        shadow = 1'b1;
      end
      ADDR_CD_EDGE[15:2]: begin
        read_value = {21'd0, cd_edge};
        shadow = 1'b1;
      end
      ADDR_CD_ACTIVE[15:2]: begin
        read_value = {16'd0, cd_active};
        read_only  = 1'b1;
      end
      ADDR_CD_SECSUM[15:2]: begin
        read_value = {16'd0, cd_secsum};
        read_only  = 1'b1;
      end
      ADDR_TR_GAIN[15:2]:   read_value = image_tr_gain;
      ADDR_TR_PHASE[15:2]:  read_value = {16'd0, st_tr_phase};
      ADDR_TR_ERR[15:2]: begin
        read_value = {16'd0, st_tr_err};
        read_only  = 1'b1;
      end
      ADDR_SCAN_CTRL[15:2]: read_value = image_scan_ctrl;
      ADDR_SCAN_STEP[15:2]: read_value = {scan_fine, scan_coarse};
      ADDR_SCAN_EST[15:2]:  read_value = {16'd0, scan_est};
      ADDR_SCAN_COST[15:2]: begin
        read_value = st_scan_cost;
        read_only  = 1'b1;
      end

      ADDR_MIMO_CTRL[15:2]: read_value = image_mimo_ctrl;
      ADDR_MIMO_TAPS[15:2]: begin
        read_value = {28'd0, mimo_taps};
        shadow = 1'b1;
      end
      ADDR_MIMO_CMA_R2[15:2]: read_value = {12'd0, mimo_cma_r2};
      ADDR_MIMO_SING[15:2]: read_value = {16'd0, mimo_sing};
      ADDR_MIMO_TAP_SEL[15:2]: read_value = image_mimo_tap_sel;
      ADDR_MIMO_TAP_DATA[15:2]: read_value = st_mimo_tap;

      ADDR_FOE_CTRL[15:2]: read_value = image_foe_ctrl;
      ADDR_FOE_FREQ[15:2]: read_value = {8'd0, st_foe_freq};
      ADDR_FOE_EST[15:2]: begin
        read_value = {8'd0, st_foe_est};
        read_only  = 1'b1;
      end
      ADDR_CPR_WIN[15:2]: begin
        read_value = {29'd0, cpr_win};
        shadow = 1'b1;
      end
      ADDR_CPR_SLIP[15:2]: read_value = {16'd0, cpr_slip};
      ADDR_CPR_PHASE_X[15:2]: begin
        read_value = {16'd0, st_cpr_phase_x};
        read_only  = 1'b1;
      end
      ADDR_CPR_PHASE_Y[15:2]: begin
        read_value = {16'd0, st_cpr_phase_y};
        read_only  = 1'b1;
      end

      ADDR_FORMAT[15:2]: begin
        read_value = {30'd0, format};
        shadow = 1'b1;
      end
      ADDR_LLR_SCALE[15:2]: begin
        read_value = {20'd0, llr_scale};
        shadow = 1'b1;
      end

      ADDR_PMON_CTRL[15:2]: read_value = {27'd0, pmon_log2_symbols};
      ADDR_PMON_SIG_X[15:2]: begin
        read_value = st_pmon_sig_x;
        read_only  = 1'b1;
      end
      ADDR_PMON_ERR_X[15:2]: begin
        read_value = st_pmon_err_x;
        read_only  = 1'b1;
      end
      ADDR_PMON_SIG_Y[15:2]: begin
        read_value = st_pmon_sig_y;
        read_only  = 1'b1;
      end
      ADDR_PMON_ERR_Y[15:2]: begin
        read_value = st_pmon_err_y;
        read_only  = 1'b1;
      end
      ADDR_PMON_SNR_MIN[15:2]: read_value = {16'd0, pmon_snr_min};

      ADDR_SEQ_TO_SIGNAL[15:2]: read_value = {16'd0, seq_to_signal};
      ADDR_SEQ_TO_SCAN[15:2]: read_value = {16'd0, seq_to_scan};
      ADDR_SEQ_TO_TIMING[15:2]: read_value = {16'd0, seq_to_timing};
      ADDR_SEQ_TO_CMA[15:2]: read_value = {16'd0, seq_to_cma};
      ADDR_SEQ_TO_FREQ[15:2]: read_value = {16'd0, seq_to_freq};
      ADDR_SEQ_TO_RADIUS[15:2]: read_value = {16'd0, seq_to_radius};
      ADDR_SEQ_TO_DD[15:2]: read_value = {16'd0, seq_to_dd};
      ADDR_SEQ_SLIP_MAX[15:2]: read_value = {16'd0, seq_slip_max};
      ADDR_SEQ_TR_ERR_MAX[15:2]: read_value = {16'd0, seq_tr_err_max};

      ADDR_CAP_CTRL[15:2]: read_value = image_cap_ctrl;
      ADDR_CAP_STATUS[15:2]: begin
        read_value = {30'd0, st_cap_done, st_cap_busy};
        read_only  = 1'b1;
      end
      ADDR_CAP_ADDR[15:2]: read_value = image_cap_addr;
      ADDR_CAP_DATA[15:2]: begin
        read_value = {8'd0, st_cap_data};
        read_only  = 1'b1;
      end

      default: begin
        if (counter_hit) begin
          read_value = counter_value;
        end else if (power_hit) begin
          read_value = {12'd0, st_ing_power[20*lane+:20]};
          read_only  = 1'b1;
        end else if (dc_hit) begin
          read_value = {16'd0, st_ing_dc[16*lane+:16]};
          read_only  = 1'b1;
        end else if (skew_coef_hit) begin
          read_value = {20'd0, skew_coef[SKEW_COEF_W*skew_coef_index+:SKEW_COEF_W]};
          shadow = 1'b1;
        end else if (sec_reg_hit) begin
          shadow = 1'b1;
          case (sec_word[1:0])
            2'd0: read_value = image_sec_ctrl;
            2'd1: read_value = {16'd0, read_disp[16*sec_index+:16]};
            2'd2: read_value = {16'd0, read_gamma[16*sec_index+:16]};
            default: read_value = {2'd0, read_smooth[30*sec_index+:30]};
          endcase
        end else if (sec_coef_hit) begin
          read_value = image_sec_coef;
          shadow = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // access rules
  wire commit_request = hit_commit && pstrb[0] && pwdata[COMMIT_BIT];
  wire commit_refused = commit_busy || ((format != format_active) && eff_llr_en);
  wire format_three = hit_format && pstrb[0] && (pwdata[1:0] == 2'd3);

  assign error = !mapped || (pwrite && read_only) || (pwrite && shadow && commit_busy) ||
      (pwrite && commit_request && commit_refused) || (pwrite && format_three) ||
      (!pwrite && hit_cap_data && st_cap_busy);

  assign pready = rst_n;
  assign pslverr = access && error;
  assign prdata = read_ok ? read_value : 32'd0;

  // interrupt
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
      .rst_n          (rst_n),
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
      .ev_lock_lost   (ev_lock_lost),
      .ev_locked      (ev_locked),
      .ev_cap_done    (ev_cap_done),
      .st_los         (st_los),
      .commit_done    (commit_done),
      .counter_values (counter_values),
      .irq_status     (irq_status)
  );

  assign irq = |(irq_status & irq_enable);

  // direct register writes

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_auto         <= 1'b0;
      ctrl_llr_en       <= 1'b0;
      ctrl_tr_en        <= 1'b0;
      ctrl_foe_en       <= 1'b0;
      ctrl_cpr_en       <= 1'b0;
      ctrl_mimo_mode    <= 2'd0;
      irq_enable        <= {IRQ_BITS{1'b0}};
      stall_clocks      <= RST_STALL_CLOCKS;
      ing_dc_en         <= RST_ING_DC_EN;
      ing_iq_en         <= RST_ING_IQ_EN;
      ing_iq_adapt      <= 1'b0;
      ing_dc_shift      <= RST_ING_DC_SHIFT;
      ing_iq_shift      <= RST_ING_IQ_SHIFT;
      ing_clip_freeze   <= RST_ING_CLIP_FREEZE;
      ing_pwr_win       <= RST_ING_PWR_WIN;
      ing_los_thresh    <= RST_ING_LOS_THRESH;
      ing_los_words     <= RST_ING_LOS_WORDS;
      ing_iq_host_x     <= {12'd0, RST_ING_IQ_GAIN};
      ing_iq_host_y     <= {12'd0, RST_ING_IQ_GAIN};
      ing_skew_int      <= 12'd0;
      cd_disp           <= 16'd0;
      cd_trim           <= 5'd0;
      cd_edge           <= RST_CD_EDGE;
      tr_kp_shift       <= RST_TR_KP_SHIFT;
      tr_ki_shift       <= RST_TR_KI_SHIFT;
      scan_log2_blocks  <= RST_SCAN_LOG2_BLOCKS;
      scan_coarse       <= RST_SCAN_COARSE;
      scan_fine         <= RST_SCAN_FINE;
      scan_est          <= 16'd0;
      mimo_mu_shift     <= RST_MIMO_MU_SHIFT;
      mimo_init_spike   <= RST_MIMO_INIT_SPIKE;
      mimo_taps         <= RST_MIMO_TAPS;
      mimo_cma_r2       <= RST_MIMO_CMA_R2;
      mimo_sing         <= RST_MIMO_SING;
      mimo_tap_filter   <= 2'd0;
      mimo_tap_index    <= 4'd0;
      foe_log2_avg      <= RST_FOE_LOG2_AVG;
      foe_gain_shift    <= RST_FOE_GAIN_SHIFT;
      foe_acq           <= RST_FOE_ACQ;
      cpr_win           <= RST_CPR_WIN;
      cpr_slip          <= RST_CPR_SLIP;
      format            <= 2'd0;
      llr_scale         <= RST_LLR_SCALE;
      pmon_log2_symbols <= RST_PMON_LOG2_SYMBOLS;
      pmon_snr_min      <= RST_PMON_SNR_MIN;
      seq_to_signal     <= RST_SEQ_TO_SIGNAL;
      seq_to_scan       <= RST_SEQ_TO_SCAN;
      seq_to_timing     <= RST_SEQ_TO_TIMING;
      seq_to_cma        <= RST_SEQ_TO_CMA;
      seq_to_freq       <= RST_SEQ_TO_FREQ;
      seq_to_radius     <= RST_SEQ_TO_RADIUS;
      seq_to_dd         <= RST_SEQ_TO_DD;
      seq_slip_max      <= RST_SEQ_SLIP_MAX;
      seq_tr_err_max    <= RST_SEQ_TR_ERR_MAX;
      cap_tap           <= 4'd0;
      cap_pol           <= 1'b0;
      cap_trig          <= 3'd0;
      cap_word          <= 6'd0;
      cap_lane          <= 16'd0;
    end else begin
      if (write_ok) begin
        case (word)
          ADDR_CTRL[15:2]: begin
            ctrl_auto      <= merged[CTRL_AUTO_BIT];
            ctrl_llr_en    <= merged[CTRL_LLR_EN_BIT];
            ctrl_tr_en     <= merged[CTRL_TR_EN_BIT];
            ctrl_foe_en    <= merged[CTRL_FOE_EN_BIT];
            ctrl_cpr_en    <= merged[CTRL_CPR_EN_BIT];
            ctrl_mimo_mode <= merged[CTRL_MIMO_MODE_LSB+:2];
          end
          ADDR_IRQ_ENABLE[15:2]:   irq_enable <= merged[IRQ_BITS-1:0];
          ADDR_STALL_CLOCKS[15:2]: stall_clocks <= merged[15:0];

          ADDR_ING_CTRL[15:2]: begin
            ing_dc_en       <= merged[ING_CTRL_DC_EN_BIT];
            ing_iq_en       <= merged[ING_CTRL_IQ_EN_BIT];
            ing_iq_adapt    <= merged[ING_CTRL_IQ_ADAPT_BIT];
            ing_dc_shift    <= merged[ING_CTRL_DC_SHIFT_LSB+:4];
            ing_iq_shift    <= merged[ING_CTRL_IQ_SHIFT_LSB+:4];
            ing_clip_freeze <= merged[ING_CTRL_CLIP_FREEZE_LSB+:8];
          end
          ADDR_ING_PWR_WIN[15:2]: ing_pwr_win <= merged[3:0];
          ADDR_ING_LOS[15:2]: begin
            ing_los_thresh <= merged[15:0];
            ing_los_words  <= merged[ING_LOS_WORDS_LSB+:16];
          end
          ADDR_ING_IQ_HOST_X[15:2]: ing_iq_host_x <= {merged[27:16], merged[11:0]};
          ADDR_ING_IQ_HOST_Y[15:2]: ing_iq_host_y <= {merged[27:16], merged[11:0]};
          ADDR_ING_SKEW_INT[15:2]:
          ing_skew_int <= {merged[14:12], merged[10:8], merged[6:4], merged[2:0]};

          ADDR_CD_DISP[15:2]:   cd_disp <= merged[15:0];
          ADDR_CD_TRIM[15:2]:   cd_trim <= merged[4:0];
          ADDR_CD_EDGE[15:2]:   cd_edge <= merged[10:0];
          ADDR_TR_GAIN[15:2]: begin
            tr_kp_shift <= merged[4:0];
            tr_ki_shift <= merged[TR_GAIN_KI_SHIFT_LSB+:5];
          end
          ADDR_SCAN_CTRL[15:2]: scan_log2_blocks <= merged[SCAN_CTRL_LOG2_BLOCKS_LSB+:4];
          ADDR_SCAN_STEP[15:2]: begin
            scan_coarse <= merged[15:0];
            scan_fine   <= merged[SCAN_STEP_FINE_LSB+:16];
          end
          ADDR_SCAN_EST[15:2]:  scan_est <= merged[15:0];

          ADDR_MIMO_CTRL[15:2]: begin
            mimo_mu_shift   <= merged[3:0];
            mimo_init_spike <= merged[MIMO_CTRL_INIT_SPIKE_BIT];
          end
          ADDR_MIMO_TAPS[15:2]:   mimo_taps <= merged[3:0];
          ADDR_MIMO_CMA_R2[15:2]: mimo_cma_r2 <= merged[19:0];
          ADDR_MIMO_SING[15:2]:   mimo_sing <= merged[15:0];
          ADDR_MIMO_TAP_SEL[15:2]: begin
            mimo_tap_filter <= merged[1:0];
            mimo_tap_index  <= merged[MIMO_TAP_SEL_TAP_LSB+:4];
          end

          ADDR_FOE_CTRL[15:2]: begin
            foe_log2_avg   <= merged[3:0];
            foe_gain_shift <= merged[FOE_CTRL_GAIN_SHIFT_LSB+:4];
            foe_acq        <= merged[FOE_CTRL_ACQ_BIT];
          end
          ADDR_CPR_WIN[15:2]: cpr_win <= merged[2:0];
          ADDR_CPR_SLIP[15:2]: cpr_slip <= merged[15:0];
          ADDR_FORMAT[15:2]: format <= merged[1:0];
          ADDR_LLR_SCALE[15:2]: llr_scale <= merged[11:0];

          ADDR_PMON_CTRL[15:2]: pmon_log2_symbols <= merged[4:0];
          ADDR_PMON_SNR_MIN[15:2]: pmon_snr_min <= merged[15:0];
          ADDR_SEQ_TO_SIGNAL[15:2]: seq_to_signal <= merged[15:0];
          ADDR_SEQ_TO_SCAN[15:2]: seq_to_scan <= merged[15:0];
          ADDR_SEQ_TO_TIMING[15:2]: seq_to_timing <= merged[15:0];
          ADDR_SEQ_TO_CMA[15:2]: seq_to_cma <= merged[15:0];
          ADDR_SEQ_TO_FREQ[15:2]: seq_to_freq <= merged[15:0];
          ADDR_SEQ_TO_RADIUS[15:2]: seq_to_radius <= merged[15:0];
          ADDR_SEQ_TO_DD[15:2]: seq_to_dd <= merged[15:0];
          ADDR_SEQ_SLIP_MAX[15:2]: seq_slip_max <= merged[15:0];
          ADDR_SEQ_TR_ERR_MAX[15:2]: seq_tr_err_max <= merged[15:0];

          ADDR_CAP_CTRL[15:2]: begin
            cap_tap  <= merged[CAP_CTRL_TAP_LSB+:4];
            cap_pol  <= merged[CAP_CTRL_POL_BIT];
            cap_trig <= merged[CAP_CTRL_TRIG_LSB+:3];
          end
          ADDR_CAP_ADDR[15:2]: begin
            cap_word <= merged[5:0];
            cap_lane <= merged[CAP_ADDR_LANE_LSB+:16];
          end
          default: ;
        endcase
      end

      // a host scan result wins over a write in the same clock
      if (scan_host_done) scan_est <= scan_result;
    end
  end

  // commit
  ldb_regs_commit u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit_req     (write_ok && commit_request),
      .stall_clocks   (stall_clocks),
      .auto_mode      (ctrl_auto),
      .scan_est       (eff_scan_est),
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
      .stall          (stall),
      .cd_active      (cd_active),
      .cd_secsum      (cd_secsum),
      .format_active  (format_active),
      .format_changing(format_changing)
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
  assign cap_start = write_ok && (word == ADDR_CAP_CTRL[15:2]) && pstrb[0] &&
      pwdata[CAP_CTRL_START_BIT];

  // outputs
  assign regs_commit_busy = commit_busy;
  assign regs_stall = stall;
  assign regs_cd_active = cd_active;
  assign regs_cd_secsum = cd_secsum;
  assign regs_format_active = format_active;
  assign regs_format_done = commit_done && format_changing;

  assign sh_ing_skew_int = image_ing_skew_int[14:0];
  assign sh_ing_skew_coef = skew_coef;
  assign sh_cd_disp = cd_disp;
  assign sh_cd_trim = cd_trim;
  assign sh_cd_edge = cd_edge;
  assign sh_sec_ctrl_bypass = sec_bypass;
  assign sh_sec_ctrl_taylor2 = sec_taylor2;
  assign sh_sec_ctrl_smooth_en = sec_smooth_en;
  assign sh_sec_ctrl_taps = sec_taps;
  assign sh_sec_disp = sec_disp;
  assign sh_sec_gamma = sec_gamma;
  assign sh_sec_smooth = sec_smooth;
  assign sh_sec_coef = sec_coef;
  assign sh_mimo_taps = mimo_taps;
  assign sh_cpr_win = cpr_win;
  assign sh_format = format;
  assign sh_llr_scale = llr_scale;

  assign cfg_ctrl_auto = ctrl_auto;
  assign cfg_eff_llr_en = eff_llr_en;
  assign cfg_eff_tr_en = eff_tr_en;
  assign cfg_eff_foe_en = eff_foe_en;
  assign cfg_eff_cpr_en = eff_cpr_en;
  assign cfg_eff_mimo_mode = eff_mimo_mode;
  assign cfg_eff_scan_est = eff_scan_est;

  assign cfg_ing_ctrl_dc_en = ing_dc_en;
  assign cfg_ing_ctrl_iq_en = ing_iq_en;
  assign cfg_ing_ctrl_iq_adapt = ing_iq_adapt;
  assign cfg_ing_ctrl_dc_shift = ing_dc_shift;
  assign cfg_ing_ctrl_iq_shift = ing_iq_shift;
  assign cfg_ing_ctrl_clip_freeze = ing_clip_freeze;
  assign cfg_ing_pwr_win_log2_words = ing_pwr_win;
  assign cfg_ing_los_thresh = ing_los_thresh;
  assign cfg_ing_los_words = ing_los_words;
  assign cfg_ing_iq_host_x = {ing_iq_host_x[23:12], 4'd0, ing_iq_host_x[11:0]};
  assign cfg_ing_iq_host_y = {ing_iq_host_y[23:12], 4'd0, ing_iq_host_y[11:0]};

  assign cfg_tr_gain_kp_shift = tr_kp_shift;
  assign cfg_tr_gain_ki_shift = tr_ki_shift;
  assign cfg_scan_ctrl_log2_blocks = scan_log2_blocks;
  assign cfg_scan_step_coarse = scan_coarse;
  assign cfg_scan_step_fine = scan_fine;

  assign cfg_mimo_ctrl_mu_shift = mimo_mu_shift;
  assign cfg_mimo_ctrl_init_spike = mimo_init_spike;
  assign cfg_mimo_cma_r2 = mimo_cma_r2;
  assign cfg_mimo_sing = mimo_sing;
  assign cfg_mimo_tap_sel_filter = mimo_tap_filter;
  assign cfg_mimo_tap_sel_tap = mimo_tap_index;

  assign cfg_foe_ctrl_log2_avg = foe_log2_avg;
  assign cfg_foe_ctrl_gain_shift = foe_gain_shift;
  assign cfg_foe_ctrl_acq = foe_acq;
  assign cfg_cpr_slip = cpr_slip;
  assign cfg_pmon_ctrl_log2_symbols = pmon_log2_symbols;
  assign cfg_pmon_snr_min = pmon_snr_min;

  assign cfg_seq_to_signal = seq_to_signal;
  assign cfg_seq_to_scan = seq_to_scan;
  assign cfg_seq_to_timing = seq_to_timing;
  assign cfg_seq_to_cma = seq_to_cma;
  assign cfg_seq_to_freq = seq_to_freq;
  assign cfg_seq_to_radius = seq_to_radius;
  assign cfg_seq_to_dd = seq_to_dd;
  assign cfg_seq_slip_max = seq_slip_max;
  assign cfg_seq_tr_err_max = seq_tr_err_max;

  assign cfg_cap_ctrl_tap = cap_tap;
  assign cfg_cap_ctrl_pol = cap_pol;
  assign cfg_cap_ctrl_trig = cap_trig;
  assign cfg_cap_addr_word = cap_word;
  assign cfg_cap_addr_lane = cap_lane;

endmodule

`default_nettype wire
