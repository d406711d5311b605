`default_nettype none

module ldb_ingress #(
    parameter integer LANES = 256
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [    8*LANES-1:0] ing_xi_in,
    input  wire [    8*LANES-1:0] ing_xq_in,
    input  wire [    8*LANES-1:0] ing_yi_in,
    input  wire [    8*LANES-1:0] ing_yq_in,
    input  wire                   ing_valid_in,
    input  wire                   ing_token_in,
    input  wire                   commit_now,
    input  wire [           14:0] sh_ing_skew_int,
    input  wire [          383:0] sh_ing_skew_coef,
    input  wire                   cfg_ing_ctrl_dc_en,
    input  wire                   cfg_ing_ctrl_iq_en,
    input  wire                   cfg_ing_ctrl_iq_adapt,
    input  wire [            3:0] cfg_ing_ctrl_dc_shift,
    input  wire [            3:0] cfg_ing_ctrl_iq_shift,
    input  wire [            7:0] cfg_ing_ctrl_clip_freeze,
    input  wire [            3:0] cfg_ing_pwr_win_log2_words,
    input  wire [           15:0] cfg_ing_los_thresh,
    input  wire [           15:0] cfg_ing_los_words,
    input  wire [           27:0] cfg_ing_iq_host_x,
    input  wire [           27:0] cfg_ing_iq_host_y,
    output wire [   20*LANES-1:0] ing_x_out,
    output wire [   20*LANES-1:0] ing_y_out,
    output wire                   ing_valid_out,
    output wire                   ing_token_out,
    output wire [           27:0] st_ing_iq_x,
    output wire [           27:0] st_ing_iq_y,
    output wire [           79:0] st_ing_power,
    output reg  [           63:0] st_ing_dc,
    output wire                   st_los,
    output wire [$clog2(LANES):0] inc_clip_xi,
    output wire [$clog2(LANES):0] inc_clip_xq,
    output wire [$clog2(LANES):0] inc_clip_yi,
    output wire [$clog2(LANES):0] inc_clip_yq
);

  // shared widths, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer L2 = $clog2(LANES);
  localparam integer CLIP_W = L2 + 1;
  localparam integer SUM_W = ADC_W + L2;
  localparam integer DC_W = 32;
  localparam integer DIN_W = 11;
  localparam integer FIR_W = 13;
  localparam integer DC_ENTRY_W = 4 * SUM_W + 1;
  localparam integer DC_SKIP = 12;

  // input register
  reg [4*ADC_BUS_W-1:0] raw_r1;
  reg valid_r1;
  reg token_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      token_r1 <= 1'b0;
    end else begin
      valid_r1 <= ing_valid_in;
      token_r1 <= ing_valid_in && ing_token_in && !commit_now;
    end
  end

  always @(posedge clk) begin
    raw_r1 <= {ing_yq_in, ing_yi_in, ing_xq_in, ing_xi_in};
  end

  // Settings that the unit applies across its lanes or compares with wide sums are registered at
  // the port. None of them reaches a word in the first clock after reset.
  reg dc_en_port;
  reg [3:0] dc_shift_port;
  reg [7:0] clip_freeze_port;
  reg [3:0] pwr_win_port;
  reg [15:0] los_thresh_port;
  reg [15:0] los_words_port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_en_port       <= 1'b0;
      dc_shift_port    <= 4'd0;
      clip_freeze_port <= 8'd0;
      pwr_win_port     <= 4'd0;
      los_thresh_port  <= 16'd0;
      los_words_port   <= 16'd0;
    end else begin
      dc_en_port       <= cfg_ing_ctrl_dc_en;
      dc_shift_port    <= cfg_ing_ctrl_dc_shift;
      clip_freeze_port <= cfg_ing_ctrl_clip_freeze;
      pwr_win_port     <= cfg_ing_pwr_win_log2_words;
      los_thresh_port  <= cfg_ing_los_thresh;
      los_words_port   <= cfg_ing_los_words;
    end
  end

  // clip counts, word sums, power
  wire word_valid;
  wire word_freeze;
  wire [4*SUM_W-1:0] word_sum;
  wire [4*CLIP_W-1:0] inc_clip;

  ldb_ing_stats #(
      .LANES(LANES)
  ) u_stats (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .stat_din                  (raw_r1),
      .stat_valid                (valid_r1),
      .cfg_ing_ctrl_clip_freeze  (clip_freeze_port),
      .cfg_ing_pwr_win_log2_words(pwr_win_port),
      .cfg_ing_los_thresh        (los_thresh_port),
      .cfg_ing_los_words         (los_words_port),
      .inc_clip                  (inc_clip),
      .word_valid                (word_valid),
      .word_freeze               (word_freeze),
      .word_sum                  (word_sum),
      .st_ing_power              (st_ing_power),
      .st_los                    (st_los)
  );

  assign inc_clip_xi = inc_clip[0*CLIP_W+:CLIP_W];
  assign inc_clip_xq = inc_clip[1*CLIP_W+:CLIP_W];
  assign inc_clip_yi = inc_clip[2*CLIP_W+:CLIP_W];
  assign inc_clip_yq = inc_clip[3*CLIP_W+:CLIP_W];

  // dc loop queue
  wire [DC_ENTRY_W-1:0] dc_entry;
  wire dc_live;

  ldb_ing_queue #(
      .WIDTH(DC_ENTRY_W),
      .DEPTH(16),
      .SKIP (DC_SKIP)
  ) u_dc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (word_valid),
      .push_data({word_freeze, word_sum}),
      .pop      (valid_r1),
      .pop_data (dc_entry),
      .pop_live (dc_live)
  );

  wire dc_update = valid_r1 && dc_live && !dc_entry[DC_ENTRY_W-1];

  // dc removal
  reg [4*LANES*DIN_W-1:0] dc_word_r2;
  reg valid_r2;
  reg token_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r2 <= 1'b0;
      token_r2 <= 1'b0;
    end else begin
      valid_r2 <= valid_r1;
      token_r2 <= token_r1 && !commit_now;
    end
  end

  genvar k, l;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_dc
      reg signed [DC_W-1:0] dc_state;
      wire signed [SUM_W-1:0] sum = dc_entry[k*SUM_W+:SUM_W];
      wire [4:0] sum_shift = 5'd24 - L2[4:0] - {1'b0, dc_shift_port};
      wire signed [DC_W-1:0] sum_scaled = {{(DC_W - SUM_W) {sum[SUM_W-1]}}, sum} <<< sum_shift;
      wire signed [DC_W-1:0] leak = dc_state >>> dc_shift_port;
      wire signed [DIN_W-1:0] dc_whole = dc_en_port ? {dc_state[DC_W-1], dc_state[DC_W-1:22]} : 11'sd0;
      wire dc_half = dc_en_port && dc_state[21];
      wire signed [15:0] dc_read;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dc_state <= {DC_W{1'b0}};
        else if (dc_update) dc_state <= dc_state + sum_scaled - leak;
      end

      for (l = 0; l < LANES; l = l + 1) begin : g_sample
        wire signed [ADC_W-1:0] sample = raw_r1[(k*LANES+l)*ADC_W+:ADC_W];
        // the result stays within 1020 in magnitude, so 11 bits hold it without saturation
        wire signed [DIN_W-1:0] corrected = {sample[ADC_W-1], sample, 2'b00} - dc_whole - {{(DIN_W - 1) {1'b0}}, dc_half};

        always @(posedge clk) begin
          dc_word_r2[(k*LANES+l)*DIN_W+:DIN_W] <= corrected;
        end
      end

      ldb_round_sat #(
          .IN_W (DC_W),
          .SHIFT(16),
          .OUT_W(16)
      ) u_dc_read (
          .din (dc_state),
          .dout(dc_read)
      );

      always @(posedge clk) begin
        st_ing_dc[16*k+:16] <= dc_read;
      end
    end
  endgenerate

  // skew
  wire [4*LANES*FIR_W-1:0] skew_word;
  wire skew_valid;
  wire skew_token;

  ldb_ing_skew #(
      .LANES(LANES)
  ) u_skew (
      .clk             (clk),
      .rst_n           (rst_n),
      .commit_now      (commit_now),
      .sh_ing_skew_int (sh_ing_skew_int),
      .sh_ing_skew_coef(sh_ing_skew_coef),
      .skew_din        (dc_word_r2),
      .skew_valid_in   (valid_r2),
      .skew_token_in   (token_r2),
      .skew_valid_early(valid_r1),
      .skew_token_early(token_r1),
      .skew_dout       (skew_word),
      .skew_valid_out  (skew_valid),
      .skew_token_out  (skew_token)
  );

  // iq correction
  wire freeze_head;
  wire freeze_pop;
  wire freeze_live;
  wire [2*SMP_BUS_W-1:0] iq_word;

  ldb_ing_queue #(
      .WIDTH(1),
      .DEPTH(16),
      .SKIP (0)
  ) u_freeze_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (word_valid),
      .push_data(word_freeze),
      .pop      (freeze_pop),
      .pop_data (freeze_head),
      .pop_live (freeze_live)
  );

  ldb_ing_iq #(
      .LANES(LANES)
  ) u_iq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .commit_now           (commit_now),
      .cfg_ing_ctrl_iq_en   (cfg_ing_ctrl_iq_en),
      .cfg_ing_ctrl_iq_adapt(cfg_ing_ctrl_iq_adapt),
      .cfg_ing_ctrl_iq_shift(cfg_ing_ctrl_iq_shift),
      .cfg_ing_iq_host_x    (cfg_ing_iq_host_x),
      .cfg_ing_iq_host_y    (cfg_ing_iq_host_y),
      .iq_din               (skew_word),
      .iq_valid_in          (skew_valid),
      .iq_token_in          (skew_token),
      .iq_freeze            (freeze_live && freeze_head),
      .iq_freeze_pop        (freeze_pop),
      .iq_dout              (iq_word),
      .iq_valid_out         (ing_valid_out),
      .iq_token_out         (ing_token_out),
      .st_ing_iq_x          (st_ing_iq_x),
      .st_ing_iq_y          (st_ing_iq_y)
  );

  assign ing_x_out = iq_word[0+:SMP_BUS_W];
  assign ing_y_out = iq_word[SMP_BUS_W+:SMP_BUS_W];

endmodule

`default_nettype wire
