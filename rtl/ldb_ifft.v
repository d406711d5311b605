`default_nettype none

module ldb_ifft (
    clk,
    rst_n,
    ifft_bins0_in,
    ifft_bins1_in,
    ifft_valid_in,
    ifft_half_in,
    ifft_token_in,
    ifft_y_out,
    ifft_valid_out,
    ifft_token_out
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"
  `include "ldb_twiddle.vh"

  localparam integer FFT_W = 16;
  localparam integer WORD_W = 2 * FFT_W;
  localparam integer BIN_BUS_W = WORD_W * LANES;
  localparam integer DIFF_W = FFT_W + 1;
  localparam integer OUT_SHIFT = 5;
  localparam integer TABLE_STEP = 1024 / FFT_N;
  localparam integer ENGINE_STAGES = $clog2(LANES);

  function integer engine_latency;
    input integer stages;
    integer stage;
    begin
      engine_latency = stages;
      for (stage = 1; stage < stages; stage = stage + 2) begin
        if (4 * (LANES >> (stage + 1)) >= 8) engine_latency = engine_latency + 2;
      end
    end
  endfunction

  localparam integer ENGINE_LATENCY = engine_latency(ENGINE_STAGES);
  localparam integer CTRL_DEPTH = ENGINE_LATENCY + 3;

  input wire clk;
  input wire rst_n;
  input wire [BIN_BUS_W-1:0] ifft_bins0_in;
  input wire [BIN_BUS_W-1:0] ifft_bins1_in;
  input wire ifft_valid_in;
  input wire ifft_half_in;
  input wire ifft_token_in;
  output reg [SMP_BUS_W-1:0] ifft_y_out;
  output reg ifft_valid_out;
  output reg ifft_token_out;

  // input register
  reg [BIN_BUS_W-1:0] bins0_q;
  reg [BIN_BUS_W-1:0] bins1_q;
  reg valid_q;
  reg half_q;
  reg token_q;

  always @(posedge clk) begin
    bins0_q <= ifft_bins0_in;
    bins1_q <= ifft_bins1_in;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      half_q  <= 1'b0;
      token_q <= 1'b0;
    end else begin
      valid_q <= ifft_valid_in;
      half_q  <= ifft_half_in;
      token_q <= ifft_valid_in & ~ifft_half_in & ifft_token_in;
    end
  end

  // control alongside the engines, stage 1 twiddles and stage 1 butterflies
  reg [CTRL_DEPTH-1:0] valid_pipe_q;
  reg [CTRL_DEPTH-1:0] half_pipe_q;
  reg [CTRL_DEPTH-1:0] token_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= {CTRL_DEPTH{1'b0}};
      half_pipe_q  <= {CTRL_DEPTH{1'b0}};
      token_pipe_q <= {CTRL_DEPTH{1'b0}};
    end else begin
      valid_pipe_q <= {valid_pipe_q[CTRL_DEPTH-2:0], valid_q};
      half_pipe_q  <= {half_pipe_q[CTRL_DEPTH-2:0], half_q};
      token_pipe_q <= {token_pipe_q[CTRL_DEPTH-2:0], token_q};
    end
  end

  wire s1_valid = valid_pipe_q[CTRL_DEPTH-1];
  wire s1_half = half_pipe_q[CTRL_DEPTH-1];
  wire s1_token = token_pipe_q[CTRL_DEPTH-1];

  // twiddle select, one copy per lane
  reg [LANES-1:0] twiddle_half_q;

  // A single select bit for every first-stage multiplier missed the clock at 256 lanes on its
  // fan-out alone. The keep stops synthesis from joining the copies again.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) twiddle_half_q <= {LANES{1'b0}};
    else twiddle_half_q <= {LANES{half_pipe_q[ENGINE_LATENCY-2]}};
  end

  // engines
  wire [BIN_BUS_W-1:0] engine0_out;
  wire [BIN_BUS_W-1:0] engine1_out;

  ldb_ifft_engine #(
      .LANES(LANES)
  ) u_engine0 (
      .clk (clk),
      .din (bins0_q),
      .dout(engine0_out)
  );

  ldb_ifft_engine #(
      .LANES(LANES)
  ) u_engine1 (
      .clk (clk),
      .din (bins1_q),
      .dout(engine1_out)
  );

  // stage 1
  wire [BIN_BUS_W-1:0] twiddled0;
  wire [BIN_BUS_W-1:0] twiddled1;
  wire [BIN_BUS_W-1:0] s1_top;
  wire [BIN_BUS_W-1:0] s1_bot;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_stage1
      ldb_fft_twiddle #(
          .COEF0(ldb_twiddle(0)),
          .COEF1(ldb_twiddle(lane * TABLE_STEP)),
          .CONJ (1)
      ) u_twiddle0 (
          .clk (clk),
          .sel (twiddle_half_q[lane]),
          .din (engine0_out[WORD_W*lane+:WORD_W]),
          .dout(twiddled0[WORD_W*lane+:WORD_W])
      );

      ldb_fft_twiddle #(
          .COEF0(ldb_twiddle(2 * lane * TABLE_STEP)),
          .COEF1(ldb_twiddle(3 * lane * TABLE_STEP)),
          .CONJ (1)
      ) u_twiddle1 (
          .clk (clk),
          .sel (twiddle_half_q[lane]),
          .din (engine1_out[WORD_W*lane+:WORD_W]),
          .dout(twiddled1[WORD_W*lane+:WORD_W])
      );

      ldb_fft_bfly #(
          .INVERSE(1),
          .ROTATE (0)
      ) u_bfly (
          .clk(clk),
          .a  (twiddled0[WORD_W*lane+:WORD_W]),
          .b  (twiddled1[WORD_W*lane+:WORD_W]),
          .top(s1_top[WORD_W*lane+:WORD_W]),
          .bot(s1_bot[WORD_W*lane+:WORD_W])
      );
    end
  endgenerate

  // first clock results wait for the second clock
  reg [BIN_BUS_W-1:0] prev_top_q;
  reg [BIN_BUS_W-1:0] prev_bot_q;
  reg [BIN_BUS_W-1:0] prev2_bot_q;
  reg second_word_q;
  reg block_token_q;

  always @(posedge clk) begin
    prev_top_q  <= s1_top;
    prev_bot_q  <= s1_bot;
    prev2_bot_q <= prev_bot_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_word_q <= 1'b0;
      block_token_q <= 1'b0;
    end else begin
      second_word_q <= s1_valid & s1_half;
      block_token_q <= s1_valid & ~s1_half & s1_token;
    end
  end

  // stage 0, kept half only, word 2b then word 2b+1
  wire first_word = s1_valid & s1_half;
  wire [SMP_BUS_W-1:0] y_round;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_stage0
      wire [WORD_W-1:0] minuend = second_word_q ? prev2_bot_q[WORD_W*lane+:WORD_W] :
          prev_top_q[WORD_W*lane+:WORD_W];
      wire signed [FFT_W-1:0] minuend_re = minuend[FFT_W-1:0];
      wire signed [FFT_W-1:0] minuend_im = minuend[WORD_W-1:FFT_W];
      wire signed [FFT_W-1:0] odd_sum_re = s1_top[WORD_W*lane+:FFT_W];
      wire signed [FFT_W-1:0] odd_sum_im = s1_top[WORD_W*lane+FFT_W+:FFT_W];
      wire signed [FFT_W-1:0] odd_diff_re = prev_bot_q[WORD_W*lane+:FFT_W];
      wire signed [FFT_W-1:0] odd_diff_im = prev_bot_q[WORD_W*lane+FFT_W+:FFT_W];
      wire signed [FFT_W-1:0] im_operand = second_word_q ? odd_diff_re : odd_sum_im;
      wire signed [DIFF_W-1:0] diff_re;
      wire signed [DIFF_W-1:0] diff_im = minuend_im - im_operand;

      // the odd differences carry +j, which turns their subtraction into (re + im, im - re)
      assign diff_re = second_word_q ? minuend_re + odd_diff_im : minuend_re - odd_sum_re;

      ldb_round_sat #(
          .IN_W     (DIFF_W),
          .SHIFT    (OUT_SHIFT),
          .OUT_W    (SMP_W),
          .TIES_EVEN(1)
      ) u_round_re (
          .din (diff_re),
          .dout(y_round[2*SMP_W*lane+:SMP_W])
      );

      ldb_round_sat #(
          .IN_W     (DIFF_W),
          .SHIFT    (OUT_SHIFT),
          .OUT_W    (SMP_W),
          .TIES_EVEN(1)
      ) u_round_im (
          .din (diff_im),
          .dout(y_round[2*SMP_W*lane+SMP_W+:SMP_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    ifft_y_out <= y_round;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ifft_valid_out <= 1'b0;
      ifft_token_out <= 1'b0;
    end else begin
      ifft_valid_out <= first_word | second_word_q;
      ifft_token_out <= first_word & block_token_q;
    end
  end

endmodule

`default_nettype wire
