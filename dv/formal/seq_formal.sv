module seq_formal #(
    parameter int LANES = 16
) (
    input logic                   clk,
    input logic                   adc_valid,
    input logic                   st_los,
    input logic                   regs_stall,
    input logic [           79:0] st_ing_power,
    input logic [           15:0] cfg_ing_los_thresh,
    input logic [$clog2(LANES):0] inc_clip_xi,
    input logic [$clog2(LANES):0] inc_clip_xq,
    input logic [$clog2(LANES):0] inc_clip_yi,
    input logic [$clog2(LANES):0] inc_clip_yq,
    input logic [            7:0] cfg_ing_ctrl_clip_freeze,
    input logic                   scan_bin_valid,
    input logic                   scan_bin_half,
    input logic [           15:0] st_tr_err,
    input logic [            8:0] inc_slip_x,
    input logic [            8:0] inc_slip_y,
    input logic                   inc_cma_restart,
    input logic                   pmon_snr_low,
    input logic [            3:0] cfg_foe_ctrl_log2_avg,
    input logic [            1:0] regs_format_active,
    input logic                   regs_format_done,
    input logic [      7*16-1:0] timeouts,
    input logic [           15:0] cfg_seq_slip_max,
    input logic [           15:0] cfg_seq_tr_err_max,
    input logic                   host_scan_start,
    input logic                   scan_done,
    input logic [           15:0] scan_est,
    input logic                   regs_bank_done,
    input logic                   write,
    input logic [           13:0] word,
    input logic [           31:0] merged,
    input logic                   format_changing
);

  `include "ldb_regmap.vh"

  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_SIGNAL = 4'd1;
  localparam logic [3:0] ST_DD = 4'd7;
  localparam logic [3:0] ST_LOCKED = 4'd8;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // time-outs held constant
  logic [7*16-1:0] timeouts_q;

  always_ff @(posedge clk) timeouts_q <= timeouts;

  always_comb if (rst_n) assume (timeouts == timeouts_q);

  logic        ctrl_auto;
  logic        seq_llr_en;
  logic        seq_tr_en;
  logic        seq_foe_en;
  logic        seq_cpr_en;
  logic [ 1:0] seq_mimo_mode;
  logic        seq_mimo_init;
  logic [ 3:0] st_seq_state;
  logic        st_locked;
  logic        inc_reacq;
  logic        eff_llr_en;

  ldb_seq #(
      .LANES(LANES)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_ctrl_auto           (ctrl_auto),
      .adc_valid               (adc_valid),
      .st_los                  (st_los),
      .regs_stall              (regs_stall),
      .st_ing_power            (st_ing_power),
      .cfg_ing_los_thresh      (cfg_ing_los_thresh),
      .inc_clip_xi             (inc_clip_xi),
      .inc_clip_xq             (inc_clip_xq),
      .inc_clip_yi             (inc_clip_yi),
      .inc_clip_yq             (inc_clip_yq),
      .cfg_ing_ctrl_clip_freeze(cfg_ing_ctrl_clip_freeze),
      .scan_bin_valid          (scan_bin_valid),
      .scan_bin_half           (scan_bin_half),
      .st_tr_err               (st_tr_err),
      .inc_slip_x              (inc_slip_x),
      .inc_slip_y              (inc_slip_y),
      .inc_cma_restart         (inc_cma_restart),
      .pmon_snr_low            (pmon_snr_low),
      .cfg_foe_ctrl_log2_avg   (cfg_foe_ctrl_log2_avg),
      .regs_format_active      (regs_format_active),
      .regs_format_done        (regs_format_done),
      .cfg_seq_to_signal       (timeouts[0+:16]),
      .cfg_seq_to_scan         (timeouts[16+:16]),
      .cfg_seq_to_timing       (timeouts[32+:16]),
      .cfg_seq_to_cma          (timeouts[48+:16]),
      .cfg_seq_to_freq         (timeouts[64+:16]),
      .cfg_seq_to_radius       (timeouts[80+:16]),
      .cfg_seq_to_dd           (timeouts[96+:16]),
      .cfg_seq_slip_max        (cfg_seq_slip_max),
      .cfg_seq_tr_err_max      (cfg_seq_tr_err_max),
      .host_scan_start         (host_scan_start),
      .scan_done               (scan_done),
      .scan_est                (scan_est),
      .scan_start              (),
      .scan_abort              (),
      .scan_host_done          (),
      .seq_bank_req            (),
      .regs_bank_done          (regs_bank_done),
      .seq_llr_en              (seq_llr_en),
      .seq_tr_en               (seq_tr_en),
      .seq_foe_en              (seq_foe_en),
      .seq_cpr_en              (seq_cpr_en),
      .seq_mimo_mode           (seq_mimo_mode),
      .seq_mimo_init           (seq_mimo_init),
      .seq_scan_est            (),
      .st_seq_state            (st_seq_state),
      .st_locked               (st_locked),
      .inc_reacq               (inc_reacq),
      .ev_lock_lost            (),
      .ev_locked               ()
  );

  ldb_regs_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .write          (write),
      .word           (word),
      .write_word     (word),
      .merged         (merged),
      .seq_llr_en     (seq_llr_en),
      .seq_tr_en      (seq_tr_en),
      .seq_foe_en     (seq_foe_en),
      .seq_cpr_en     (seq_cpr_en),
      .seq_mimo_mode  (seq_mimo_mode),
      .format_changing(format_changing),
      .format_done    (regs_format_done),
      .commit_busy    (1'b0),
      .stall          (regs_stall),
      .cdc_busy       (1'b0),
      .st_seq_state   (st_seq_state),
      .st_locked      (st_locked),
      .st_los         (st_los),
      .st_cd_bank_sel (1'b0),
      .st_cap_busy    (1'b0),
      .st_cap_done    (1'b0),
      .irq_status     (9'd0),
      .ctrl_auto      (ctrl_auto),
      .irq_enable     (),
      .stall_clocks   (),
      .eff_llr_en     (eff_llr_en),
      .eff_tr_en      (),
      .eff_foe_en     (),
      .eff_cpr_en     (),
      .eff_mimo_mode  (),
      .read_hit       (),
      .read_only      (),
      .read_value     ()
  );

  // host copy of CTRL, and the copy of the clock before, which the effective LLR_EN follows
  logic host_auto;
  logic host_llr_en;
  logic host_auto_q;
  logic host_llr_en_q;
  logic format_changing_q;
  logic rst_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_q             <= rst_n;
    host_auto_q       <= host_auto;
    host_llr_en_q     <= host_llr_en;
    format_changing_q <= format_changing;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_auto   <= 1'b0;
      host_llr_en <= 1'b0;
    end else if (write && word == ADDR_CTRL[15:2]) begin
      host_auto   <= merged[CTRL_AUTO_BIT];
      host_llr_en <= merged[CTRL_LLR_EN_BIT];
    end
  end

  // valid words since the state was entered, as the sequencer samples them at its port
  logic        adc_valid_q;
  logic [ 3:0] state_q;
  logic [16:0] words_q;
  logic [16:0] words;
  logic        entered;
  logic [15:0] timeout;

  assign entered = st_seq_state != state_q || inc_reacq || seq_mimo_init;
  assign words   = entered ? 17'd0 : words_q;
  assign timeout = (st_seq_state >= ST_SIGNAL && st_seq_state <= ST_DD) ?
      timeouts[16*(st_seq_state-ST_SIGNAL)+:16] : 16'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adc_valid_q <= 1'b0;
      state_q     <= ST_IDLE;
      words_q     <= 17'd0;
    end else begin
      adc_valid_q <= adc_valid;
      state_q     <= st_seq_state;
      words_q     <= words + 17'(adc_valid_q && words != 17'h1FFFF);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (rst_q) assert (!eff_llr_en || (!format_changing_q &&
          (host_auto_q ? state_q == ST_LOCKED : host_llr_en_q)));
      assert (st_seq_state <= ST_LOCKED);
      assert (seq_llr_en == (st_seq_state == ST_LOCKED));
      assert (u_ctrl.ctrl_auto == host_auto && u_ctrl.ctrl_llr_en == host_llr_en);
      if (timeout != 16'd0) assert (words <= 17'(timeout));
      if (st_seq_state != ST_IDLE) assert (dut.state_words == (words[16] ? 16'hFFFF : words[15:0]));
    end
  end

endmodule
