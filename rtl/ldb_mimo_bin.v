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
  localparam integer SCALED_W = 16;
  localparam integer PROD_W = SCALED_W + 16;
  localparam integer SUM_W = ODD_W + 1;
  localparam integer ODD_PAIRS = ODD_TERMS / 2;
  localparam integer EVEN_PAIRS = EVEN_TERMS / 2;

  // 1/sqrt(2) in 2^-15
  localparam signed [15:0] HALF_ROOT = 16'sd23170;

  input wire clk;
  input wire advance;
  input wire [FILTER_W-1:0] taps;
  output reg [2*MIMO_TAP_W-1:0] bin_resp;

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
  // the even sums lose their low bit in the halving
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVEN_W-1:0] bin_even_re, bin_even_im;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // even sum halved, odd sum times 1/sqrt(2)
  reg signed [EVEN_W-2:0] bin_even_re_c4, bin_even_im_c4;
  // the low bits of the product are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PROD_W-1:0] bin_prod_re, bin_prod_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [EVEN_W-2:0] bin_half_re, bin_half_im;
  reg signed [SUM_W-1:0] bin_sum_re, bin_sum_im;
  wire signed [SCALED_W-1:0] bin_scaled_re = {bin_odd_re[ODD_W-1], bin_odd_re[ODD_W-1:5]};
  wire signed [SCALED_W-1:0] bin_scaled_im = {bin_odd_im[ODD_W-1], bin_odd_im[ODD_W-1:5]};

  wire signed [SUM_W-1:0] bin_part_re = bin_prod_re[PROD_W-1:11];
  wire signed [SUM_W-1:0] bin_part_im = bin_prod_im[PROD_W-1:11];
  wire [MIMO_TAP_W-1:0] bin_limit_re, bin_limit_im;

  ldb_floor_sat #(
      .IN_W (SUM_W),
      .SHIFT(0),
      .OUT_W(MIMO_TAP_W)
  ) u_limit_re (
      .din (bin_sum_re),
      .dout(bin_limit_re)
  );

  ldb_floor_sat #(
      .IN_W (SUM_W),
      .SHIFT(0),
      .OUT_W(MIMO_TAP_W)
  ) u_limit_im (
      .din (bin_sum_im),
      .dout(bin_limit_im)
  );

  always @(posedge clk) begin
    if (advance) begin
      bin_even_re_c4 <= bin_even_re[EVEN_W-1:1];
      bin_even_im_c4 <= bin_even_im[EVEN_W-1:1];

      bin_prod_re <= bin_scaled_re * HALF_ROOT;
      bin_prod_im <= bin_scaled_im * HALF_ROOT;
      bin_half_re <= bin_even_re_c4;
      bin_half_im <= bin_even_im_c4;

      bin_sum_re <= {{(SUM_W - EVEN_W + 1) {bin_half_re[EVEN_W-2]}}, bin_half_re} + bin_part_re;
      bin_sum_im <= {{(SUM_W - EVEN_W + 1) {bin_half_im[EVEN_W-2]}}, bin_half_im} + bin_part_im;

      bin_resp <= {bin_limit_im, bin_limit_re};
    end
  end

endmodule

`default_nettype wire
