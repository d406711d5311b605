`default_nettype none

module ldb_mimo_bin (
    clk,
    advance,
    taps,
    bin_resp
);

  parameter integer LANES = 256;
  // 0 for the bin at +1/8 of the sample rate, 1 for the bin at -1/8
  parameter integer CONJ = 0;

  `include "ldb_params.vh"
  `include "ldb_mimo_params.vh"

  localparam integer FILTER_W = 2 * MIMO_TAP_W * MIMO_NTAPS;
  localparam integer ODD_TERMS = 16;
  localparam integer EVEN_TERMS = 8;
  localparam integer ODD_W = MIMO_TAP_W + 4;
  localparam integer EVEN_W = MIMO_TAP_W + 3;
  localparam integer LOW_W = 10;
  localparam integer HIGH_W = ODD_W - LOW_W;
  localparam integer ROOT_W = 16;
  localparam integer HIGH_PROD_W = HIGH_W + ROOT_W;
  localparam integer LOW_PROD_W = LOW_W + ROOT_W;
  localparam integer JOIN_W = HIGH_PROD_W + LOW_W + 1;
  localparam integer ROOT_SHIFT = 15;
  localparam integer RESP_W = ODD_W + 1;
  localparam integer ODD_PAIRS = ODD_TERMS / 2;
  localparam integer EVEN_PAIRS = EVEN_TERMS / 2;

  // 1/sqrt(2) in 2^-15
  localparam signed [ROOT_W-1:0] HALF_ROOT = 16'sd23170;

  input wire clk;
  input wire advance;
  input wire [FILTER_W-1:0] taps;
  output reg [2*RESP_W-1:0] bin_resp;

  // Sign of the weight that a tap part carries into one part of the response, from the tap
  // angle in eighths of a turn. The O weights are taken at sqrt(2) times their size.
  function integer weight;
    input integer tap;
    input integer tap_part;
    input integer resp_part;
    integer angle, cosine, sine;
    begin
      angle = ((CONJ != 0) ? tap - MIMO_CENTRE : MIMO_CENTRE - tap) & 7;
      cosine = (angle == 2 || angle == 6) ? 0 : (angle >= 3 && angle <= 5) ? -1 : 1;
      sine = (angle == 0 || angle == 4) ? 0 : (angle <= 3) ? 1 : -1;
      if (tap_part == resp_part) weight = cosine;
      else if (resp_part == 1) weight = sine;
      else weight = -sine;
    end
  endfunction

  // tap parts in tree order, real part of the response low
  wire [2*ODD_TERMS*MIMO_TAP_W-1:0] bin_odd_terms;
  wire [2*EVEN_TERMS*MIMO_TAP_W-1:0] bin_even_terms;
  genvar resp_part, pair;

  // Each tree pair takes taps j and j+4, whose weights are opposite, with the positive one
  // first because the tree subtracts the second. Tap 15 does not exist and reads as zero.
  generate
    for (resp_part = 0; resp_part < 2; resp_part = resp_part + 1) begin : g_part
      for (pair = 0; pair < ODD_PAIRS; pair = pair + 1) begin : g_odd
        localparam integer TAP_PART = pair / 4;
        localparam integer TAP = 2 * (pair % 2) + 8 * ((pair / 2) % 2);
        localparam integer PLUS = (weight(TAP, TAP_PART, resp_part) > 0) ? TAP : TAP + 4;
        localparam integer MINUS = (weight(TAP, TAP_PART, resp_part) > 0) ? TAP + 4 : TAP;
        localparam integer SLOT = ODD_TERMS * resp_part + 2 * pair;

        assign bin_odd_terms[MIMO_TAP_W*SLOT+:MIMO_TAP_W] =
            taps[MIMO_TAP_W*(2*PLUS+TAP_PART)+:MIMO_TAP_W];
        assign bin_odd_terms[MIMO_TAP_W*(SLOT+1)+:MIMO_TAP_W] =
            taps[MIMO_TAP_W*(2*MINUS+TAP_PART)+:MIMO_TAP_W];
      end

      // a weight of +-1 takes the same part of the tap, +-i the other part
      for (pair = 0; pair < EVEN_PAIRS; pair = pair + 1) begin : g_even
        localparam integer TAP = 1 + 2 * (pair % 2) + 8 * (pair / 2);
        localparam integer TAP_PART = (weight(TAP, resp_part, resp_part) != 0) ?
            resp_part : 1 - resp_part;
        localparam integer PLUS = (weight(TAP, TAP_PART, resp_part) > 0) ? TAP : TAP + 4;
        localparam integer MINUS = (weight(TAP, TAP_PART, resp_part) > 0) ? TAP + 4 : TAP;
        localparam integer SLOT = EVEN_TERMS * resp_part + 2 * pair;

        if (PLUS < MIMO_NTAPS) begin : g_plus_tap
          assign bin_even_terms[MIMO_TAP_W*SLOT+:MIMO_TAP_W] =
              taps[MIMO_TAP_W*(2*PLUS+TAP_PART)+:MIMO_TAP_W];
        end else begin : g_plus_zero
          assign bin_even_terms[MIMO_TAP_W*SLOT+:MIMO_TAP_W] = {MIMO_TAP_W{1'b0}};
        end

        if (MINUS < MIMO_NTAPS) begin : g_minus_tap
          assign bin_even_terms[MIMO_TAP_W*(SLOT+1)+:MIMO_TAP_W] =
              taps[MIMO_TAP_W*(2*MINUS+TAP_PART)+:MIMO_TAP_W];
        end else begin : g_minus_zero
          assign bin_even_terms[MIMO_TAP_W*(SLOT+1)+:MIMO_TAP_W] = {MIMO_TAP_W{1'b0}};
        end
      end
    end
  endgenerate

  // O sum over the even taps, E sum over the odd taps
  wire [ODD_W-1:0] bin_odd_re, bin_odd_im;
  wire [EVEN_W-1:0] bin_even_re, bin_even_im;

  ldb_mimo_tree #(
      .N      (ODD_TERMS),
      .IN_W   (MIMO_TAP_W),
      .LEVELS (4),
      .SUB_ODD(1)
  ) u_odd_re (
      .clk    (clk),
      .advance(advance),
      .terms  (bin_odd_terms[0+:ODD_TERMS*MIMO_TAP_W]),
      .half   ({ODD_W{1'b0}}),
      .sum    (bin_odd_re)
  );

  ldb_mimo_tree #(
      .N      (ODD_TERMS),
      .IN_W   (MIMO_TAP_W),
      .LEVELS (4),
      .SUB_ODD(1)
  ) u_odd_im (
      .clk    (clk),
      .advance(advance),
      .terms  (bin_odd_terms[ODD_TERMS*MIMO_TAP_W+:ODD_TERMS*MIMO_TAP_W]),
      .half   ({ODD_W{1'b0}}),
      .sum    (bin_odd_im)
  );

  ldb_mimo_tree #(
      .N      (EVEN_TERMS),
      .IN_W   (MIMO_TAP_W),
      .LEVELS (3),
      .SUB_ODD(1)
  ) u_even_re (
      .clk    (clk),
      .advance(advance),
      .terms  (bin_even_terms[0+:EVEN_TERMS*MIMO_TAP_W]),
      .half   ({EVEN_W{1'b0}}),
      .sum    (bin_even_re)
  );

  ldb_mimo_tree #(
      .N      (EVEN_TERMS),
      .IN_W   (MIMO_TAP_W),
      .LEVELS (3),
      .SUB_ODD(1)
  ) u_even_im (
      .clk    (clk),
      .advance(advance),
      .terms  (bin_even_terms[EVEN_TERMS*MIMO_TAP_W+:EVEN_TERMS*MIMO_TAP_W]),
      .half   ({EVEN_W{1'b0}}),
      .sum    (bin_even_im)
  );

  // odd sum times 1/sqrt(2) in two products, plus the even sum, at full width
  // The odd sum is split at bit 10 so that each product stays within 16 by 16 bits.
  reg signed [EVEN_W-1:0] bin_even_re_c4, bin_even_im_c4;
  reg signed [EVEN_W-1:0] bin_even_re_c5, bin_even_im_c5;
  reg signed [EVEN_W-1:0] bin_even_re_c6, bin_even_im_c6;
  reg signed [HIGH_PROD_W-1:0] bin_high_re, bin_high_im;
  reg signed [LOW_PROD_W-1:0] bin_low_re, bin_low_im;
  // the low bits of the joined product are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [JOIN_W-1:0] bin_join_re = $signed({bin_high_re, {LOW_W{1'b0}}}) +
      $signed({{(JOIN_W - LOW_PROD_W) {1'b0}}, bin_low_re});
  wire signed [JOIN_W-1:0] bin_join_im = $signed({bin_high_im, {LOW_W{1'b0}}}) +
      $signed({{(JOIN_W - LOW_PROD_W) {1'b0}}, bin_low_im});
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ODD_W-1:0] bin_root_re, bin_root_im;

  wire signed [HIGH_W-1:0] bin_odd_high_re = bin_odd_re[ODD_W-1:LOW_W];
  wire signed [HIGH_W-1:0] bin_odd_high_im = bin_odd_im[ODD_W-1:LOW_W];
  wire signed [LOW_W:0] bin_odd_low_re = {1'b0, bin_odd_re[LOW_W-1:0]};
  wire signed [LOW_W:0] bin_odd_low_im = {1'b0, bin_odd_im[LOW_W-1:0]};

  always @(posedge clk) begin
    if (advance) begin
      bin_even_re_c4 <= bin_even_re;
      bin_even_im_c4 <= bin_even_im;

      bin_high_re <= bin_odd_high_re * HALF_ROOT;
      bin_high_im <= bin_odd_high_im * HALF_ROOT;
      bin_low_re <= bin_odd_low_re * HALF_ROOT;
      bin_low_im <= bin_odd_low_im * HALF_ROOT;
      bin_even_re_c5 <= bin_even_re_c4;
      bin_even_im_c5 <= bin_even_im_c4;

      bin_root_re <= bin_join_re[ROOT_SHIFT+:ODD_W];
      bin_root_im <= bin_join_im[ROOT_SHIFT+:ODD_W];
      bin_even_re_c6 <= bin_even_re_c5;
      bin_even_im_c6 <= bin_even_im_c5;

      bin_resp <= {
        {{(RESP_W - ODD_W) {bin_root_im[ODD_W-1]}}, bin_root_im} + {{(RESP_W - EVEN_W) {bin_even_im_c6[EVEN_W-1]}}, bin_even_im_c6},
        {{(RESP_W - ODD_W) {bin_root_re[ODD_W-1]}}, bin_root_re} + {{(RESP_W - EVEN_W) {bin_even_re_c6[EVEN_W-1]}}, bin_even_re_c6}
      };
    end
  end

endmodule

`default_nettype wire
