`default_nettype none

module ldb_foe_est (
    clk,
    rst_n,
    advance,
    cfg_foe_ctrl_log2_avg,
    foe_x_in,
    foe_y_in,
    est_valid,
    est_angle
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"
  `include "ldb_foe_tables.vh"

  localparam integer TERMS = 2 * SYMS;
  localparam integer SLICE_COPIES = (TERMS + 31) / 32;
  localparam integer SUM_COPY = SLICE_COPIES;
  localparam integer CORDIC_COPY = SLICE_COPIES + 1;
  localparam integer ADVANCE_COPIES = SLICE_COPIES + 2;
  localparam integer POWER_W = 20;
  localparam integer LEVELS = 4;
  localparam integer LEVEL1_N = (TERMS + 3) / 4;
  localparam integer LEVEL2_N = (LEVEL1_N + 3) / 4;
  localparam integer LEVEL3_N = (LEVEL2_N + 3) / 4;
  localparam integer LEVEL1_W = POWER_W + 2;
  localparam integer LEVEL2_W = POWER_W + 4;
  localparam integer LEVEL3_W = POWER_W + 6;
  localparam integer WORD_W = POWER_W + 8;
  localparam integer BLOCK_W = 44;
  localparam integer CORDIC_W = 28;
  localparam integer FLAG_STAGES = 2 * 3 + LEVELS + 1;
  localparam signed [BLOCK_W-1:0] CORDIC_MAX = (1 << (CORDIC_W - 1)) - 1;
  localparam signed [BLOCK_W-1:0] CORDIC_MIN = -CORDIC_MAX;

  input wire clk;
  input wire rst_n;
  input wire [ADVANCE_COPIES-1:0] advance;
  input wire [3:0] cfg_foe_ctrl_log2_avg;
  input wire [SYM_BUS_W-1:0] foe_x_in;
  input wire [SYM_BUS_W-1:0] foe_y_in;
  output wire est_valid;
  output wire [FOE_ANGLE_W-1:0] est_angle;

  // block position of each word
  reg [15:0] est_count;
  reg est_have_prev;
  reg [FLAG_STAGES:1] est_valid_pipe;
  reg [FLAG_STAGES:1] est_first_pipe;
  reg [FLAG_STAGES:1] est_last_pipe;
  reg [3:0] est_log2_pipe[1:FLAG_STAGES];
  wire [15:0] est_block_end = (16'd1 << cfg_foe_ctrl_log2_avg) - 16'd1;
  wire est_first = (est_count == 16'd0);
  wire est_last = (est_count >= est_block_end);
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_count <= 16'd0;
      est_have_prev <= 1'b0;
      est_valid_pipe <= {FLAG_STAGES{1'b0}};
      est_first_pipe <= {FLAG_STAGES{1'b0}};
      est_last_pipe <= {FLAG_STAGES{1'b0}};
      for (stage = 1; stage <= FLAG_STAGES; stage = stage + 1) est_log2_pipe[stage] <= 4'd0;
    end else if (advance[SUM_COPY]) begin
      est_count <= est_last ? 16'd0 : est_count + 16'd1;
      est_have_prev <= 1'b1;
      est_valid_pipe <= {est_valid_pipe[FLAG_STAGES-1:1], 1'b1};
      est_first_pipe <= {est_first_pipe[FLAG_STAGES-1:1], est_first};
      est_last_pipe <= {est_last_pipe[FLAG_STAGES-1:1], est_last};
      est_log2_pipe[1] <= cfg_foe_ctrl_log2_avg;
      for (stage = 2; stage <= FLAG_STAGES; stage = stage + 1)
      est_log2_pipe[stage] <= est_log2_pipe[stage-1];
    end
  end

  // input words, with the last symbol of the word before
  reg [SYM_BUS_W-1:0] est_x_word, est_y_word;
  reg [2*SYM_W-1:0] est_x_prev, est_y_prev;

  // The words are registered here and the first products of the power stage are formed
  // behind this register. Fed straight from the ports, the products missed the clock.
  integer word_sym;

  always @(posedge clk) begin
    for (word_sym = 0; word_sym < SYMS; word_sym = word_sym + 1) begin
      if (advance[word_sym/32]) begin
        est_x_word[2*SYM_W*word_sym+:2*SYM_W] <= foe_x_in[2*SYM_W*word_sym+:2*SYM_W];
      end
      if (advance[(SYMS+word_sym)/32]) begin
        est_y_word[2*SYM_W*word_sym+:2*SYM_W] <= foe_y_in[2*SYM_W*word_sym+:2*SYM_W];
      end
    end
    if (advance[SUM_COPY]) begin
      est_x_prev <= est_have_prev ? est_x_word[SYM_BUS_W-1-:2*SYM_W] : {2 * SYM_W{1'b0}};
      est_y_prev <= est_have_prev ? est_y_word[SYM_BUS_W-1-:2*SYM_W] : {2 * SYM_W{1'b0}};
    end
  end

  // fourth power of each symbol pair
  wire [TERMS*POWER_W-1:0] est_re_terms;
  wire [TERMS*POWER_W-1:0] est_im_terms;
  genvar sym, pol;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [SYM_BUS_W-1:0] word = (pol == 0) ? est_x_word : est_y_word;
      wire [  2*SYM_W-1:0] carried = (pol == 0) ? est_x_prev : est_y_prev;

      for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_sym
        localparam integer TERM = pol * SYMS + sym;
        wire [2*SYM_W-1:0] prev;
        wire [POWER_W-1:0] power_re, power_im;

        if (sym == 0) begin : g_first
          assign prev = carried;
        end else begin : g_inner
          assign prev = word[2*SYM_W*(sym-1)+:2*SYM_W];
        end

        ldb_foe_power u_power (
            .clk     (clk),
            .advance (advance[TERM/32]),
            .sym     (word[2*SYM_W*sym+:2*SYM_W]),
            .prev    (prev),
            .power_re(power_re),
            .power_im(power_im)
        );

        assign est_re_terms[POWER_W*TERM+:POWER_W] = power_re;
        assign est_im_terms[POWER_W*TERM+:POWER_W] = power_im;
      end
    end
  endgenerate

  // word sum, four terms per level
  reg signed [LEVEL1_W-1:0] level1_re[0:LEVEL1_N-1];
  reg signed [LEVEL1_W-1:0] level1_im[0:LEVEL1_N-1];
  reg signed [LEVEL2_W-1:0] level2_re[0:LEVEL2_N-1];
  reg signed [LEVEL2_W-1:0] level2_im[0:LEVEL2_N-1];
  reg signed [LEVEL3_W-1:0] level3_re[0:LEVEL3_N-1];
  reg signed [LEVEL3_W-1:0] level3_im[0:LEVEL3_N-1];
  reg signed [WORD_W-1:0] word_re, word_im;

  reg signed [LEVEL1_W-1:0] next1_re[0:LEVEL1_N-1];
  reg signed [LEVEL1_W-1:0] next1_im[0:LEVEL1_N-1];
  reg signed [LEVEL2_W-1:0] next2_re[0:LEVEL2_N-1];
  reg signed [LEVEL2_W-1:0] next2_im[0:LEVEL2_N-1];
  reg signed [LEVEL3_W-1:0] next3_re[0:LEVEL3_N-1];
  reg signed [LEVEL3_W-1:0] next3_im[0:LEVEL3_N-1];
  reg signed [WORD_W-1:0] next_word_re, next_word_im;
  integer group, term;

  always @(*) begin
    for (group = 0; group < LEVEL1_N; group = group + 1) begin
      next1_re[group] = {LEVEL1_W{1'b0}};
      next1_im[group] = {LEVEL1_W{1'b0}};
      for (term = 4 * group; term < 4 * group + 4; term = term + 1) begin
        if (term < TERMS) begin
          next1_re[group] = next1_re[group] +
              {{2{est_re_terms[POWER_W*term+POWER_W-1]}}, est_re_terms[POWER_W*term+:POWER_W]};
          next1_im[group] = next1_im[group] +
              {{2{est_im_terms[POWER_W*term+POWER_W-1]}}, est_im_terms[POWER_W*term+:POWER_W]};
        end
      end
    end

    for (group = 0; group < LEVEL2_N; group = group + 1) begin
      next2_re[group] = {LEVEL2_W{1'b0}};
      next2_im[group] = {LEVEL2_W{1'b0}};
      for (term = 4 * group; term < 4 * group + 4; term = term + 1) begin
        if (term < LEVEL1_N) begin
          next2_re[group] = next2_re[group] + {{2{level1_re[term][LEVEL1_W-1]}}, level1_re[term]};
          next2_im[group] = next2_im[group] + {{2{level1_im[term][LEVEL1_W-1]}}, level1_im[term]};
        end
      end
    end

    for (group = 0; group < LEVEL3_N; group = group + 1) begin
      next3_re[group] = {LEVEL3_W{1'b0}};
      next3_im[group] = {LEVEL3_W{1'b0}};
      for (term = 4 * group; term < 4 * group + 4; term = term + 1) begin
        if (term < LEVEL2_N) begin
          next3_re[group] = next3_re[group] + {{2{level2_re[term][LEVEL2_W-1]}}, level2_re[term]};
          next3_im[group] = next3_im[group] + {{2{level2_im[term][LEVEL2_W-1]}}, level2_im[term]};
        end
      end
    end

    next_word_re = {WORD_W{1'b0}};
    next_word_im = {WORD_W{1'b0}};
    for (term = 0; term < LEVEL3_N; term = term + 1) begin
      next_word_re = next_word_re + {{2{level3_re[term][LEVEL3_W-1]}}, level3_re[term]};
      next_word_im = next_word_im + {{2{level3_im[term][LEVEL3_W-1]}}, level3_im[term]};
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < LEVEL1_N; group = group + 1) begin
      if (advance[(4*group)/32]) begin
        level1_re[group] <= next1_re[group];
        level1_im[group] <= next1_im[group];
      end
    end
    for (group = 0; group < LEVEL2_N; group = group + 1) begin
      if (advance[(16*group)/32]) begin
        level2_re[group] <= next2_re[group];
        level2_im[group] <= next2_im[group];
      end
    end
    if (advance[SUM_COPY]) begin
      for (group = 0; group < LEVEL3_N; group = group + 1) begin
        level3_re[group] <= next3_re[group];
        level3_im[group] <= next3_im[group];
      end
      word_re <= next_word_re;
      word_im <= next_word_im;
    end
  end

  // block sum, then the average into the cordic
  localparam integer SUM_STAGE = FLAG_STAGES - 1;
  reg signed [BLOCK_W-1:0] block_re, block_im;
  reg signed [CORDIC_W-1:0] cordic_x, cordic_y;
  reg cordic_valid;
  wire signed [BLOCK_W-1:0] word_re_wide = {{(BLOCK_W - WORD_W) {word_re[WORD_W-1]}}, word_re};
  wire signed [BLOCK_W-1:0] word_im_wide = {{(BLOCK_W - WORD_W) {word_im[WORD_W-1]}}, word_im};
  wire [3:0] block_shift = est_log2_pipe[FLAG_STAGES];
  wire signed [BLOCK_W-1:0] block_half =
      (block_shift == 4'd0) ? {BLOCK_W{1'b0}} : ({{(BLOCK_W - 1) {1'b0}}, 1'b1} << (block_shift - 4'd1));
  wire signed [BLOCK_W-1:0] block_avg_re = (block_re + block_half) >>> block_shift;
  wire signed [BLOCK_W-1:0] block_avg_im = (block_im + block_half) >>> block_shift;

  always @(posedge clk) begin
    if (advance[SUM_COPY]) begin
      if (est_first_pipe[SUM_STAGE]) begin
        block_re <= word_re_wide;
        block_im <= word_im_wide;
      end else begin
        block_re <= block_re + word_re_wide;
        block_im <= block_im + word_im_wide;
      end
      cordic_x <= limit(block_avg_re);
      cordic_y <= limit(block_avg_im);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cordic_valid <= 1'b0;
    else if (advance[SUM_COPY]) cordic_valid <= est_valid_pipe[FLAG_STAGES] & est_last_pipe[FLAG_STAGES];
  end

  ldb_foe_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance[CORDIC_COPY]),
      .in_valid (cordic_valid),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .out_valid(est_valid),
      .out_angle(est_angle)
  );

  function [CORDIC_W-1:0] limit;
    input signed [BLOCK_W-1:0] value;
    begin
      if (value > CORDIC_MAX) limit = CORDIC_MAX[CORDIC_W-1:0];
      else if (value < CORDIC_MIN) limit = CORDIC_MIN[CORDIC_W-1:0];
      else limit = value[CORDIC_W-1:0];
    end
  endfunction

endmodule

`default_nettype wire
