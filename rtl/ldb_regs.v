`default_nettype none

module ldb_regs #(
    parameter integer LANES = 256
) (
    input  wire                   clk,
    input  wire [           14:0] rst_n,
    input  wire                   psel,
    // the byte offset, PENABLE and the protection bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   penable,
    input  wire                   pwrite,
    input  wire [           15:0] paddr,
    input  wire [           31:0] pwdata,
    input  wire [            3:0] pstrb,
    input  wire [            2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           31:0] prdata,
    output wire                   pready,
    output wire                   pslverr,
    output reg                    irq,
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
    input  wire                   cdb_bin_valid_early,
    input  wire                   cdb_bin_half_early,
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
    output reg  [           15:0] cfg_tr_phase,
    output reg                    tr_phase_wr,
    output wire [            3:0] cfg_scan_ctrl_log2_blocks,
    output reg                    scan_start,
    output wire [           15:0] cfg_scan_step_coarse,
    output wire [           15:0] cfg_scan_step_fine,
    output wire [            3:0] cfg_mimo_ctrl_mu_shift,
    output wire                   cfg_mimo_ctrl_init_spike,
    output reg                    mimo_init,
    output wire [           19:0] cfg_mimo_cma_r2,
    output wire [           15:0] cfg_mimo_sing,
    output wire [            7:0] cfg_mimo_centre_thresh,
    output wire                   cfg_mimo_centre_en,
    output wire [            1:0] cfg_mimo_tap_sel_filter,
    output wire [            3:0] cfg_mimo_tap_sel_tap,
    output reg  [           31:0] cfg_mimo_tap_data,
    output reg                    mimo_tap_wr,
    output wire [            3:0] cfg_foe_ctrl_log2_avg,
    output wire [            3:0] cfg_foe_ctrl_gain_shift,
    output reg                    cfg_foe_ctrl_acq,
    output reg                    cfg_foe_ctrl_track,
    output reg                    cfg_foe_ctrl_freeze,
    output wire [            7:0] cfg_foe_track_gain,
    output reg  [           23:0] cfg_foe_freq,
    output reg                    foe_freq_wr,
    output wire [           15:0] cfg_cpr_slip,
    output wire [            4:0] cfg_pmon_ctrl_log2_symbols,
    output wire [           15:0] cfg_pmon_snr_min,
    output reg                    pmon_ctrl_wr,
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
    output reg                    cap_start,
    output reg                    cap_addr_wr,
    output wire [            5:0] cfg_cap_addr_word,
    output wire [           15:0] cfg_cap_addr_lane,
    input  wire                   seq_llr_en,
    input  wire                   seq_tr_en,
    input  wire                   seq_foe_en,
    input  wire                   seq_foe_acq,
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

  // Reset groups, each cleared by its own leaf of the reset tree. The block holds over 3,000
  // reset registers, too many for one net, so every register group has a leaf (the sections one
  // per section and one for the skew coefficients).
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

  // Port samples. Every unit input that feeds more than one level of logic is registered here
  // first, so status reads, counters and the interrupt see their unit one clock late. adc_valid
  // goes straight to the commit state machine, which takes it through one gate.
  reg [ 3:0] st_seq_state_q;
  reg        st_locked_q;
  reg        st_los_q;
  reg        st_cd_bank_sel_q;
  reg        st_cap_busy_q;
  reg        st_cap_done_q;
  reg [23:0] st_cap_data_q;
  reg        st_cap_ready_q;
  reg [27:0] st_ing_iq_x_q;
  reg [27:0] st_ing_iq_y_q;
  reg [79:0] st_ing_power_q;
  reg [63:0] st_ing_dc_q;
  reg [15:0] st_tr_phase_q;
  reg [15:0] st_tr_err_q;
  reg [31:0] st_scan_cost_q;
  reg [31:0] st_mimo_tap_q;
  reg [23:0] st_foe_est_q;
  reg [23:0] st_foe_freq_q;
  reg [27:0] st_foe_track_sum_q;
  reg [15:0] st_cpr_phase_x_q;
  reg [15:0] st_cpr_phase_y_q;
  reg [31:0] st_pmon_sig_x_q;
  reg [31:0] st_pmon_err_x_q;
  reg [31:0] st_pmon_sig_y_q;
  reg [31:0] st_pmon_err_y_q;
  reg [15:0] scan_result_q;

  always @(posedge clk) begin
    st_seq_state_q   <= st_seq_state;
    st_locked_q      <= st_locked;
    st_los_q         <= st_los;
    st_cd_bank_sel_q <= st_cd_bank_sel;
    st_cap_busy_q    <= st_cap_busy;
    st_cap_done_q    <= st_cap_done;
    st_cap_data_q    <= st_cap_data;
    st_cap_ready_q   <= st_cap_ready;
    st_ing_iq_x_q    <= st_ing_iq_x;
    st_ing_iq_y_q    <= st_ing_iq_y;
    st_ing_power_q   <= st_ing_power;
    st_ing_dc_q      <= st_ing_dc;
    st_tr_phase_q    <= st_tr_phase;
    st_tr_err_q      <= st_tr_err;
    st_scan_cost_q   <= st_scan_cost;
    st_mimo_tap_q    <= st_mimo_tap;
    st_foe_est_q     <= st_foe_est;
    st_foe_freq_q    <= st_foe_freq;
    st_foe_track_sum_q <= st_foe_track_sum;
    st_cpr_phase_x_q <= st_cpr_phase_x;
    st_cpr_phase_y_q <= st_cpr_phase_y;
    st_pmon_sig_x_q  <= st_pmon_sig_x;
    st_pmon_err_x_q  <= st_pmon_err_x;
    st_pmon_sig_y_q  <= st_pmon_sig_y;
    st_pmon_err_y_q  <= st_pmon_err_y;
    scan_result_q    <= scan_result;
  end

  // event samples
  localparam integer CLIP_W = $clog2(LANES) + 1;

  reg [CLIP_W-1:0] inc_clip_xi_q;
  reg [CLIP_W-1:0] inc_clip_xq_q;
  reg [CLIP_W-1:0] inc_clip_yi_q;
  reg [CLIP_W-1:0] inc_clip_yq_q;
  reg [       8:0] inc_slip_x_q;
  reg [       8:0] inc_slip_y_q;
  reg              inc_overflow_q;
  reg              inc_partial_q;
  reg              inc_reacq_q;
  reg              inc_cma_restart_q;
  reg              inc_mimo_drop_q;
  reg              inc_mimo_repeat_q;
  reg              ev_lock_lost_q;
  reg              ev_locked_q;
  reg              ev_cap_done_q;

  always @(posedge clk or negedge rst_n[RST_EVENTS]) begin
    if (!rst_n[RST_EVENTS]) begin
      inc_clip_xi_q     <= {CLIP_W{1'b0}};
      inc_clip_xq_q     <= {CLIP_W{1'b0}};
      inc_clip_yi_q     <= {CLIP_W{1'b0}};
      inc_clip_yq_q     <= {CLIP_W{1'b0}};
      inc_slip_x_q      <= 9'd0;
      inc_slip_y_q      <= 9'd0;
      inc_overflow_q    <= 1'b0;
      inc_partial_q     <= 1'b0;
      inc_reacq_q       <= 1'b0;
      inc_cma_restart_q <= 1'b0;
      inc_mimo_drop_q   <= 1'b0;
      inc_mimo_repeat_q <= 1'b0;
      ev_lock_lost_q    <= 1'b0;
      ev_locked_q       <= 1'b0;
      ev_cap_done_q     <= 1'b0;
    end else begin
      inc_clip_xi_q     <= inc_clip_xi;
      inc_clip_xq_q     <= inc_clip_xq;
      inc_clip_yi_q     <= inc_clip_yi;
      inc_clip_yq_q     <= inc_clip_yq;
      inc_slip_x_q      <= inc_slip_x;
      inc_slip_y_q      <= inc_slip_y;
      inc_overflow_q    <= inc_overflow;
      inc_partial_q     <= inc_partial;
      inc_reacq_q       <= inc_reacq;
      inc_cma_restart_q <= inc_cma_restart;
      inc_mimo_drop_q   <= inc_mimo_drop;
      inc_mimo_repeat_q <= inc_mimo_repeat;
      ev_lock_lost_q    <= ev_lock_lost;
      ev_locked_q       <= ev_locked;
      ev_cap_done_q     <= ev_cap_done;
    end
  end

  // commit handshake samples
  reg pk_token_out_q;
  reg cdc_done_q;
  reg seq_bank_req_q;
  reg scan_host_done_q;
  reg cdb_bin_valid_early_q;
  reg cdb_bin_half_early_q;

  always @(posedge clk or negedge rst_n[RST_COMMIT]) begin
    if (!rst_n[RST_COMMIT]) begin
      pk_token_out_q        <= 1'b0;
      cdc_done_q            <= 1'b0;
      seq_bank_req_q        <= 1'b0;
      scan_host_done_q      <= 1'b0;
      cdb_bin_valid_early_q <= 1'b0;
      cdb_bin_half_early_q  <= 1'b0;
    end else begin
      pk_token_out_q        <= pk_token_out;
      cdc_done_q            <= cdc_done;
      seq_bank_req_q        <= seq_bank_req;
      scan_host_done_q      <= scan_host_done;
      cdb_bin_valid_early_q <= cdb_bin_valid_early;
      cdb_bin_half_early_q  <= cdb_bin_half_early;
    end
  end

  // apb access
  wire        apb_write;
  wire [13:0] word;
  wire [31:0] apb_wdata;
  wire [ 3:0] apb_strb;
  wire        access;
  wire        cap_wait;
  wire        error;
  wire [31:0] read_value;

  ldb_regs_apb u_apb (
      .clk       (clk),
      .rst_n     (rst_n[RST_ACCESS]),
      .psel      (psel),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .apb_write (apb_write),
      .apb_word  (word),
      .apb_wdata (apb_wdata),
      .apb_strb  (apb_strb),
      .apb_access(access),
      .apb_wait  (cap_wait),
      .apb_error (error),
      .apb_rdata (read_value),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr)
  );

  wire [31:0] byte_mask = {{8{apb_strb[3]}}, {8{apb_strb[2]}}, {8{apb_strb[1]}}, {8{apb_strb[0]}}};
  wire any_strobe = |apb_strb;

  wire mapped;
  wire read_only;
  wire shadow;
  wire write_ok = access && apb_write && !error;
  wire read_ok = access && !apb_write && !error;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    merge = (old_value & ~mask) | (new_value & mask);
  endfunction

  wire [31:0] merged = merge(read_value, apb_wdata, byte_mask);

  // Write stage. A write is decoded in the first access clock and lands at the edge that ends the
  // access, together with the pulse that announces it to its unit.
  reg                write_stage;
  reg                shadow_stage;
  reg                commit_stage;
  reg                counter_stage;
  reg [IRQ_BITS-1:0] irq_clear_stage;
  reg [        13:0] write_word;
  reg [        31:0] merged_stage;

  // region decode
  wire [2:0] sec_index = word[7:5];
  wire [4:0] sec_word = word[4:0];
  wire sec_region = (word[13:8] == ADDR_SEC_BASE[15:10]) && (sec_index <= LAST_SECTION);
  wire sec_coef_hit = sec_region && sec_word[4] && (sec_word[3:0] <= LAST_SEC_TAP);
  wire sec_reg_hit = sec_region && (sec_word[4:2] == 3'd0);
  wire [6:0] sec_coef_index = 7'd13 * sec_index + {3'd0, sec_word[3:0]};
  wire skew_coef_hit = (word[13:5] == ADDR_ING_SKEW_COEF[15:7]);
  wire [4:0] skew_coef_index = word[4:0];
  wire counter_hit = (word >= ADDR_CNT_CLIP_XI[15:2]) && (word <= ADDR_CNT_MIMO_REPEAT[15:2]);
  wire [3:0] counter_index = word[3:0];

  // the same decode on the write stage
  wire [2:0] write_sec_index = write_word[7:5];
  wire [4:0] write_sec_word = write_word[4:0];
  wire write_sec_region = (write_word[13:8] == ADDR_SEC_BASE[15:10]) &&
      (write_sec_index <= LAST_SECTION);
  wire write_sec_coef_hit = write_sec_region && write_sec_word[4] &&
      (write_sec_word[3:0] <= LAST_SEC_TAP);
  wire write_sec_reg_hit = write_sec_region && (write_sec_word[4:2] == 3'd0);
  wire [6:0] write_sec_coef_index = 7'd13 * write_sec_index + {3'd0, write_sec_word[3:0]};
  wire write_skew_coef_hit = (write_word[13:5] == ADDR_ING_SKEW_COEF[15:7]);

  wire hit_commit = (word == ADDR_COMMIT[15:2]);
  wire hit_format = (word == ADDR_FORMAT[15:2]);
  wire hit_cap_data = (word == ADDR_CAP_DATA[15:2]);

  // commit state
  wire commit_busy;
  wire bank_busy;
  wire gen_wait;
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

  // STATUS shows the sampled unit status, so its own bits are delayed to the same clock
  reg commit_busy_q;
  reg stall_q;
  reg gen_busy_q;

  always @(posedge clk) begin
    commit_busy_q <= commit_busy;
    stall_q       <= stall;
    gen_busy_q    <= cdc_busy || gen_wait;
  end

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
      .rst_n          (rst_n[RST_CTRL]),
      .write          (write_stage),
      .word           (word),
      .write_word     (write_word),
      .merged         (merged_stage),
      .seq_llr_en     (seq_llr_en),
      .seq_tr_en      (seq_tr_en),
      .seq_foe_en     (seq_foe_en),
      .seq_cpr_en     (seq_cpr_en),
      .seq_mimo_mode  (seq_mimo_mode),
      .format_changing(format_changing),
      .format_done    (regs_format_done),
      .commit_busy    (commit_busy_q),
      .stall          (stall_q),
      .cdc_busy       (gen_busy_q),
      .st_seq_state   (st_seq_state_q),
      .st_locked      (st_locked_q),
      .st_los         (st_los_q),
      .st_cd_bank_sel (st_cd_bank_sel_q),
      .st_cap_busy    (st_cap_busy_q),
      .st_cap_done    (st_cap_done_q),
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
      .rst_n       (rst_n[RST_INGRESS]),
      .write       (write_stage),
      .word        (word),
      .write_word  (write_word),
      .merged      (merged_stage),
      .st_ing_iq_x (st_ing_iq_x_q),
      .st_ing_iq_y (st_ing_iq_y_q),
      .st_ing_power(st_ing_power_q),
      .st_ing_dc   (st_ing_dc_q),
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
      .rst_n           (rst_n[RST_CD]),
      .write           (write_stage),
      .word            (word),
      .write_word      (write_word),
      .merged          (merged_stage),
      .ctrl_auto       (ctrl_auto),
      .seq_scan_est    (seq_scan_est),
      .scan_host_done  (scan_host_done_q),
      .scan_result     (scan_result_q),
      .cd_active       (cd_active),
      .cd_secsum       (cd_secsum),
      .st_tr_phase     (st_tr_phase_q),
      .st_tr_err       (st_tr_err_q),
      .st_scan_cost    (st_scan_cost_q),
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

  // ACQ and TRACK of FOE_CTRL are the sequencer's in automatic mode, FREEZE acts in manual mode only
  wire foe_acq_host;
  wire foe_track_host;
  wire foe_freeze_host;

  always @(posedge clk or negedge rst_n[RST_RECOVERY]) begin
    if (!rst_n[RST_RECOVERY]) begin
      cfg_foe_ctrl_acq    <= RST_FOE_ACQ;
      cfg_foe_ctrl_track  <= RST_FOE_TRACK;
      cfg_foe_ctrl_freeze <= RST_FOE_FREEZE;
    end else begin
      cfg_foe_ctrl_acq    <= ctrl_auto ? seq_foe_acq : foe_acq_host;
      cfg_foe_ctrl_track  <= ctrl_auto ? seq_foe_track : foe_track_host;
      cfg_foe_ctrl_freeze <= !ctrl_auto && foe_freeze_host;
    end
  end

  ldb_regs_recovery u_recovery (
      .clk            (clk),
      .rst_n          (rst_n[RST_RECOVERY]),
      .write          (write_stage),
      .word           (word),
      .write_word     (write_word),
      .merged         (merged_stage),
      .st_mimo_tap    (st_mimo_tap_q),
      .st_foe_est     (st_foe_est_q),
      .st_foe_freq    (st_foe_freq_q),
      .st_foe_track_sum(st_foe_track_sum_q),
      .st_cpr_phase_x (st_cpr_phase_x_q),
      .st_cpr_phase_y (st_cpr_phase_y_q),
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
      .rst_n            (rst_n[RST_MONITOR]),
      .write            (write_stage),
      .read             (read_ok),
      .word             (word),
      .write_word       (write_word),
      .merged           (merged_stage),
      .st_pmon_sig_x    (st_pmon_sig_x_q),
      .st_pmon_err_x    (st_pmon_err_x_q),
      .st_pmon_sig_y    (st_pmon_sig_y_q),
      .st_pmon_err_y    (st_pmon_err_y_q),
      .eff_scan_est     (cfg_eff_scan_est),
      .st_cap_busy      (st_cap_busy_q),
      .st_cap_done      (st_cap_done_q),
      .st_cap_data      (st_cap_data_q),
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
      .sec_rst_n      (rst_n[RST_SECTIONS+:RST_SECTION_COPIES]),
      .write          (shadow_stage),
      .merged         (merged_stage),
      .sec_index      (write_sec_index),
      .sec_field      (write_sec_word[1:0]),
      .sec_reg_hit    (write_sec_reg_hit),
      .sec_coef_hit   (write_sec_coef_hit),
      .sec_coef_index (write_sec_coef_index),
      .skew_coef_hit  (write_skew_coef_hit),
      .skew_coef_index(write_sec_word),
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
  wire commit_request = hit_commit && apb_strb[0] && apb_wdata[COMMIT_BIT];
  wire commit_refused = commit_busy || ((format != format_active) && eff_llr_en);
  wire format_three = hit_format && apb_strb[0] && (apb_wdata[1:0] == 2'd3);
  wire cap_tap_change = (word == ADDR_CAP_CTRL[15:2]) && apb_strb[0] &&
      ((apb_wdata[CAP_CTRL_TAP_LSB+:4] != cfg_cap_ctrl_tap) ||
      (apb_wdata[CAP_CTRL_POL_BIT] != cfg_cap_ctrl_pol));

  assign error = !mapped || (apb_write && read_only) || (apb_write && shadow && shadow_hold) ||
      (apb_write && commit_request && commit_refused) || (apb_write && format_three) ||
      (apb_write && cap_tap_change && st_cap_busy_q) ||
      (!apb_write && hit_cap_data && st_cap_busy_q);

  // a capture read waits for its read-out pipeline
  assign cap_wait = access && !apb_write && hit_cap_data && st_cap_done_q && !st_cap_busy_q &&
      !st_cap_ready_q;

  // counters and interrupt
  wire counter_write = write_ok && any_strobe && counter_hit;
  wire irq_status_write = write_ok && (word == ADDR_IRQ_STATUS[15:2]);
  wire [IRQ_BITS-1:0] irq_clear = irq_status_write ?
      (apb_wdata[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]) : {IRQ_BITS{1'b0}};

  always @(posedge clk or negedge rst_n[RST_ACCESS]) begin
    if (!rst_n[RST_ACCESS]) begin
      write_stage     <= 1'b0;
      shadow_stage    <= 1'b0;
      commit_stage    <= 1'b0;
      counter_stage   <= 1'b0;
      irq_clear_stage <= {IRQ_BITS{1'b0}};
    end else begin
      write_stage     <= write_ok;
      shadow_stage    <= shadow_write;
      commit_stage    <= write_ok && commit_request;
      counter_stage   <= counter_write;
      irq_clear_stage <= irq_clear;
    end
  end

  always @(posedge clk) begin
    write_word   <= word;
    merged_stage <= merged;
  end

  // clip counts widened to the counter increment
  wire [8:0] clip_xi = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_xi_q};
  wire [8:0] clip_xq = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_xq_q};
  wire [8:0] clip_yi = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_yi_q};
  wire [8:0] clip_yq = {{(8 - $clog2(LANES)) {1'b0}}, inc_clip_yq_q};

  ldb_regs_events u_events (
      .clk            (clk),
      .rst_n          (rst_n[RST_EVENTS]),
      .counter_clear  (counter_stage),
      .counter_index  (write_word[3:0]),
      .irq_clear      (irq_clear_stage),
      .inc_clip_xi    (clip_xi),
      .inc_clip_xq    (clip_xq),
      .inc_clip_yi    (clip_yi),
      .inc_clip_yq    (clip_yq),
      .inc_slip_x     (inc_slip_x_q),
      .inc_slip_y     (inc_slip_y_q),
      .inc_overflow   (inc_overflow_q),
      .inc_partial    (inc_partial_q),
      .inc_reacq      (inc_reacq_q),
      .inc_cma_restart(inc_cma_restart_q),
      .inc_mimo_drop  (inc_mimo_drop_q),
      .inc_mimo_repeat(inc_mimo_repeat_q),
      .ev_lock_lost   (ev_lock_lost_q),
      .ev_locked      (ev_locked_q),
      .ev_cap_done    (ev_cap_done_q),
      .st_los         (st_los_q),
      .commit_done    (commit_done),
      .bulk_sat       (bulk_sat),
      .counter_values (counter_values),
      .irq_status     (irq_status)
  );

  always @(posedge clk or negedge rst_n[RST_EVENTS]) begin
    if (!rst_n[RST_EVENTS]) irq <= 1'b0;
    else irq <= |(irq_status & irq_enable);
  end

  // commit
  ldb_regs_commit #(
      .LANES(LANES)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n[RST_COMMIT]),
      .commit_req     (commit_stage),
      .commit_coming  (write_ok && commit_request),
      .stall_clocks   (stall_clocks),
      .auto_mode      (ctrl_auto),
      .scan_est       (cfg_eff_scan_est),
      .sh_cd_disp     (cd_disp),
      .sh_sec_bypass  (sec_bypass),
      .sh_sec_disp    (sec_disp),
      .sh_format      (format),
      .adc_valid      (adc_valid),
      .pk_token_out   (pk_token_out_q),
      .cdc_done       (cdc_done_q),
      .bank_req       (seq_bank_req_q),
      .bin_valid_early(cdb_bin_valid_early_q),
      .bin_half_early (cdb_bin_half_early_q),
      .ing_token_in   (ing_token_in),
      .commit_now     (commit_now),
      .commit_done    (commit_done),
      .bank_done      (regs_bank_done),
      .bank_swap      (regs_bank_swap),
      .cdc_start      (cdc_start),
      .cdc_disp       (cdc_disp),
      .busy           (commit_busy),
      .bank_busy      (bank_busy),
      .gen_wait       (gen_wait),
      .stall          (stall),
      .format_done    (regs_format_done),
      .cd_active      (cd_active),
      .cd_secsum      (cd_secsum),
      .format_active  (format_active),
      .format_changing(format_changing),
      .bulk_sat       (bulk_sat)
  );

  // write pulses, registered with their merged values
  always @(posedge clk or negedge rst_n[RST_ACCESS]) begin
    if (!rst_n[RST_ACCESS]) begin
      tr_phase_wr  <= 1'b0;
      foe_freq_wr  <= 1'b0;
      mimo_tap_wr  <= 1'b0;
      mimo_init    <= 1'b0;
      scan_start   <= 1'b0;
      pmon_ctrl_wr <= 1'b0;
      cap_start    <= 1'b0;
      cap_addr_wr  <= 1'b0;
    end else begin
      tr_phase_wr  <= write_ok && (word == ADDR_TR_PHASE[15:2]) && (|apb_strb[1:0]);
      foe_freq_wr  <= write_ok && (word == ADDR_FOE_FREQ[15:2]) && (|apb_strb[2:0]);
      mimo_tap_wr  <= write_ok && (word == ADDR_MIMO_TAP_DATA[15:2]) && any_strobe;
      mimo_init    <= write_ok && (word == ADDR_MIMO_CTRL[15:2]) && apb_strb[1] &&
          apb_wdata[MIMO_CTRL_INIT_BIT];
      scan_start   <= write_ok && (word == ADDR_SCAN_CTRL[15:2]) && apb_strb[0] &&
          apb_wdata[SCAN_CTRL_START_BIT];
      pmon_ctrl_wr <= write_ok && (word == ADDR_PMON_CTRL[15:2]) && apb_strb[0];
      cap_start    <= write_ok && (word == ADDR_CAP_CTRL[15:2]) && apb_strb[0] &&
          apb_wdata[CAP_CTRL_START_BIT];
      cap_addr_wr  <= write_ok && (word == ADDR_CAP_ADDR[15:2]);
    end
  end

  always @(posedge clk) begin
    cfg_tr_phase      <= (st_tr_phase_q & ~byte_mask[15:0]) | (apb_wdata[15:0] & byte_mask[15:0]);
    cfg_foe_freq      <= (st_foe_freq_q & ~byte_mask[23:0]) | (apb_wdata[23:0] & byte_mask[23:0]);
    cfg_mimo_tap_data <= merge(st_mimo_tap_q, apb_wdata, byte_mask);
  end

  // outputs
  assign regs_commit_busy = commit_busy;
  assign regs_bank_busy = bank_busy;
  assign regs_stall = stall;
  assign regs_cd_active = cd_active;
  assign regs_cd_secsum = cd_secsum;
  assign regs_format_active = format_active;
  assign sh_cd_disp = cd_disp;
  assign sh_sec_ctrl_bypass = sec_bypass;
  assign sh_sec_disp = sec_disp;
  assign sh_format = format;
  assign cfg_ctrl_auto = ctrl_auto;
  assign cfg_eff_llr_en = eff_llr_en;

endmodule

`default_nettype wire
