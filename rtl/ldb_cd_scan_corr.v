`default_nettype none

module ldb_cd_scan_corr #(
    parameter integer LANES = 256,
    parameter integer CANDS = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire [         8*LANES-1:0] scan_band_x,
    input  wire [         8*LANES-1:0] scan_band_y,
    input  wire                        scan_bin_valid,
    input  wire                        scan_bin_half,
    input  wire                        tag_use,
    input  wire                        tag_first,
    input  wire                        tag_last,
    input  wire                        tag_bank,
    input  wire [24*CANDS*LANES/4-1:0] ramp0,
    input  wire [24*CANDS*LANES/4-1:0] ramp1,
    output wire [        46*CANDS-1:0] acc_out,
    output reg                         acc_done,
    output reg                         acc_bank
);

  `include "ldb_cd_params.vh"

  localparam integer SLOTS = LANES / 8;
  localparam integer DELTAS = LANES / 4;
  localparam integer LOG2_SLOTS = LOG2_L - 3;
  localparam integer BIN_W = 16;
  localparam integer TONE_SHIFT = 12 - LOG2_N;
  localparam integer SUM_W = BIN_W + 1;
  localparam integer COS_W = 12;
  localparam integer TERM_W = 16;
  localparam integer TREE_W = TERM_W + LOG2_SLOTS;
  localparam integer BLOCK_W = TREE_W + 1;
  localparam integer BLOCK_SHIFT = LOG2_L - 4;
  localparam integer POWER_W = 31;
  localparam integer ACC_W = 46;
  // tags: 0 valid, 1 half, 2 use, 3 first, 4 last, 5 bank
  localparam integer TAG_W = 6;
  localparam integer FRONT = 4;
  localparam integer BACK = 3 + LOG2_SLOTS;

  // tags beside the bins
  reg [TAG_W-1:0] front_tag[0:FRONT-1];
  reg [TAG_W-1:0] back_tag[0:BACK-1];
  reg [TAG_W-1:0] sum_tag;
  reg [TAG_W-1:0] value_tag;
  reg [TAG_W-1:0] square_tag;
  reg [TAG_W-1:0] power_tag;
  wire [TAG_W-1:0] in_tag = {tag_bank, tag_last, tag_first, tag_use, scan_bin_half, scan_bin_valid};
  wire [TAG_W-1:0] keep = flush ? {TAG_W{1'b0}} : {TAG_W{1'b1}};

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < FRONT; stage = stage + 1) front_tag[stage] <= {TAG_W{1'b0}};
      for (stage = 0; stage < BACK; stage = stage + 1) back_tag[stage] <= {TAG_W{1'b0}};
      sum_tag    <= {TAG_W{1'b0}};
      value_tag  <= {TAG_W{1'b0}};
      square_tag <= {TAG_W{1'b0}};
      power_tag  <= {TAG_W{1'b0}};
      acc_done   <= 1'b0;
      acc_bank   <= 1'b0;
    end else begin
      front_tag[0] <= in_tag & keep;
      for (stage = 1; stage < FRONT; stage = stage + 1)
      front_tag[stage] <= front_tag[stage-1] & keep;
      back_tag[0] <= front_tag[FRONT-1] & keep;
      for (stage = 1; stage < BACK; stage = stage + 1) back_tag[stage] <= back_tag[stage-1] & keep;
      sum_tag    <= back_tag[BACK-1] & keep;
      value_tag  <= sum_tag & keep;
      square_tag <= value_tag & keep;
      power_tag  <= square_tag & keep;
      acc_done   <= power_tag[0] && power_tag[1] && power_tag[2] && power_tag[4] && !flush;
      acc_bank   <= power_tag[5];
    end
  end

  // tone products, polarization sum
  wire [2*SUM_W*SLOTS-1:0] tone;

  genvar slot, pol, cand;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : gen_slot
      wire signed [BIN_W-1:0] tone_re[0:1];
      wire signed [BIN_W-1:0] tone_im[0:1];

      for (pol = 0; pol < 2; pol = pol + 1) begin : gen_pol
        wire [63:0] pair = (pol == 0) ? scan_band_x[64*slot+:64] : scan_band_y[64*slot+:64];
        wire signed [BIN_W-1:0] u_re = pair[BIN_W-1:0];
        wire signed [BIN_W-1:0] u_im = pair[2*BIN_W-1:BIN_W];
        wire signed [BIN_W-1:0] v_re = pair[32+BIN_W-1:32];
        wire signed [BIN_W-1:0] v_im = pair[32+2*BIN_W-1:32+BIN_W];

        reg signed [2*BIN_W-1:0] prod_rr;
        reg signed [2*BIN_W-1:0] prod_ii;
        reg signed [2*BIN_W-1:0] prod_ir;
        reg signed [2*BIN_W-1:0] prod_ri;
        reg signed [2*BIN_W:0] full_re;
        reg signed [2*BIN_W:0] full_im;
        reg signed [BIN_W-1:0] round_re;
        reg signed [BIN_W-1:0] round_im;
        wire signed [BIN_W-1:0] sat_re;
        wire signed [BIN_W-1:0] sat_im;

        always @(posedge clk) begin
          prod_rr  <= u_re * v_re;
          prod_ii  <= u_im * v_im;
          prod_ir  <= u_im * v_re;
          prod_ri  <= u_re * v_im;
          full_re  <= prod_rr + prod_ii;
          full_im  <= prod_ir - prod_ri;
          round_re <= sat_re;
          round_im <= sat_im;
        end

        ldb_round_sat #(
            .IN_W (2 * BIN_W + 1),
            .SHIFT(TONE_SHIFT),
            .OUT_W(BIN_W)
        ) u_round_re (
            .din (full_re),
            .dout(sat_re)
        );

        ldb_round_sat #(
            .IN_W (2 * BIN_W + 1),
            .SHIFT(TONE_SHIFT),
            .OUT_W(BIN_W)
        ) u_round_im (
            .din (full_im),
            .dout(sat_im)
        );

        assign tone_re[pol] = round_re;
        assign tone_im[pol] = round_im;
      end

      reg signed [SUM_W-1:0] both_re;
      reg signed [SUM_W-1:0] both_im;

      always @(posedge clk) begin
        both_re <= tone_re[0] + tone_re[1];
        both_im <= tone_im[0] + tone_im[1];
      end

      assign tone[2*SUM_W*slot+:2*SUM_W] = {both_im, both_re};
    end
  endgenerate

  // per candidate: correlation, block sum, power, accumulation
  // The ramp selects reach every term from a registered tree of copies fed two stages early, so that
  // no register drives more than one term. A flush clears only the tags, which also void the terms.
  wire [2*CANDS*SLOTS-1:0] corr_select;

  ldb_fanout #(
      .WIDTH (2),
      .LEAVES(CANDS * SLOTS),
      .DEPTH (2)
  ) u_select_fanout (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({front_tag[FRONT-3][5], front_tag[FRONT-3][1]}),
      .dout (corr_select)
  );
  wire tree_first = back_tag[BACK-1][0] && !back_tag[BACK-1][1];
  wire acc_add = power_tag[0] && power_tag[1] && power_tag[2];
  wire acc_clear = power_tag[3];

  generate
    for (cand = 0; cand < CANDS; cand = cand + 1) begin : gen_cand
      wire [TERM_W*SLOTS-1:0] terms_re;
      wire [TERM_W*SLOTS-1:0] terms_im;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : gen_term
        localparam integer EVEN = DELTAS * cand + 2 * slot;

        wire corr_half = corr_select[2*(SLOTS*cand+slot)];
        wire corr_bank = corr_select[2*(SLOTS*cand+slot)+1];
        wire [23:0] entry0 = corr_half ? ramp0[24*(EVEN+1)+:24] : ramp0[24*EVEN+:24];
        wire [23:0] entry1 = corr_half ? ramp1[24*(EVEN+1)+:24] : ramp1[24*EVEN+:24];
        wire [23:0] entry = corr_bank ? entry1 : entry0;
        wire signed [COS_W-1:0] c_re = entry[COS_W-1:0];
        wire signed [COS_W-1:0] c_im = entry[2*COS_W-1:COS_W];
        wire signed [SUM_W-1:0] p_re = tone[2*SUM_W*slot+:SUM_W];
        wire signed [SUM_W-1:0] p_im = tone[2*SUM_W*slot+SUM_W+:SUM_W];

        reg signed [SUM_W+COS_W-1:0] prod_rr;
        reg signed [SUM_W+COS_W-1:0] prod_ii;
        reg signed [SUM_W+COS_W-1:0] prod_ri;
        reg signed [SUM_W+COS_W-1:0] prod_ir;
        reg signed [SUM_W+COS_W:0] full_re;
        reg signed [SUM_W+COS_W:0] full_im;
        reg signed [TERM_W-1:0] term_re;
        reg signed [TERM_W-1:0] term_im;
        wire signed [TERM_W-1:0] sat_re;
        wire signed [TERM_W-1:0] sat_im;

        always @(posedge clk) begin
          prod_rr <= p_re * c_re;
          prod_ii <= p_im * c_im;
          prod_ri <= p_re * c_im;
          prod_ir <= p_im * c_re;
          full_re <= prod_rr - prod_ii;
          full_im <= prod_ri + prod_ir;
          term_re <= sat_re;
          term_im <= sat_im;
        end

        ldb_round_sat #(
            .IN_W (SUM_W + COS_W + 1),
            .SHIFT(11),
            .OUT_W(TERM_W)
        ) u_round_re (
            .din (full_re),
            .dout(sat_re)
        );

        ldb_round_sat #(
            .IN_W (SUM_W + COS_W + 1),
            .SHIFT(11),
            .OUT_W(TERM_W)
        ) u_round_im (
            .din (full_im),
            .dout(sat_im)
        );

        assign terms_re[TERM_W*slot+:TERM_W] = term_re;
        assign terms_im[TERM_W*slot+:TERM_W] = term_im;
      end

      wire signed [TREE_W-1:0] tree_re;
      wire signed [TREE_W-1:0] tree_im;

      ldb_tr_tree #(
          .TERMS(SLOTS),
          .IN_W (TERM_W)
      ) u_tree_re (
          .clk  (clk),
          .terms(terms_re),
          .sum  (tree_re)
      );

      ldb_tr_tree #(
          .TERMS(SLOTS),
          .IN_W (TERM_W)
      ) u_tree_im (
          .clk  (clk),
          .terms(terms_im),
          .sum  (tree_im)
      );

      // clock 0 of a block is held until clock 1 arrives
      reg signed [TREE_W-1:0] first_re;
      reg signed [TREE_W-1:0] first_im;
      reg signed [BLOCK_W-1:0] block_re;
      reg signed [BLOCK_W-1:0] block_im;
      reg signed [TERM_W-1:0] value_re;
      reg signed [TERM_W-1:0] value_im;
      // the square of a symmetric 16-bit value stays below 2^30
      /* verilator lint_off UNUSEDSIGNAL */
      reg [2*TERM_W-1:0] square_re;
      reg [2*TERM_W-1:0] square_im;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [POWER_W-1:0] power;
      reg [ACC_W-1:0] acc;
      wire signed [TERM_W-1:0] block_sat_re;
      wire signed [TERM_W-1:0] block_sat_im;

      always @(posedge clk) begin
        if (tree_first) begin
          first_re <= tree_re;
          first_im <= tree_im;
        end
        block_re  <= first_re + tree_re;
        block_im  <= first_im + tree_im;
        value_re  <= block_sat_re;
        value_im  <= block_sat_im;
        square_re <= value_re * value_re;
        square_im <= value_im * value_im;
        power     <= square_re[POWER_W-1:0] + square_im[POWER_W-1:0];
        if (acc_add) begin
          acc <= (acc_clear ? {ACC_W{1'b0}} : acc) + {{(ACC_W - POWER_W) {1'b0}}, power};
        end
      end

      ldb_round_sat #(
          .IN_W (BLOCK_W),
          .SHIFT(BLOCK_SHIFT),
          .OUT_W(TERM_W)
      ) u_block_re (
          .din (block_re),
          .dout(block_sat_re)
      );

      ldb_round_sat #(
          .IN_W (BLOCK_W),
          .SHIFT(BLOCK_SHIFT),
          .OUT_W(TERM_W)
      ) u_block_im (
          .din (block_im),
          .dout(block_sat_im)
      );

      assign acc_out[ACC_W*cand+:ACC_W] = acc;
    end
  endgenerate

endmodule

`default_nettype wire
