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
  localparam integer ZERO_CODE = 31;

  // 1/sqrt(2) in 2^-15
  localparam signed [15:0] HALF_ROOT = 16'sd23170;

  // Each code picks one tap part (2*tap + part, 31 for zero). The trees subtract every odd
  // entry from the even entry before it.
  localparam [5*ODD_TERMS-1:0] ODD_RE_PLUS = {
    5'd24,
    5'd28,
    5'd8,
    5'd12,
    5'd29,
    5'd21,
    5'd13,
    5'd5,
    5'd25,
    5'd17,
    5'd9,
    5'd1,
    5'd20,
    5'd16,
    5'd4,
    5'd0
  };
  localparam [5*ODD_TERMS-1:0] ODD_IM_PLUS = {
    5'd21,
    5'd29,
    5'd5,
    5'd13,
    5'd25,
    5'd24,
    5'd9,
    5'd8,
    5'd20,
    5'd28,
    5'd4,
    5'd12,
    5'd16,
    5'd17,
    5'd0,
    5'd1
  };
  localparam [5*ODD_TERMS-1:0] ODD_RE_MINUS = {
    5'd20,
    5'd28,
    5'd4,
    5'd12,
    5'd24,
    5'd25,
    5'd8,
    5'd9,
    5'd21,
    5'd29,
    5'd5,
    5'd13,
    5'd17,
    5'd16,
    5'd1,
    5'd0
  };
  localparam [5*ODD_TERMS-1:0] ODD_IM_MINUS = {
    5'd21,
    5'd29,
    5'd5,
    5'd13,
    5'd28,
    5'd20,
    5'd12,
    5'd4,
    5'd25,
    5'd17,
    5'd9,
    5'd1,
    5'd24,
    5'd16,
    5'd8,
    5'd0
  };
  localparam [5*EVEN_TERMS-1:0] EVEN_RE_PLUS = {
    5'd22, 5'd31, 5'd27, 5'd19, 5'd11, 5'd3, 5'd6, 5'd14
  };
  localparam [5*EVEN_TERMS-1:0] EVEN_IM_PLUS = {
    5'd23, 5'd31, 5'd7, 5'd26, 5'd18, 5'd10, 5'd2, 5'd15
  };
  localparam [5*EVEN_TERMS-1:0] EVEN_RE_MINUS = {
    5'd22, 5'd31, 5'd6, 5'd27, 5'd19, 5'd11, 5'd3, 5'd14
  };
  localparam [5*EVEN_TERMS-1:0] EVEN_IM_MINUS = {
    5'd26, 5'd31, 5'd10, 5'd18, 5'd23, 5'd2, 5'd7, 5'd15
  };

  localparam [5*ODD_TERMS-1:0] ODD_RE = (CONJ != 0) ? ODD_RE_MINUS : ODD_RE_PLUS;
  localparam [5*ODD_TERMS-1:0] ODD_IM = (CONJ != 0) ? ODD_IM_MINUS : ODD_IM_PLUS;
  localparam [5*EVEN_TERMS-1:0] EVEN_RE = (CONJ != 0) ? EVEN_RE_MINUS : EVEN_RE_PLUS;
  localparam [5*EVEN_TERMS-1:0] EVEN_IM = (CONJ != 0) ? EVEN_IM_MINUS : EVEN_IM_PLUS;

  input wire clk;
  input wire advance;
  input wire [FILTER_W-1:0] taps;
  output reg [2*MIMO_TAP_W-1:0] bin_resp;

  // tap parts in tree order
  wire [ODD_TERMS*MIMO_TAP_W-1:0] bin_odd_re_terms, bin_odd_im_terms;
  wire [EVEN_TERMS*MIMO_TAP_W-1:0] bin_even_re_terms, bin_even_im_terms;
  genvar term;

  generate
    for (term = 0; term < ODD_TERMS; term = term + 1) begin : g_odd
      localparam integer RE_CODE = {27'd0, ODD_RE[5*term+:5]};
      localparam integer IM_CODE = {27'd0, ODD_IM[5*term+:5]};
      assign bin_odd_re_terms[MIMO_TAP_W*term+:MIMO_TAP_W] = taps[MIMO_TAP_W*RE_CODE+:MIMO_TAP_W];
      assign bin_odd_im_terms[MIMO_TAP_W*term+:MIMO_TAP_W] = taps[MIMO_TAP_W*IM_CODE+:MIMO_TAP_W];
    end

    for (term = 0; term < EVEN_TERMS; term = term + 1) begin : g_even
      localparam integer RE_CODE = {27'd0, EVEN_RE[5*term+:5]};
      localparam integer IM_CODE = {27'd0, EVEN_IM[5*term+:5]};
      if (RE_CODE == ZERO_CODE) begin : g_re_zero
        assign bin_even_re_terms[MIMO_TAP_W*term+:MIMO_TAP_W] = {MIMO_TAP_W{1'b0}};
      end else begin : g_re_tap
        assign bin_even_re_terms[MIMO_TAP_W*term+:MIMO_TAP_W] = taps[MIMO_TAP_W*RE_CODE+:MIMO_TAP_W];
      end
      if (IM_CODE == ZERO_CODE) begin : g_im_zero
        assign bin_even_im_terms[MIMO_TAP_W*term+:MIMO_TAP_W] = {MIMO_TAP_W{1'b0}};
      end else begin : g_im_tap
        assign bin_even_im_terms[MIMO_TAP_W*term+:MIMO_TAP_W] = taps[MIMO_TAP_W*IM_CODE+:MIMO_TAP_W];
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
      .terms  (bin_odd_re_terms),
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
      .terms  (bin_odd_im_terms),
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
      .terms  (bin_even_re_terms),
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
      .terms  (bin_even_im_terms),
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
