`default_nettype none

module ldb_ing_stats #(
    parameter integer LANES = 256
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [          4*LANES*8-1:0] stat_din,
    input  wire                           stat_valid,
    input  wire [                    7:0] cfg_ing_ctrl_clip_freeze,
    input  wire [                    3:0] cfg_ing_pwr_win_log2_words,
    input  wire [                   15:0] cfg_ing_los_thresh,
    input  wire [                   15:0] cfg_ing_los_words,
    output wire [4*($clog2(LANES)+1)-1:0] inc_clip,
    output wire                           word_valid,
    output reg                            word_freeze,
    output wire [4*($clog2(LANES)+8)-1:0] word_sum,
    output reg  [                   79:0] st_ing_power,
    output reg                            st_los
);

  localparam integer L2 = $clog2(LANES);
  localparam integer ADC_W = 8;
  localparam integer CLIP_W = L2 + 1;
  localparam integer TOTAL_W = CLIP_W + 2;
  localparam integer SUM_W = ADC_W + L2;
  localparam integer SQ_W = 15;
  localparam integer SQ_SUM_W = SQ_W + L2;
  localparam integer ACC_W = SQ_SUM_W + 15;
  localparam integer POWER_W = 20;
  localparam integer LAST = 4 + L2;

  // valid of register stage s, stage 1 being the input
  reg  [LAST:2] stage_valid;
  wire [LAST:1] valid_at = {stage_valid, stat_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= {(LAST - 1) {1'b0}};
    else stage_valid <= valid_at[LAST-1:1];
  end

  wire [4*CLIP_W-1:0] clip_count;
  wire [TOTAL_W-1:0] clip_total;
  wire [4*SUM_W-1:0] sum_tree;
  wire [4*SQ_SUM_W-1:0] sq_sum;

  genvar k, l;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_lane
      wire [LANES-1:0] clipped;
      reg [LANES*SQ_W-1:0] square;

      for (l = 0; l < LANES; l = l + 1) begin : g_sample
        wire signed [  ADC_W-1:0] sample = stat_din[(k*LANES+l)*ADC_W+:ADC_W];
        // a square is at most 2^14, so the top bit is always zero
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [2*ADC_W-1:0] sample_sq = sample * sample;
        /* verilator lint_on UNUSEDSIGNAL */

        assign clipped[l] = (sample == 8'sh7f) || (sample == -8'sd128);

        always @(posedge clk) begin
          square[l*SQ_W+:SQ_W] <= sample_sq[SQ_W-1:0];
        end
      end

      // Pairs of samples are added ahead of the tree, which then has one level less. Its last
      // level is this register, which clears the count outside valid words.
      wire [LANES-1:0] clip_pairs;
      wire [CLIP_W-1:0] clip_partial;
      reg [CLIP_W-1:0] clip_word;

      for (l = 0; l < LANES / 2; l = l + 1) begin : g_pair
        assign clip_pairs[2*l+:2] = {1'b0, clipped[2*l]} + {1'b0, clipped[2*l+1]};
      end

      ldb_ing_tree #(
          .COUNT    (LANES / 2),
          .IN_W     (2),
          .IS_SIGNED(0)
      ) u_clip (
          .clk (clk),
          .din (clip_pairs),
          .dout(clip_partial)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) clip_word <= {CLIP_W{1'b0}};
        else clip_word <= valid_at[L2] ? clip_partial : {CLIP_W{1'b0}};
      end

      assign clip_count[k*CLIP_W+:CLIP_W] = clip_word;

      ldb_ing_tree #(
          .COUNT    (LANES),
          .IN_W     (ADC_W),
          .IS_SIGNED(1)
      ) u_sum (
          .clk (clk),
          .din (stat_din[k*LANES*ADC_W+:LANES*ADC_W]),
          .dout(sum_tree[k*SUM_W+:SUM_W])
      );

      ldb_ing_tree #(
          .COUNT    (LANES),
          .IN_W     (SQ_W),
          .IS_SIGNED(0)
      ) u_square (
          .clk (clk),
          .din (square),
          .dout(sq_sum[k*SQ_SUM_W+:SQ_SUM_W])
      );

      assign inc_clip[k*CLIP_W+:CLIP_W] = clip_word;
    end
  endgenerate

  // freeze flag and word sums, both at stage L2 + 4
  reg [4*SUM_W-1:0] sum_r2, sum_r3, sum_r4;

  ldb_ing_tree #(
      .COUNT    (4),
      .IN_W     (CLIP_W),
      .IS_SIGNED(0)
  ) u_clip_total (
      .clk (clk),
      .din (clip_count),
      .dout(clip_total)
  );

  always @(posedge clk) begin
    word_freeze <= {{(16 - TOTAL_W) {1'b0}}, clip_total} > {8'd0, cfg_ing_ctrl_clip_freeze};
    sum_r2 <= sum_tree;
    sum_r3 <= sum_r2;
    sum_r4 <= sum_r3;
  end

  assign word_valid = valid_at[4+L2];
  assign word_sum   = sum_r4;

  // power window
  reg [14:0] win_count;
  reg [3:0] win_log2;
  reg [4*ACC_W-1:0] acc;
  reg [4*ACC_W-1:0] total;
  reg [4:0] total_shift;
  reg total_new;

  wire win_first = (win_count == 15'd0);
  wire [3:0] log2_now = win_first ? cfg_ing_pwr_win_log2_words : win_log2;
  wire [15:0] win_words = 16'd1 << log2_now;
  wire win_last = ({1'b0, win_count} == win_words - 16'd1);
  wire sq_valid = valid_at[2+L2];
  wire [4*ACC_W-1:0] acc_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count <= 15'd0;
      win_log2 <= 4'd0;
      acc <= {(4 * ACC_W) {1'b0}};
      total_new <= 1'b0;
    end else begin
      total_new <= sq_valid && win_last;
      if (sq_valid) begin
        if (win_first) win_log2 <= cfg_ing_pwr_win_log2_words;
        if (win_last) begin
          win_count <= 15'd0;
          acc <= {(4 * ACC_W) {1'b0}};
        end else begin
          win_count <= win_count + 1'b1;
          acc <= acc_next;
        end
      end
    end
  end

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_acc
      assign acc_next[k*ACC_W+:ACC_W] = acc[k*ACC_W+:ACC_W] + {{(ACC_W - SQ_SUM_W) {1'b0}}, sq_sum[k*SQ_SUM_W+:SQ_SUM_W]};
    end
  endgenerate

  always @(posedge clk) begin
    if (sq_valid && win_last) begin
      total <= acc_next;
      total_shift <= L2[4:0] + {1'b0, log2_now} - 5'd4;
    end
  end

  // mean square with 4 fraction bits
  reg [4*(ACC_W+1)-1:0] biased;
  reg [4:0] biased_shift;
  reg biased_new;
  reg power_new;

  wire [ACC_W:0] half = (total_shift == 5'd0) ? {(ACC_W + 1) {1'b0}} : ({{ACC_W{1'b0}}, 1'b1} << (total_shift - 5'd1));

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_power
      // the mean square is at most 2^18, so the bits above POWER_W are zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ACC_W:0] shifted = biased[k*(ACC_W+1)+:ACC_W+1] >> biased_shift;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        biased[k*(ACC_W+1)+:ACC_W+1] <= {1'b0, total[k*ACC_W+:ACC_W]} + half;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) st_ing_power[k*POWER_W+:POWER_W] <= {POWER_W{1'b0}};
        else if (biased_new) st_ing_power[k*POWER_W+:POWER_W] <= shifted[POWER_W-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    biased_shift <= total_shift;
  end

  // loss of signal
  reg [15:0] low_count;

  wire window_low = (st_ing_power[0*POWER_W+:POWER_W] < {4'd0, cfg_ing_los_thresh})
      && (st_ing_power[1*POWER_W+:POWER_W] < {4'd0, cfg_ing_los_thresh})
      && (st_ing_power[2*POWER_W+:POWER_W] < {4'd0, cfg_ing_los_thresh})
      && (st_ing_power[3*POWER_W+:POWER_W] < {4'd0, cfg_ing_los_thresh});
  wire [16:0] low_next = {1'b0, low_count} + 17'd1;
  wire [15:0] low_need = (cfg_ing_los_words == 16'd0) ? 16'd1 : cfg_ing_los_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      biased_new <= 1'b0;
      power_new <= 1'b0;
      low_count <= 16'd0;
      st_los <= 1'b0;
    end else begin
      biased_new <= total_new;
      power_new  <= biased_new;
      if (power_new) begin
        if (window_low) begin
          low_count <= low_next[16] ? 16'hffff : low_next[15:0];
          if (low_next >= {1'b0, low_need}) st_los <= 1'b1;
        end else begin
          low_count <= 16'd0;
          st_los <= 1'b0;
        end
      end
    end
  end

endmodule

`default_nettype wire
