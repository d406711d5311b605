`default_nettype none

module ldb_fft (
    clk,
    rst_n,
    fft_x_in,
    fft_valid_in,
    fft_token_in,
    commit_now,
    fft_bins0_out,
    fft_bins1_out,
    fft_valid_out,
    fft_half_out,
    fft_token_out,
    fft_valid_early,
    fft_half_early
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"
  `include "ldb_twiddle.vh"

  localparam integer FFT_W = 16;
  localparam integer WORD_W = 2 * FFT_W;
  localparam integer BIN_BUS_W = WORD_W * LANES;
  localparam integer SUM_W = SMP_W + 1;
  localparam integer INPUT_SHIFT = 4;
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

  localparam integer TAIL = 2 + engine_latency(ENGINE_STAGES);

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] fft_x_in;
  input wire fft_valid_in;
  input wire fft_token_in;
  input wire commit_now;
  output wire [BIN_BUS_W-1:0] fft_bins0_out;
  output wire [BIN_BUS_W-1:0] fft_bins1_out;
  output wire fft_valid_out;
  output wire fft_half_out;
  output wire fft_token_out;
  output wire fft_valid_early;
  output wire fft_half_early;

  // input register and word parity
  reg [SMP_BUS_W-1:0] x_q;
  reg valid_q;
  reg token_q;
  reg odd_q;
  reg word_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      token_q <= 1'b0;
      odd_q <= 1'b0;
      word_odd <= 1'b0;
    end else begin
      valid_q <= fft_valid_in;
      token_q <= fft_valid_in & fft_token_in;
      odd_q   <= word_odd;
      if (fft_valid_in) word_odd <= ~word_odd;
    end
  end

  always @(posedge clk) begin
    x_q <= fft_x_in;
  end

  // overlap history
  reg [SMP_BUS_W-1:0] history1_q;
  reg [SMP_BUS_W-1:0] history2_q;
  reg [1:0] fill_q;
  wire history_full = fill_q[1];
  wire [SMP_BUS_W-1:0] old_word = history_full ? history2_q : {SMP_BUS_W{1'b0}};

  always @(posedge clk) begin
    if (valid_q) begin
      history1_q <= x_q;
      history2_q <= history1_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_q <= 2'd0;
    else if (valid_q && !history_full) fill_q <= fill_q + 2'd1;
  end

  // stage 0
  reg [BIN_BUS_W-1:0] s0_top_q;
  reg [BIN_BUS_W-1:0] s0_bot_q;
  reg s0_valid_q;
  reg s0_odd_q;
  reg s0_token_q;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_stage0
      wire signed [SMP_W-1:0] new_re = x_q[2*SMP_W*lane+:SMP_W];
      wire signed [SMP_W-1:0] new_im = x_q[2*SMP_W*lane+SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] old_re = old_word[2*SMP_W*lane+:SMP_W];
      wire signed [SMP_W-1:0] old_im = old_word[2*SMP_W*lane+SMP_W+:SMP_W];
      wire signed [SUM_W-1:0] top_re = old_re + new_re;
      wire signed [SUM_W-1:0] top_im = old_im + new_im;
      wire signed [SUM_W-1:0] bot_re = odd_q ? old_im - new_im : old_re - new_re;
      wire signed [SUM_W-1:0] bot_im = odd_q ? new_re - old_re : old_im - new_im;

      // inputs carry five fraction bits and the stage halves, so the rounding is exact
      always @(posedge clk) begin
        s0_top_q[WORD_W*lane+:WORD_W] <= {
          {(FFT_W - SUM_W - INPUT_SHIFT) {top_im[SUM_W-1]}},
          top_im,
          {INPUT_SHIFT{1'b0}},
          {(FFT_W - SUM_W - INPUT_SHIFT) {top_re[SUM_W-1]}},
          top_re,
          {INPUT_SHIFT{1'b0}}
        };
        s0_bot_q[WORD_W*lane+:WORD_W] <= {
          {(FFT_W - SUM_W - INPUT_SHIFT) {bot_im[SUM_W-1]}},
          bot_im,
          {INPUT_SHIFT{1'b0}},
          {(FFT_W - SUM_W - INPUT_SHIFT) {bot_re[SUM_W-1]}},
          bot_re,
          {INPUT_SHIFT{1'b0}}
        };
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_odd_q   <= 1'b0;
      s0_token_q <= 1'b0;
    end else begin
      s0_valid_q <= valid_q;
      s0_odd_q   <= odd_q;
      s0_token_q <= token_q;
    end
  end

  // even word results wait for the odd word
  reg [BIN_BUS_W-1:0] even_top_q;
  reg [BIN_BUS_W-1:0] even_bot_q;
  reg [BIN_BUS_W-1:0] odd_bot_q;
  reg even_token_q;
  reg second_q;
  wire first = s0_valid_q & s0_odd_q;

  always @(posedge clk) begin
    if (s0_valid_q && !s0_odd_q) begin
      even_top_q <= s0_top_q;
      even_bot_q <= s0_bot_q;
    end
    odd_bot_q <= s0_bot_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_token_q <= 1'b0;
      second_q <= 1'b0;
    end else begin
      // Drop the even token at commit_now, because it can wait across the input stall and would
      // otherwise leave with its block afterwards and reload the bank multiply.
      if (commit_now) even_token_q <= 1'b0;
      else if (s0_valid_q && !s0_odd_q) even_token_q <= s0_token_q;
      second_q <= first;
    end
  end

  // stage 1, sums in the first clock and differences in the second
  wire [BIN_BUS_W-1:0] s1_lo = first ? even_top_q : even_bot_q;
  wire [BIN_BUS_W-1:0] s1_hi = first ? s0_top_q : odd_bot_q;
  wire [BIN_BUS_W-1:0] s1_top;
  wire [BIN_BUS_W-1:0] s1_bot;
  wire [BIN_BUS_W-1:0] engine0_in;
  wire [BIN_BUS_W-1:0] engine1_in;
  reg s1_valid_q;
  reg s1_half_q;
  reg s1_token_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_half_q  <= 1'b0;
      s1_token_q <= 1'b0;
    end else begin
      s1_valid_q <= first | second_q;
      s1_half_q  <= second_q;
      s1_token_q <= first & (even_token_q | s0_token_q);
    end
  end

  // twiddle select, one copy per lane
  reg [LANES-1:0] s1_twiddle_half_q;

  // A single select bit for every stage 1 multiplier missed the clock inside the bulk CD
  // compensator at 64 lanes on its fan-out alone. The keep stops synthesis from joining the
  // copies again.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_twiddle_half_q <= {LANES{1'b0}};
    else s1_twiddle_half_q <= {LANES{second_q}};
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_stage1
      ldb_fft_bfly #(
          .INVERSE(0),
          .ROTATE (0)
      ) u_bfly (
          .clk(clk),
          .a  (s1_lo[WORD_W*lane+:WORD_W]),
          .b  (s1_hi[WORD_W*lane+:WORD_W]),
          .top(s1_top[WORD_W*lane+:WORD_W]),
          .bot(s1_bot[WORD_W*lane+:WORD_W])
      );

      ldb_fft_twiddle #(
          .COEF0(ldb_twiddle(0)),
          .COEF1(ldb_twiddle(lane * TABLE_STEP)),
          .CONJ (0)
      ) u_twiddle_top (
          .clk (clk),
          .sel (s1_twiddle_half_q[lane]),
          .din (s1_top[WORD_W*lane+:WORD_W]),
          .dout(engine0_in[WORD_W*lane+:WORD_W])
      );

      ldb_fft_twiddle #(
          .COEF0(ldb_twiddle(2 * lane * TABLE_STEP)),
          .COEF1(ldb_twiddle(3 * lane * TABLE_STEP)),
          .CONJ (0)
      ) u_twiddle_bot (
          .clk (clk),
          .sel (s1_twiddle_half_q[lane]),
          .din (s1_bot[WORD_W*lane+:WORD_W]),
          .dout(engine1_in[WORD_W*lane+:WORD_W])
      );
    end
  endgenerate

  // engines
  ldb_fft_engine #(
      .LANES  (LANES),
      .INVERSE(0)
  ) u_engine0 (
      .clk (clk),
      .din (engine0_in),
      .dout(fft_bins0_out)
  );

  ldb_fft_engine #(
      .LANES  (LANES),
      .INVERSE(0)
  ) u_engine1 (
      .clk (clk),
      .din (engine1_in),
      .dout(fft_bins1_out)
  );

  // control alongside the twiddle and engine registers
  reg [TAIL-1:0] valid_pipe_q;
  reg [TAIL-1:0] half_pipe_q;
  reg [TAIL-1:0] token_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= {TAIL{1'b0}};
      half_pipe_q  <= {TAIL{1'b0}};
      token_pipe_q <= {TAIL{1'b0}};
    end else begin
      valid_pipe_q <= {valid_pipe_q[TAIL-2:0], s1_valid_q};
      half_pipe_q  <= {half_pipe_q[TAIL-2:0], s1_half_q};
      token_pipe_q <= {token_pipe_q[TAIL-2:0], s1_token_q};
    end
  end

  assign fft_valid_out = valid_pipe_q[TAIL-1];
  assign fft_half_out  = half_pipe_q[TAIL-1];
  assign fft_token_out = token_pipe_q[TAIL-1];

  // valid and half of the bins two clocks ahead, for selects that must leave a register with them
  assign fft_valid_early = valid_pipe_q[TAIL-3];
  assign fft_half_early  = half_pipe_q[TAIL-3];

endmodule

`default_nettype wire
