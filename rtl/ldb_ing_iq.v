`default_nettype none

module ldb_ing_iq #(
    parameter integer LANES = 256
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  commit_now,
    input  wire                  cfg_ing_ctrl_iq_en,
    input  wire                  cfg_ing_ctrl_iq_adapt,
    input  wire [           3:0] cfg_ing_ctrl_iq_shift,
    // register layout, bits 15:12 are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          27:0] cfg_ing_iq_host_x,
    input  wire [          27:0] cfg_ing_iq_host_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [4*LANES*13-1:0] iq_din,
    input  wire                  iq_valid_in,
    input  wire                  iq_token_in,
    input  wire                  iq_freeze,
    output wire                  iq_freeze_pop,
    output reg  [2*LANES*20-1:0] iq_dout,
    output reg                   iq_valid_out,
    output reg                   iq_token_out,
    output reg  [          27:0] st_ing_iq_x,
    output reg  [          27:0] st_ing_iq_y
);

  localparam integer L2 = $clog2(LANES);
  localparam integer IN_W = 13;
  localparam integer OUT_W = 10;
  localparam integer COEF_W = 12;
  localparam integer PROD_W = 25;
  localparam integer ORTH_W = 14;
  localparam integer GAIN_PROD_W = 27;
  localparam integer SQ_W = 18;
  localparam integer CROSS_W = 19;
  localparam integer DIFF_W = 19 + L2;
  localparam integer BIAS_W = DIFF_W + 14;
  localparam integer ACC_W = 28;
  localparam integer STEP_W = 28;
  localparam integer ENTRY_W = 4 * STEP_W;
  localparam integer LAST = 14 + L2;
  localparam integer SKIP = 18;
  localparam integer SHIFT_DELAY = L2;

  localparam signed [BIAS_W-1:0] STEP_MAX = (1 <<< (STEP_W - 1)) - 1;
  localparam signed [BIAS_W-1:0] STEP_MIN = -STEP_MAX;
  localparam signed [ACC_W+1:0] GAIN_MAX = (1 <<< ACC_W) - 1;
  localparam signed [ACC_W:0] PHASE_MAX = 2047 * 65536 + 65535;
  localparam signed [ACC_W:0] PHASE_MIN = -2047 * 65536;

  reg [LAST:6] stage_valid;
  reg token_r6, token_r7, token_r8;
  reg [4:0] shift_pipe[0:SHIFT_DELAY];
  wire [4:0] shift_r = shift_pipe[SHIFT_DELAY];
  reg [4:0] shift_r2;
  integer stage;

  wire [ENTRY_W-1:0] step_entry;
  wire [ENTRY_W-1:0] pop_entry;
  wire pop_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {(LAST - 5) {1'b0}};
      token_r6 <= 1'b0;
      token_r7 <= 1'b0;
      token_r8 <= 1'b0;
      iq_valid_out <= 1'b0;
      iq_token_out <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[LAST-1:6], iq_valid_in};
      token_r6 <= iq_token_in && !commit_now;
      token_r7 <= token_r6 && !commit_now;
      token_r8 <= token_r7 && !commit_now;
      iq_valid_out <= stage_valid[8];
      iq_token_out <= token_r8 && !commit_now;
    end
  end

  // IQ_SHIFT of the clock in which the word leaves travels with it to the step. The port register
  // takes the place of the first stage of the pipe.
  reg [3:0] shift_port;

  always @(posedge clk) begin
    shift_port <= cfg_ing_ctrl_iq_shift;
    shift_pipe[0] <= L2[4:0] + {1'b0, shift_port};
    for (stage = 1; stage <= SHIFT_DELAY; stage = stage + 1) shift_pipe[stage] <= shift_pipe[stage-1];
    shift_r2 <= shift_r;
  end

  assign iq_freeze_pop = stage_valid[LAST];

  ldb_ing_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(32),
      .SKIP (SKIP)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stage_valid[LAST]),
      .push_data(iq_freeze ? {ENTRY_W{1'b0}} : step_entry),
      .pop      (iq_valid_in),
      .pop_data (pop_entry),
      .pop_live (pop_live)
  );

  // IQ settings at the port, reset to the state the coefficients reset to
  reg iq_en_port;
  reg iq_adapt_port;
  reg [23:0] host_x_port;
  reg [23:0] host_y_port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_en_port    <= 1'b0;
      iq_adapt_port <= 1'b0;
      host_x_port   <= {12'd0, 12'd2048};
      host_y_port   <= {12'd0, 12'd2048};
    end else begin
      iq_en_port    <= cfg_ing_ctrl_iq_en;
      iq_adapt_port <= cfg_ing_ctrl_iq_adapt;
      host_x_port   <= {cfg_ing_iq_host_x[27:16], cfg_ing_iq_host_x[11:0]};
      host_y_port   <= {cfg_ing_iq_host_y[27:16], cfg_ing_iq_host_y[11:0]};
    end
  end

  genvar p, l;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pol
      wire [11:0] host_gain = (p == 0) ? host_x_port[11:0] : host_y_port[11:0];
      wire [11:0] host_phase = (p == 0) ? host_x_port[23:12] : host_y_port[23:12];
      wire signed [STEP_W-1:0] gain_step = pop_entry[(2*p+1)*STEP_W+:STEP_W];
      wire signed [STEP_W-1:0] phase_step = pop_entry[(2*p)*STEP_W+:STEP_W];

      reg [ACC_W-1:0] gain_acc;
      reg signed [ACC_W-1:0] phase_acc;
      wire signed [ACC_W+1:0] gain_sum = $signed(
          {2'b00, gain_acc}
      ) + {{2{gain_step[STEP_W-1]}}, gain_step};
      wire signed [ACC_W:0] phase_sum = {phase_acc[ACC_W-1], phase_acc} + {phase_step[STEP_W-1], phase_step};

      wire [COEF_W-1:0] gain_use = iq_en_port ? gain_acc[ACC_W-1-:COEF_W] : 12'd2048;
      wire [COEF_W-1:0] phase_use = iq_en_port ? phase_acc[ACC_W-1-:COEF_W] : 12'd0;

      reg [COEF_W-1:0] gain_r6, gain_r7;

      // coefficients
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gain_acc  <= {12'd2048, 16'd0};
          phase_acc <= {ACC_W{1'b0}};
        end else if (!iq_adapt_port) begin
          gain_acc  <= {host_gain, 16'd0};
          phase_acc <= {host_phase, 16'd0};
        end else if (iq_en_port && iq_valid_in && pop_live) begin
          if (gain_sum < 0) gain_acc <= {ACC_W{1'b0}};
          else if (gain_sum > GAIN_MAX) gain_acc <= GAIN_MAX[ACC_W-1:0];
          else gain_acc <= gain_sum[ACC_W-1:0];

          if (phase_sum > PHASE_MAX) phase_acc <= PHASE_MAX[ACC_W-1:0];
          else if (phase_sum < PHASE_MIN) phase_acc <= PHASE_MIN[ACC_W-1:0];
          else phase_acc <= phase_sum[ACC_W-1:0];
        end
      end

      always @(posedge clk) begin
        gain_r6 <= gain_use;
        gain_r7 <= gain_r6;
      end

      // statistics of the output word
      wire [LANES*SQ_W-1:0] sq_i_all;
      wire [LANES*SQ_W-1:0] sq_q_all;
      wire [LANES*CROSS_W-1:0] cross_all;
      wire [SQ_W+L2-1:0] sum_ii;
      wire [SQ_W+L2-1:0] sum_qq;
      wire [CROSS_W+L2-1:0] sum_iq;

      for (l = 0; l < LANES; l = l + 1) begin : g_sample
        wire signed [  IN_W-1:0] in_i = iq_din[((2*p)*LANES+l)*IN_W+:IN_W];
        wire signed [  IN_W-1:0] in_q = iq_din[((2*p+1)*LANES+l)*IN_W+:IN_W];
        wire signed [PROD_W-1:0] phase_prod = $signed(phase_use) * in_i;

        reg signed  [PROD_W-1:0] phase_prod_r6;
        reg signed [IN_W-1:0] i_r6, q_r6, i_r7, i_r8;
        reg signed [ORTH_W-1:0] orth_r7;
        reg signed [GAIN_PROD_W-1:0] gain_prod_r8;
        reg [SQ_W-1:0] sq_i_r10, sq_q_r10;
        reg signed [CROSS_W-1:0] cross_r10;

        wire signed [PROD_W+1:0] q_scaled = {
          {(PROD_W + 2 - IN_W - 11) {q_r6[IN_W-1]}}, q_r6, 11'd0
        };
        wire signed [PROD_W+1:0] orth_wide = q_scaled - {{2{phase_prod_r6[PROD_W-1]}}, phase_prod_r6};
        wire signed [ORTH_W-1:0] orth;
        wire signed [OUT_W-1:0] out_i, out_q;
        wire signed [  OUT_W-1:0] word_i = iq_dout[(p*LANES+l)*2*OUT_W+:OUT_W];
        wire signed [  OUT_W-1:0] word_q = iq_dout[(p*LANES+l)*2*OUT_W+OUT_W+:OUT_W];
        // outputs are within 511, so squares fit 18 bits and the cross product 19
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [2*OUT_W-1:0] prod_ii = word_i * word_i;
        wire signed [2*OUT_W-1:0] prod_qq = word_q * word_q;
        wire signed [2*OUT_W-1:0] prod_iq = word_i * word_q;
        /* verilator lint_on UNUSEDSIGNAL */

        ldb_round_sat #(
            .IN_W (PROD_W + 2),
            .SHIFT(11),
            .OUT_W(ORTH_W)
        ) u_orth (
            .din (orth_wide),
            .dout(orth)
        );

        ldb_round_sat #(
            .IN_W (GAIN_PROD_W),
            .SHIFT(13),
            .OUT_W(OUT_W)
        ) u_out_q (
            .din (gain_prod_r8),
            .dout(out_q)
        );

        ldb_round_sat #(
            .IN_W (IN_W),
            .SHIFT(2),
            .OUT_W(OUT_W)
        ) u_out_i (
            .din (i_r8),
            .dout(out_i)
        );

        always @(posedge clk) begin
          phase_prod_r6 <= phase_prod;
          i_r6 <= in_i;
          q_r6 <= in_q;

          orth_r7 <= orth;
          i_r7 <= i_r6;

          gain_prod_r8 <= $signed({1'b0, gain_r7}) * orth_r7;
          i_r8 <= i_r7;

          iq_dout[(p*LANES+l)*2*OUT_W+:2*OUT_W] <= {out_q, out_i};

          sq_i_r10 <= prod_ii[SQ_W-1:0];
          sq_q_r10 <= prod_qq[SQ_W-1:0];
          cross_r10 <= prod_iq[CROSS_W-1:0];
        end

        assign sq_i_all[l*SQ_W+:SQ_W] = sq_i_r10;
        assign sq_q_all[l*SQ_W+:SQ_W] = sq_q_r10;
        assign cross_all[l*CROSS_W+:CROSS_W] = cross_r10;
      end

      ldb_ing_tree #(
          .COUNT    (LANES),
          .IN_W     (SQ_W),
          .IS_SIGNED(0)
      ) u_sum_ii (
          .clk (clk),
          .din (sq_i_all),
          .dout(sum_ii)
      );

      ldb_ing_tree #(
          .COUNT    (LANES),
          .IN_W     (SQ_W),
          .IS_SIGNED(0)
      ) u_sum_qq (
          .clk (clk),
          .din (sq_q_all),
          .dout(sum_qq)
      );

      ldb_ing_tree #(
          .COUNT    (LANES),
          .IN_W     (CROSS_W),
          .IS_SIGNED(1)
      ) u_sum_iq (
          .clk (clk),
          .din (cross_all),
          .dout(sum_iq)
      );

      // lms steps
      reg signed [DIFF_W-1:0] gain_err, phase_err;
      reg signed [BIAS_W-1:0] gain_biased, phase_biased;
      reg signed [BIAS_W-1:0] gain_shifted, phase_shifted;
      reg signed [STEP_W-1:0] gain_step_new, phase_step_new;
      wire signed [BIAS_W-1:0] half = 1 <<< (shift_r - 1);

      always @(posedge clk) begin
        gain_err <= $signed({1'b0, sum_ii}) - $signed({1'b0, sum_qq});
        phase_err <= $signed(sum_iq);

        gain_biased <= {{(BIAS_W - DIFF_W - 13) {gain_err[DIFF_W-1]}}, gain_err, 13'd0} + half;
        phase_biased <= {{(BIAS_W - DIFF_W - 13) {phase_err[DIFF_W-1]}}, phase_err, 13'd0} + half;

        gain_shifted <= gain_biased >>> shift_r2;
        phase_shifted <= phase_biased >>> shift_r2;

        if (gain_shifted > STEP_MAX) gain_step_new <= STEP_MAX[STEP_W-1:0];
        else if (gain_shifted < STEP_MIN) gain_step_new <= STEP_MIN[STEP_W-1:0];
        else gain_step_new <= gain_shifted[STEP_W-1:0];

        if (phase_shifted > STEP_MAX) phase_step_new <= STEP_MAX[STEP_W-1:0];
        else if (phase_shifted < STEP_MIN) phase_step_new <= STEP_MIN[STEP_W-1:0];
        else phase_step_new <= phase_shifted[STEP_W-1:0];
      end

      assign step_entry[(2*p+1)*STEP_W+:STEP_W] = gain_step_new;
      assign step_entry[(2*p)*STEP_W+:STEP_W]   = phase_step_new;
    end
  endgenerate

  always @(posedge clk) begin
    st_ing_iq_x <= {g_pol[0].phase_acc[ACC_W-1-:COEF_W], 4'd0, g_pol[0].gain_acc[ACC_W-1-:COEF_W]};
    st_ing_iq_y <= {g_pol[1].phase_acc[ACC_W-1-:COEF_W], 4'd0, g_pol[1].gain_acc[ACC_W-1-:COEF_W]};
  end

endmodule

`default_nettype wire
