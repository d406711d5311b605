`default_nettype none

module ldb_timing #(
    parameter integer LANES = 256
) (
    input  wire               clk,
    input  wire [        2:0] rst_n,
    input  wire [8*LANES-1:0] tr_band_x,
    input  wire [8*LANES-1:0] tr_band_y,
    input  wire               tr_bin_valid,
    input  wire               tr_bin_half,
    input  wire               tr_bin_token,
    input  wire               commit_now,
    input  wire               tr_swap,
    input  wire [       15:0] cdc_disp,
    input  wire [       95:0] sh_sec_disp,
    input  wire [        5:0] sh_sec_ctrl_bypass,
    input  wire [       15:0] regs_cd_secsum,
    input  wire               regs_bank_busy,
    input  wire               cfg_eff_tr_en,
    input  wire [        4:0] cfg_tr_gain_kp_shift,
    input  wire [        4:0] cfg_tr_gain_ki_shift,
    input  wire [       15:0] cfg_tr_phase,
    input  wire               tr_phase_wr,
    output wire [       15:0] tr_phase,
    output reg                tr_valid,
    output reg  [       15:0] st_tr_err
);

  `include "ldb_cd_params.vh"

  localparam integer BIN_W = 16;
  localparam integer SLOTS = LANES / 8;
  localparam integer OFFSETS = LANES / 4;
  localparam integer TERMS = 2 * SLOTS;
  localparam integer LEVELS = $clog2(TERMS);
  localparam integer PROD_W = 2 * BIN_W;
  localparam integer TONE_SHIFT = 12 - LOG2_N;
  localparam integer Q_W = 16;
  localparam integer TREE_W = Q_W + LEVELS;
  localparam integer SUM_W = TREE_W + 1;
  localparam integer ERR_SHIFT = LOG2_L - 3;
  localparam integer PIPE = 4 + LEVELS;

  // Reset groups, each cleared by its own leaf of the reset tree. The correction holds 24 reset
  // registers per offset (1,512 at 256 lanes), so it takes two leaves and the loop a third.
  localparam integer RST_LOOP = 0;
  localparam integer RST_CORR = 1;

  // port samples
  reg tr_bin_valid_q;
  reg tr_bin_half_q;
  reg tr_bin_token_q;
  reg commit_now_q;
  reg tr_swap_q;
  reg regs_bank_busy_q;
  reg cfg_eff_tr_en_q;
  reg tr_phase_wr_q;
  reg [8*LANES-1:0] tr_band_x_q;
  reg [8*LANES-1:0] tr_band_y_q;
  reg [15:0] cdc_disp_q;
  reg [95:0] sh_sec_disp_q;
  reg [5:0] sh_sec_ctrl_bypass_q;
  reg [15:0] regs_cd_secsum_q;
  reg [4:0] cfg_tr_gain_kp_shift_q;
  reg [4:0] cfg_tr_gain_ki_shift_q;
  reg [15:0] cfg_tr_phase_q;

  always @(posedge clk or negedge rst_n[RST_LOOP]) begin
    if (!rst_n[RST_LOOP]) begin
      tr_bin_valid_q         <= 1'b0;
      tr_bin_half_q          <= 1'b0;
      tr_bin_token_q         <= 1'b0;
      commit_now_q           <= 1'b0;
      tr_swap_q              <= 1'b0;
      regs_bank_busy_q       <= 1'b0;
      cfg_eff_tr_en_q        <= 1'b0;
      tr_phase_wr_q          <= 1'b0;
    end else begin
      tr_bin_valid_q         <= tr_bin_valid;
      tr_bin_half_q          <= tr_bin_half;
      tr_bin_token_q         <= tr_bin_token;
      commit_now_q           <= commit_now;
      tr_swap_q              <= tr_swap;
      regs_bank_busy_q       <= regs_bank_busy;
      cfg_eff_tr_en_q        <= cfg_eff_tr_en;
      tr_phase_wr_q          <= tr_phase_wr;
    end
  end

  always @(posedge clk) begin
    tr_band_x_q            <= tr_band_x;
    tr_band_y_q            <= tr_band_y;
    cdc_disp_q             <= cdc_disp;
    sh_sec_disp_q          <= sh_sec_disp;
    sh_sec_ctrl_bypass_q   <= sh_sec_ctrl_bypass;
    regs_cd_secsum_q       <= regs_cd_secsum;
    cfg_tr_gain_kp_shift_q <= cfg_tr_gain_kp_shift;
    cfg_tr_gain_ki_shift_q <= cfg_tr_gain_ki_shift;
    cfg_tr_phase_q         <= cfg_tr_phase;
  end

  // correction for the dispersion in the bins
  wire [24*OFFSETS-1:0] corr_next;
  wire [24*OFFSETS-1:0] corr_active;

  ldb_tr_corr #(
      .LANES(LANES)
  ) u_corr (
      .clk               (clk),
      .cdc_disp          (cdc_disp_q),
      .sh_sec_disp       (sh_sec_disp_q),
      .sh_sec_ctrl_bypass(sh_sec_ctrl_bypass_q),
      .regs_cd_secsum    (regs_cd_secsum_q),
      .regs_bank_busy    (regs_bank_busy_q),
      .corr_next         (corr_next)
  );

  // control pipeline through the detector
  reg [PIPE-1:0] valid_pipe;
  reg [PIPE-1:0] half_pipe;
  reg            token_pipe;
  reg            swap_pipe;

  always @(posedge clk or negedge rst_n[RST_LOOP]) begin
    if (!rst_n[RST_LOOP]) begin
      valid_pipe <= {PIPE{1'b0}};
      half_pipe  <= {PIPE{1'b0}};
      token_pipe <= 1'b0;
      swap_pipe  <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[PIPE-2:0], tr_bin_valid_q};
      half_pipe  <= {half_pipe[PIPE-2:0], tr_bin_half_q};
      token_pipe <= tr_bin_valid_q && tr_bin_token_q;
      swap_pipe  <= tr_swap_q;
    end
  end

  // After commit_now the copy keeps loading for seven clocks, until the computed values hold the
  // settings of the commit_now clock. The first bins end this early, so a block never mixes two.
  localparam [2:0] FOLLOW_CLOCKS = 3'd7;
  reg [2:0] follow_count;

  always @(posedge clk or negedge rst_n[RST_LOOP]) begin
    if (!rst_n[RST_LOOP]) follow_count <= 3'd0;
    else if (commit_now_q) follow_count <= FOLLOW_CLOCKS;
    else if (tr_bin_valid_q) follow_count <= 3'd0;
    else if (follow_count != 3'd0) follow_count <= follow_count - 3'd1;
  end

  wire corr_follow = (follow_count != 3'd0) && !tr_bin_valid_q;
  wire corr_load = (token_pipe && valid_pipe[0]) || swap_pipe;

  // Clock-0 bins of the clock before commit_now meet the correction in the commit_now clock and
  // take the new values, so a block whose clock 1 comes with commit_now is not split. Clock-1 bins
  // there keep the old copy with the rest of their block.
  wire corr_now = commit_now_q && !half_pipe[0];
  wire [24*OFFSETS-1:0] corr_used = (corr_load || corr_now) ? corr_next : corr_active;

  genvar d;
  generate
    for (d = 0; d < OFFSETS; d = d + 1) begin : gen_corr_reset
      localparam integer COPY = RST_CORR + (2 * d) / OFFSETS;

      reg [23:0] active_q;

      always @(posedge clk or negedge rst_n[COPY]) begin
        if (!rst_n[COPY]) active_q <= {12'd0, 12'd1024};
        else if (corr_load || commit_now_q || corr_follow) active_q <= corr_next[24*d+:24];
      end

      assign corr_active[24*d+:24] = active_q;
    end
  endgenerate

  // clock tone products, one slot per pair of offsets
  wire [TERMS*Q_W-1:0] terms;

  genvar s, pol;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : gen_slot
      for (pol = 0; pol < 2; pol = pol + 1) begin : gen_pol
        wire [63:0] pair = (pol == 0) ? tr_band_x_q[64*s+:64] : tr_band_y_q[64*s+:64];
        wire [31:0] bin_u = pair[31:0];
        wire [31:0] bin_v = pair[63:32];
        wire signed [BIN_W-1:0] u_re = bin_u[BIN_W-1:0];
        wire signed [BIN_W-1:0] u_im = bin_u[2*BIN_W-1:BIN_W];
        wire signed [BIN_W-1:0] v_re = bin_v[BIN_W-1:0];
        wire signed [BIN_W-1:0] v_im = bin_v[2*BIN_W-1:BIN_W];

        // u times conj(v)
        reg signed [PROD_W-1:0] prod_rr;
        reg signed [PROD_W-1:0] prod_ii;
        reg signed [PROD_W-1:0] prod_ir;
        reg signed [PROD_W-1:0] prod_ri;

        always @(posedge clk) begin
          prod_rr <= u_re * v_re;
          prod_ii <= u_im * v_im;
          prod_ir <= u_im * v_re;
          prod_ri <= u_re * v_im;
        end

        wire signed [PROD_W:0] tone_re_sum = prod_rr + prod_ii;
        wire signed [PROD_W:0] tone_im_sum = prod_ir - prod_ri;
        wire signed [ Q_W-1:0] tone_re_round;
        wire signed [ Q_W-1:0] tone_im_round;

        ldb_round_sat #(
            .IN_W (PROD_W + 1),
            .SHIFT(TONE_SHIFT),
            .OUT_W(Q_W)
        ) u_round_tone_re (
            .din (tone_re_sum),
            .dout(tone_re_round)
        );

        ldb_round_sat #(
            .IN_W (PROD_W + 1),
            .SHIFT(TONE_SHIFT),
            .OUT_W(Q_W)
        ) u_round_tone_im (
            .din (tone_im_sum),
            .dout(tone_im_round)
        );

        reg signed [Q_W-1:0] tone_re;
        reg signed [Q_W-1:0] tone_im;

        always @(posedge clk) begin
          tone_re <= tone_re_round;
          tone_im <= tone_im_round;
        end

        // imaginary part after the correction of offset 2*s + half
        reg [23:0] corr_pair;
        always @(posedge clk)
          corr_pair <= half_pipe[0] ? corr_used[24*(2*s+1)+:24] : corr_used[24*(2*s)+:24];

        wire signed [11:0] corr_re = corr_pair[11:0];
        wire signed [11:0] corr_im = corr_pair[23:12];

        reg signed [Q_W+11:0] prod_rc;
        reg signed [Q_W+11:0] prod_ic;

        always @(posedge clk) begin
          prod_rc <= tone_re * corr_im;
          prod_ic <= tone_im * corr_re;
        end

        wire signed [Q_W+12:0] corr_sum = prod_rc + prod_ic;
        wire signed [ Q_W-1:0] corr_round;

        ldb_round_sat #(
            .IN_W (Q_W + 13),
            .SHIFT(10),
            .OUT_W(Q_W)
        ) u_round_corr (
            .din (corr_sum),
            .dout(corr_round)
        );

        reg signed [Q_W-1:0] term;
        always @(posedge clk) term <= corr_round;

        assign terms[Q_W*(2*s+pol)+:Q_W] = term;
      end
    end
  endgenerate

  // sum over the band and both polarizations
  wire signed [TREE_W-1:0] tree_sum;

  ldb_tr_tree #(
      .TERMS(TERMS),
      .IN_W (Q_W)
  ) u_tree (
      .clk  (clk),
      .terms(terms),
      .sum  (tree_sum)
  );

  // both clocks of the block
  wire                    tree_valid = valid_pipe[PIPE-1];
  wire                    tree_half = half_pipe[PIPE-1];

  reg signed [TREE_W-1:0] first_half;
  reg signed [ SUM_W-1:0] block_sum;
  reg                     block_valid;
  reg                     err_valid;

  always @(posedge clk) begin
    if (tree_valid && !tree_half) first_half <= tree_sum;
    if (tree_valid && tree_half) block_sum <= first_half + tree_sum;
  end

  wire signed [15:0] err_round;

  ldb_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(ERR_SHIFT),
      .OUT_W(16)
  ) u_round_err (
      .din (block_sum),
      .dout(err_round)
  );

  always @(posedge clk or negedge rst_n[RST_LOOP]) begin
    if (!rst_n[RST_LOOP]) begin
      block_valid <= 1'b0;
      err_valid   <= 1'b0;
      st_tr_err   <= 16'd0;
    end else begin
      block_valid <= tree_valid && tree_half;
      err_valid   <= block_valid;
      if (block_valid) st_tr_err <= err_round;
    end
  end

  // loop filter
  localparam signed [32:0] INT_MAX = 33'sh0_7fff_ffff;
  localparam signed [32:0] INT_MIN = -33'sh0_7fff_ffff;

  reg signed [31:0] step_prop;
  reg signed [31:0] step_prop_q;
  reg signed [31:0] step_int;
  reg signed [31:0] integrator;
  reg [31:0] phase;
  reg update_gain;
  reg update_int;

  wire signed [32:0] err_wide = {st_tr_err[15], st_tr_err, 16'd0};
  wire signed [32:0] prop_half = (cfg_tr_gain_kp_shift_q == 5'd0) ? 33'sd0 : (33'sd1 <<< (cfg_tr_gain_kp_shift_q - 5'd1));
  wire signed [32:0] int_half = (cfg_tr_gain_ki_shift_q == 5'd0) ? 33'sd0 : (33'sd1 <<< (cfg_tr_gain_ki_shift_q - 5'd1));
  wire signed [32:0] prop_wide = (err_wide + prop_half) >>> cfg_tr_gain_kp_shift_q;
  wire signed [32:0] int_wide = (err_wide + int_half) >>> cfg_tr_gain_ki_shift_q;

  wire signed [32:0] integrator_wide = {integrator[31], integrator};
  wire signed [32:0] step_int_wide = {step_int[31], step_int};
  wire signed [32:0] int_sum = integrator_wide + step_int_wide;

  // the shifted values fit 32 bits, the top bit repeats the sign
  wire unused_wide_signs = prop_wide[32] ^ int_wide[32];

  always @(posedge clk) begin
    step_prop <= prop_wide[31:0];
    step_int <= int_wide[31:0];
    step_prop_q <= step_prop;
  end

  always @(posedge clk or negedge rst_n[RST_LOOP]) begin
    if (!rst_n[RST_LOOP]) begin
      update_gain <= 1'b0;
      update_int <= 1'b0;
      integrator <= 32'sd0;
      phase <= 32'd0;
      tr_valid <= 1'b0;
    end else if (tr_phase_wr_q) begin
      update_gain <= 1'b0;
      update_int <= 1'b0;
      integrator <= 32'sd0;
      phase <= {cfg_tr_phase_q, 16'd0};
      tr_valid <= 1'b1;
    end else begin
      update_gain <= err_valid && cfg_eff_tr_en_q;
      update_int  <= update_gain;
      if (update_gain) begin
        if (int_sum > INT_MAX) integrator <= INT_MAX[31:0];
        else if (int_sum < INT_MIN) integrator <= INT_MIN[31:0];
        else integrator <= int_sum[31:0];
      end
      if (update_int) phase <= phase + step_prop_q + integrator;
      tr_valid <= update_int;
    end
  end

  assign tr_phase = phase[31:16];

endmodule

`default_nettype wire
