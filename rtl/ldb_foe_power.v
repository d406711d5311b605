`default_nettype none

module ldb_foe_power (
    clk,
    advance,
    sym,
    prev,
    power_re,
    power_im
);

  localparam integer SYM_W = 12;
  localparam integer DIFF_PROD_W = 2 * SYM_W;
  localparam integer DIFF_W = 16;
  localparam integer DIFF_SHIFT = 8;
  localparam integer SQUARE_PROD_W = 2 * DIFF_W;
  localparam integer SQUARE_W = 16;
  localparam integer POWER_W = 20;

  input wire clk;
  input wire advance;
  input wire [2*SYM_W-1:0] sym;
  input wire [2*SYM_W-1:0] prev;
  output wire [POWER_W-1:0] power_re;
  output wire [POWER_W-1:0] power_im;

  wire signed [SYM_W-1:0] z_re = sym[0+:SYM_W];
  wire signed [SYM_W-1:0] z_im = sym[SYM_W+:SYM_W];
  wire signed [SYM_W-1:0] q_re = prev[0+:SYM_W];
  wire signed [SYM_W-1:0] q_im = prev[SYM_W+:SYM_W];

  // z times conj(q)
  wire signed [DIFF_PROD_W-1:0] zq_rr = z_re * q_re;
  wire signed [DIFF_PROD_W-1:0] zq_ii = z_im * q_im;
  wire signed [DIFF_PROD_W-1:0] zq_ir = z_im * q_re;
  wire signed [DIFF_PROD_W-1:0] zq_ri = z_re * q_im;

  // sums with the rounding half
  localparam signed [DIFF_PROD_W-1:0] DIFF_HALF = 1 <<< (DIFF_SHIFT - 1);
  wire signed [DIFF_W-1:0] diff_re_round, diff_im_round;
  wire [DIFF_SHIFT-1:0] unused_diff_re_frac, unused_diff_im_frac;
  assign {diff_re_round, unused_diff_re_frac} = zq_rr + zq_ii + DIFF_HALF;
  assign {diff_im_round, unused_diff_im_frac} = zq_ir - zq_ri + DIFF_HALF;

  // after rounding only the sum 2^23, from all four inputs at -2048, leaves the 16-bit range,
  // so that one case is saturated and every other result is taken straight from the sum
  localparam signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};
  localparam signed [DIFF_W-1:0] DIFF_MAX = {1'b0, {(DIFF_W - 1) {1'b1}}};
  wire diff_re_sat =
      (z_re == SYM_MIN) && (z_im == SYM_MIN) && (q_re == SYM_MIN) && (q_im == SYM_MIN);
  wire signed [DIFF_W-1:0] diff_re_next = diff_re_sat ? DIFF_MAX : diff_re_round;
  wire signed [DIFF_W-1:0] diff_im_next = diff_im_round;
  reg signed [DIFF_W-1:0] diff_re, diff_im;

  // square
  reg signed [SQUARE_PROD_W-1:0] dd_rr, dd_ii, dd_ri;
  wire signed [SQUARE_PROD_W:0] square_re_wide =
      {dd_rr[SQUARE_PROD_W-1], dd_rr} - {dd_ii[SQUARE_PROD_W-1], dd_ii};
  wire signed [SQUARE_PROD_W:0] square_im_wide = {dd_ri, 1'b0};
  wire signed [SQUARE_W-1:0] square_re_next, square_im_next;
  reg signed [SQUARE_W-1:0] square_re, square_im;

  ldb_round_sat #(
      .IN_W (SQUARE_PROD_W + 1),
      .SHIFT(16),
      .OUT_W(SQUARE_W)
  ) u_square_re (
      .din (square_re_wide),
      .dout(square_re_next)
  );

  ldb_round_sat #(
      .IN_W (SQUARE_PROD_W + 1),
      .SHIFT(16),
      .OUT_W(SQUARE_W)
  ) u_square_im (
      .din (square_im_wide),
      .dout(square_im_next)
  );

  // fourth power
  reg signed [SQUARE_PROD_W-1:0] ss_rr, ss_ii, ss_ri;
  wire signed [SQUARE_PROD_W:0] fourth_re_wide =
      {ss_rr[SQUARE_PROD_W-1], ss_rr} - {ss_ii[SQUARE_PROD_W-1], ss_ii};
  wire signed [SQUARE_PROD_W:0] fourth_im_wide = {ss_ri, 1'b0};
  wire signed [POWER_W-1:0] fourth_re_next, fourth_im_next;
  reg signed [POWER_W-1:0] fourth_re, fourth_im;

  ldb_round_sat #(
      .IN_W (SQUARE_PROD_W + 1),
      .SHIFT(4),
      .OUT_W(POWER_W)
  ) u_fourth_re (
      .din (fourth_re_wide),
      .dout(fourth_re_next)
  );

  ldb_round_sat #(
      .IN_W (SQUARE_PROD_W + 1),
      .SHIFT(4),
      .OUT_W(POWER_W)
  ) u_fourth_im (
      .din (fourth_im_wide),
      .dout(fourth_im_next)
  );

  always @(posedge clk) begin
    if (advance) begin
      diff_re <= diff_re_next;
      diff_im <= diff_im_next;
      dd_rr <= diff_re * diff_re;
      dd_ii <= diff_im * diff_im;
      dd_ri <= diff_re * diff_im;
      square_re <= square_re_next;
      square_im <= square_im_next;
      ss_rr <= square_re * square_re;
      ss_ii <= square_im * square_im;
      ss_ri <= square_re * square_im;
      fourth_re <= fourth_re_next;
      fourth_im <= fourth_im_next;
    end
  end

  assign power_re = fourth_re;
  assign power_im = fourth_im;

endmodule

`default_nettype wire
