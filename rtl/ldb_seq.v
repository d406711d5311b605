`default_nettype none

module ldb_seq #(
    parameter integer LANES = 256
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   cfg_ctrl_auto,
    input  wire                   adc_valid,
    input  wire                   st_los,
    input  wire                   regs_stall,
    input  wire [           79:0] st_ing_power,
    input  wire [           15:0] cfg_ing_los_thresh,
    input  wire [$clog2(LANES):0] inc_clip_xi,
    input  wire [$clog2(LANES):0] inc_clip_xq,
    input  wire [$clog2(LANES):0] inc_clip_yi,
    input  wire [$clog2(LANES):0] inc_clip_yq,
    input  wire [            7:0] cfg_ing_ctrl_clip_freeze,
    input  wire                   scan_bin_valid,
    input  wire                   scan_bin_half,
    input  wire [           15:0] st_tr_err,
    input  wire [            8:0] inc_slip_x,
    input  wire [            8:0] inc_slip_y,
    input  wire                   inc_cma_restart,
    input  wire                   pmon_snr_low,
    input  wire [            3:0] cfg_foe_ctrl_log2_avg,
    input  wire [            1:0] regs_format_active,
    input  wire                   regs_format_done,
    input  wire [           15:0] cfg_seq_to_signal,
    input  wire [           15:0] cfg_seq_to_scan,
    input  wire [           15:0] cfg_seq_to_timing,
    input  wire [           15:0] cfg_seq_to_cma,
    input  wire [           15:0] cfg_seq_to_freq,
    input  wire [           15:0] cfg_seq_to_radius,
    input  wire [           15:0] cfg_seq_to_dd,
    input  wire [           15:0] cfg_seq_slip_max,
    input  wire [           15:0] cfg_seq_tr_err_max,
    input  wire                   host_scan_start,
    input  wire                   scan_done,
    input  wire [           15:0] scan_est,
    output reg                    scan_start,
    output reg                    scan_abort,
    output reg                    scan_host_done,
    output reg                    seq_bank_req,
    input  wire                   regs_bank_done,
    output reg                    seq_llr_en,
    output reg                    seq_tr_en,
    output reg                    seq_foe_en,
    output reg                    seq_foe_acq,
    output reg                    seq_cpr_en,
    output reg                    seq_foe_track,
    output reg  [            1:0] seq_mimo_mode,
    output reg                    seq_mimo_init,
    output reg  [           15:0] seq_scan_est,
    output wire [            3:0] st_seq_state,
    output reg                    st_locked,
    output reg                    inc_reacq,
    output reg                    ev_lock_lost,
    output reg                    ev_locked
);

  `include "ldb_params.vh"

  localparam integer LOG2_L = $clog2(LANES);
  localparam integer CLIP_SUM_W = 12;
  localparam integer CLIP_DELAY = LOG2_L + 1;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SIGNAL = 4'd1;
  localparam [3:0] ST_SCAN = 4'd2;
  localparam [3:0] ST_TIMING = 4'd3;
  localparam [3:0] ST_CMA = 4'd4;
  localparam [3:0] ST_FREQ = 4'd5;
  localparam [3:0] ST_RADIUS = 4'd6;
  localparam [3:0] ST_DD = 4'd7;
  localparam [3:0] ST_LOCKED = 4'd8;

  localparam [7:0] SIGNAL_WORDS = 8'd128;
  localparam [6:0] TIMING_BLOCKS = 7'd64;
  localparam [19:0] CMA_WORDS = 20'd4096;
  localparam [19:0] RADIUS_WORDS = 20'd2048;
  localparam [19:0] DD_WORDS = 20'd2048;
  localparam [4:0] CLIP_RUN = 5'd16;
  localparam [4:0] TR_RUN = 5'd16;
  localparam integer SLIP_SUM_W = 17;

  reg [3:0] state;
  reg [15:0] state_words;
  reg [19:0] dwell;
  reg [7:0] signal_count;
  reg [6:0] timing_count;
  reg [20:0] timing_sum;
  reg [4:0] clip_run;
  reg [4:0] tr_run;
  reg [15:0] slip_window;
  reg [SLIP_SUM_W-1:0] slip_sum;
  reg scan_waiting;
  reg scan_host;
  reg seq_start;
  reg [CLIP_DELAY-1:0] clip_word;

  // port samples
  reg cfg_ctrl_auto_q;
  reg adc_valid_q;
  reg st_los_q;
  reg regs_stall_q;
  reg [79:0] st_ing_power_q;
  reg [15:0] cfg_ing_los_thresh_q;
  reg [LOG2_L:0] inc_clip_xi_q;
  reg [LOG2_L:0] inc_clip_xq_q;
  reg [LOG2_L:0] inc_clip_yi_q;
  reg [LOG2_L:0] inc_clip_yq_q;
  reg [7:0] cfg_ing_ctrl_clip_freeze_q;
  reg scan_bin_valid_q;
  reg scan_bin_half_q;
  reg [15:0] st_tr_err_q;
  reg [8:0] inc_slip_x_q;
  reg [8:0] inc_slip_y_q;
  reg inc_cma_restart_q;
  reg pmon_snr_low_q;
  reg [3:0] cfg_foe_ctrl_log2_avg_q;
  reg [1:0] regs_format_active_q;
  reg regs_format_done_q;
  reg [15:0] cfg_seq_to_signal_q;
  reg [15:0] cfg_seq_to_scan_q;
  reg [15:0] cfg_seq_to_timing_q;
  reg [15:0] cfg_seq_to_cma_q;
  reg [15:0] cfg_seq_to_freq_q;
  reg [15:0] cfg_seq_to_radius_q;
  reg [15:0] cfg_seq_to_dd_q;
  reg [15:0] cfg_seq_slip_max_q;
  reg [15:0] cfg_seq_tr_err_max_q;
  reg host_scan_start_q;
  reg scan_done_q;
  reg [15:0] scan_est_q;
  reg regs_bank_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ctrl_auto_q            <= 1'b0;
      adc_valid_q                <= 1'b0;
      st_los_q                   <= 1'b0;
      regs_stall_q               <= 1'b0;
      st_ing_power_q             <= 80'd0;
      cfg_ing_los_thresh_q       <= 16'd0;
      inc_clip_xi_q              <= {(LOG2_L + 1){1'b0}};
      inc_clip_xq_q              <= {(LOG2_L + 1){1'b0}};
      inc_clip_yi_q              <= {(LOG2_L + 1){1'b0}};
      inc_clip_yq_q              <= {(LOG2_L + 1){1'b0}};
      cfg_ing_ctrl_clip_freeze_q <= 8'd0;
      scan_bin_valid_q           <= 1'b0;
      scan_bin_half_q            <= 1'b0;
      st_tr_err_q                <= 16'd0;
      inc_slip_x_q               <= 9'd0;
      inc_slip_y_q               <= 9'd0;
      inc_cma_restart_q          <= 1'b0;
      pmon_snr_low_q             <= 1'b0;
      cfg_foe_ctrl_log2_avg_q    <= 4'd0;
      regs_format_active_q       <= 2'd0;
      regs_format_done_q         <= 1'b0;
      cfg_seq_to_signal_q        <= 16'd0;
      cfg_seq_to_scan_q          <= 16'd0;
      cfg_seq_to_timing_q        <= 16'd0;
      cfg_seq_to_cma_q           <= 16'd0;
      cfg_seq_to_freq_q          <= 16'd0;
      cfg_seq_to_radius_q        <= 16'd0;
      cfg_seq_to_dd_q            <= 16'd0;
      cfg_seq_slip_max_q         <= 16'd0;
      cfg_seq_tr_err_max_q       <= 16'd0;
      host_scan_start_q          <= 1'b0;
      scan_done_q                <= 1'b0;
      scan_est_q                 <= 16'd0;
      regs_bank_done_q           <= 1'b0;
    end else begin
      cfg_ctrl_auto_q            <= cfg_ctrl_auto;
      adc_valid_q                <= adc_valid;
      st_los_q                   <= st_los;
      regs_stall_q               <= regs_stall;
      st_ing_power_q             <= st_ing_power;
      cfg_ing_los_thresh_q       <= cfg_ing_los_thresh;
      inc_clip_xi_q              <= inc_clip_xi;
      inc_clip_xq_q              <= inc_clip_xq;
      inc_clip_yi_q              <= inc_clip_yi;
      inc_clip_yq_q              <= inc_clip_yq;
      cfg_ing_ctrl_clip_freeze_q <= cfg_ing_ctrl_clip_freeze;
      scan_bin_valid_q           <= scan_bin_valid;
      scan_bin_half_q            <= scan_bin_half;
      st_tr_err_q                <= st_tr_err;
      inc_slip_x_q               <= inc_slip_x;
      inc_slip_y_q               <= inc_slip_y;
      inc_cma_restart_q          <= inc_cma_restart;
      pmon_snr_low_q             <= pmon_snr_low;
      cfg_foe_ctrl_log2_avg_q    <= cfg_foe_ctrl_log2_avg;
      regs_format_active_q       <= regs_format_active;
      regs_format_done_q         <= regs_format_done;
      cfg_seq_to_signal_q        <= cfg_seq_to_signal;
      cfg_seq_to_scan_q          <= cfg_seq_to_scan;
      cfg_seq_to_timing_q        <= cfg_seq_to_timing;
      cfg_seq_to_cma_q           <= cfg_seq_to_cma;
      cfg_seq_to_freq_q          <= cfg_seq_to_freq;
      cfg_seq_to_radius_q        <= cfg_seq_to_radius;
      cfg_seq_to_dd_q            <= cfg_seq_to_dd;
      cfg_seq_slip_max_q         <= cfg_seq_slip_max;
      cfg_seq_tr_err_max_q       <= cfg_seq_tr_err_max;
      host_scan_start_q          <= host_scan_start;
      scan_done_q                <= scan_done;
      scan_est_q                 <= scan_est;
      regs_bank_done_q           <= regs_bank_done;
    end
  end

  // signal presence
  wire [15:0] los_thresh = cfg_ing_los_thresh_q;
  wire lane_0_up = (st_ing_power_q[19:0] >= {4'd0, los_thresh});
  wire lane_1_up = (st_ing_power_q[39:20] >= {4'd0, los_thresh});
  wire lane_2_up = (st_ing_power_q[59:40] >= {4'd0, los_thresh});
  wire lane_3_up = (st_ing_power_q[79:60] >= {4'd0, los_thresh});
  wire signal_up = !st_los_q && !regs_stall_q && (lane_0_up || lane_1_up || lane_2_up || lane_3_up);

  // timing error once per block
  wire block_sample = scan_bin_valid_q && scan_bin_half_q;
  wire [15:0] tr_err_abs = st_tr_err_q[15] ? (~st_tr_err_q + 16'd1) : st_tr_err_q;
  wire timing_full = (timing_count == TIMING_BLOCKS);
  wire timing_good = timing_full && (timing_sum <= {cfg_seq_tr_err_max_q, 5'd0});
  wire tr_err_large = (tr_err_abs > cfg_seq_tr_err_max_q);

  // clip totals arrive log2(L) + 1 clocks after their word
  localparam integer CLIP_PAD = CLIP_SUM_W - LOG2_L - 1;
  wire [CLIP_SUM_W-1:0] clip_total = {{CLIP_PAD{1'b0}}, inc_clip_xi_q} + {{CLIP_PAD{1'b0}}, inc_clip_xq_q} +
      {{CLIP_PAD{1'b0}}, inc_clip_yi_q} + {{CLIP_PAD{1'b0}}, inc_clip_yq_q};
  wire clip_strobe = clip_word[CLIP_DELAY-1];
  wire clip_heavy = (clip_total > {{(CLIP_SUM_W - 8) {1'b0}}, cfg_ing_ctrl_clip_freeze_q});

  // slips
  wire [SLIP_SUM_W-1:0] slip_step = {{(SLIP_SUM_W - 9) {1'b0}}, inc_slip_x_q} +
      {{(SLIP_SUM_W - 9) {1'b0}}, inc_slip_y_q};
  wire any_slip = (inc_slip_x_q != 9'd0) || (inc_slip_y_q != 9'd0);

  // loss of lock causes
  wire loss_clip = (clip_run == CLIP_RUN);
  wire loss_slip = (slip_sum > {{(SLIP_SUM_W - 16) {1'b0}}, cfg_seq_slip_max_q});
  wire loss_timing = (tr_run == TR_RUN);
  wire lock_loss = st_los_q || regs_stall_q || loss_clip || loss_slip || loss_timing || pmon_snr_low_q;
  wire signal_loss = st_los_q || regs_stall_q;

  // time-outs
  reg [15:0] timeout_words;
  always @(*) begin
    case (state)
      ST_SIGNAL: timeout_words = cfg_seq_to_signal_q;
      ST_SCAN:   timeout_words = cfg_seq_to_scan_q;
      ST_TIMING: timeout_words = cfg_seq_to_timing_q;
      ST_CMA:    timeout_words = cfg_seq_to_cma_q;
      ST_FREQ:   timeout_words = cfg_seq_to_freq_q;
      ST_RADIUS: timeout_words = cfg_seq_to_radius_q;
      ST_DD:     timeout_words = cfg_seq_to_dd_q;
      default:   timeout_words = 16'd0;
    endcase
  end
  // at or above, so that a value written below the running count still ends the state
  wire timed_out = (timeout_words != 16'd0) && (state_words >= timeout_words);

  wire [19:0] freq_words = 20'd1 << ({1'b0, cfg_foe_ctrl_log2_avg_q} + 5'd4);
  wire wide_format = (regs_format_active_q == FMT_16QAM) || (regs_format_active_q == FMT_64QAM);
  wire acquiring = (state >= ST_SCAN) && (state <= ST_DD);
  wire after_cma = (state >= ST_CMA) && (state <= ST_LOCKED);

  // next state
  reg [3:0] next_state;
  reg enter;
  reg count_reacq;
  reg lost;

  always @(*) begin
    next_state  = state;
    enter       = 1'b0;
    count_reacq = 1'b0;
    lost        = 1'b0;
    if (!cfg_ctrl_auto_q) begin
      next_state = ST_IDLE;
      enter      = (state != ST_IDLE);
    end else if (state == ST_IDLE) begin
      next_state = ST_SIGNAL;
      enter      = 1'b1;
    end else if (state == ST_LOCKED && lock_loss) begin
      next_state  = ST_SIGNAL;
      enter       = 1'b1;
      count_reacq = 1'b1;
      lost        = 1'b1;
    end else if (acquiring && signal_loss) begin
      next_state = ST_SIGNAL;
      enter      = 1'b1;
    end else if (after_cma && regs_format_done_q) begin
      next_state = ST_CMA;
      enter      = 1'b1;
    end else if (timed_out) begin
      next_state  = ST_SIGNAL;
      enter       = 1'b1;
      count_reacq = 1'b1;
    end else begin
      case (state)
        ST_SIGNAL: if (signal_count == SIGNAL_WORDS) next_state = ST_SCAN;
        ST_SCAN:   if (regs_bank_done_q) next_state = ST_TIMING;
        ST_TIMING: if (timing_good) next_state = ST_CMA;
        ST_CMA:    if (dwell == CMA_WORDS) next_state = ST_FREQ;
        ST_FREQ:   if (dwell == freq_words) next_state = wide_format ? ST_RADIUS : ST_DD;
        ST_RADIUS: if (dwell == RADIUS_WORDS) next_state = ST_DD;
        ST_DD:     if (dwell == DD_WORDS) next_state = ST_LOCKED;
        default:   ;
      endcase
      enter = (next_state != state);
    end
  end

  // state and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      st_locked    <= 1'b0;
      state_words  <= 16'd0;
      dwell        <= 20'd0;
      signal_count <= 8'd0;
      timing_count <= 7'd0;
      timing_sum   <= 21'd0;
      clip_run     <= 5'd0;
      tr_run       <= 5'd0;
      slip_window  <= 16'd0;
      slip_sum     <= {SLIP_SUM_W{1'b0}};
      clip_word    <= {CLIP_DELAY{1'b0}};
    end else begin
      state     <= next_state;
      st_locked <= (next_state == ST_LOCKED);
      clip_word <= {clip_word[CLIP_DELAY-2:0], adc_valid_q};

      if (enter) begin
        state_words  <= 16'd0;
        dwell        <= 20'd0;
        signal_count <= 8'd0;
        timing_count <= 7'd0;
        timing_sum   <= 21'd0;
        clip_run     <= 5'd0;
        tr_run       <= 5'd0;
        slip_window  <= 16'd0;
        slip_sum     <= {SLIP_SUM_W{1'b0}};
      end else begin
        if (adc_valid_q && state_words != 16'hFFFF) state_words <= state_words + 16'd1;

        if ((state == ST_CMA && inc_cma_restart_q) || (state == ST_DD && (any_slip || pmon_snr_low_q)))
          dwell <= 20'd0;
        else if (adc_valid_q && dwell != 20'hFFFFF) dwell <= dwell + 20'd1;

        if (!signal_up) signal_count <= 8'd0;
        else if (adc_valid_q && signal_count != SIGNAL_WORDS) signal_count <= signal_count + 8'd1;

        if (block_sample) begin
          // a sample that finds a full window starts the next one
          timing_count <= timing_full ? 7'd1 : timing_count + 7'd1;
          timing_sum   <= (timing_full ? 21'd0 : timing_sum) + {6'd0, tr_err_abs[14:0]};
          if (!tr_err_large) tr_run <= 5'd0;
          else if (tr_run != TR_RUN) tr_run <= tr_run + 5'd1;
        end

        if (clip_strobe) begin
          if (!clip_heavy) clip_run <= 5'd0;
          else if (clip_run != CLIP_RUN) clip_run <= clip_run + 5'd1;
        end

        if (state == ST_LOCKED) begin
          if (adc_valid_q) slip_window <= slip_window + 16'd1;
          if (adc_valid_q && slip_window == 16'hFFFF) slip_sum <= slip_step;
          else if (slip_sum[SLIP_SUM_W-1] == 1'b0) slip_sum <= slip_sum + slip_step;
        end
      end
    end
  end

  // effective fields, entry pulses and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_llr_en    <= 1'b0;
      seq_tr_en     <= 1'b0;
      seq_foe_en    <= 1'b0;
      seq_foe_acq   <= 1'b0;
      seq_cpr_en    <= 1'b0;
      seq_foe_track <= 1'b0;
      seq_mimo_mode <= MIMO_MODE_HOLD;
      seq_mimo_init <= 1'b0;
      seq_start     <= 1'b0;
      scan_start    <= 1'b0;
      scan_abort    <= 1'b0;
      inc_reacq     <= 1'b0;
      ev_lock_lost  <= 1'b0;
      ev_locked     <= 1'b0;
    end else begin
      seq_llr_en <= (next_state == ST_LOCKED);
      seq_tr_en <= (next_state >= ST_TIMING);
      seq_foe_en <= (next_state >= ST_FREQ);
      seq_foe_acq <= (next_state == ST_FREQ);
      seq_cpr_en <= (next_state >= ST_RADIUS);
      seq_foe_track <= (next_state >= ST_RADIUS);
      seq_mimo_mode <= (next_state >= ST_RADIUS && next_state != ST_RADIUS) ? MIMO_MODE_DD :
          (next_state == ST_RADIUS) ? MIMO_MODE_RDE :
          (next_state == ST_CMA || next_state == ST_FREQ) ? MIMO_MODE_CMA : MIMO_MODE_HOLD;
      seq_mimo_init <= enter && (next_state == ST_CMA);
      seq_start <= enter && (next_state == ST_SCAN);
      scan_start <= (enter && (next_state == ST_SCAN)) ||
          ((state == ST_IDLE) && !cfg_ctrl_auto_q && host_scan_start_q);
      scan_abort <= enter && (state == ST_SCAN) && ((scan_waiting && !scan_done_q) || seq_start);
      inc_reacq <= count_reacq;
      ev_lock_lost <= lost;
      ev_locked <= enter && (next_state == ST_LOCKED);
    end
  end

  // scan start, estimate and bank request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_waiting <= 1'b0;
      scan_host    <= 1'b0;
      seq_scan_est <= 16'd0;
      seq_bank_req <= 1'b0;
    end else begin
      if (seq_start) scan_waiting <= 1'b1;
      else if (scan_done_q || scan_abort) scan_waiting <= 1'b0;

      if (enter && next_state == ST_SCAN) scan_host <= 1'b0;
      else if (state == ST_IDLE && !cfg_ctrl_auto_q && host_scan_start_q) scan_host <= 1'b1;

      // the request is raised only while the sequencer stays in CD_SCAN
      if (scan_done_q && scan_waiting && state == ST_SCAN) begin
        seq_scan_est <= scan_est_q;
        seq_bank_req <= (next_state == ST_SCAN) && !enter;
      end else if (regs_bank_done_q || next_state != ST_SCAN || enter) begin
        seq_bank_req <= 1'b0;
      end
    end
  end

  // taken from the port and not from its sample, so that the host estimate is not a clock later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_host_done <= 1'b0;
    else scan_host_done <= scan_done && scan_host;
  end

  assign st_seq_state = state;

endmodule

`default_nettype wire
