`default_nettype none

module ldb_cmul #(
    parameter integer A_W    = 16,
    parameter integer B_W    = 16,
    parameter integer OUT_W  = 16,
    parameter integer SHIFT  = 15,
    parameter integer CONJ_B = 0
) (
    input  wire                    clk,
    input  wire signed [  A_W-1:0] a_re,
    input  wire signed [  A_W-1:0] a_im,
    input  wire signed [  B_W-1:0] b_re,
    input  wire signed [  B_W-1:0] b_im,
    output reg signed  [OUT_W-1:0] p_re,
    output reg signed  [OUT_W-1:0] p_im
);

  localparam integer PROD_W = A_W + B_W;
  localparam integer SUM_W = PROD_W + 1;

  reg signed  [PROD_W-1:0] re_re_q;
  reg signed  [PROD_W-1:0] im_im_q;
  reg signed  [PROD_W-1:0] re_im_q;
  reg signed  [PROD_W-1:0] im_re_q;
  reg signed  [ SUM_W-1:0] sum_re_q;
  reg signed  [ SUM_W-1:0] sum_im_q;
  wire signed [ OUT_W-1:0] round_re;
  wire signed [ OUT_W-1:0] round_im;

  // products
  always @(posedge clk) begin
    re_re_q <= a_re * b_re;
    im_im_q <= a_im * b_im;
    re_im_q <= a_re * b_im;
    im_re_q <= a_im * b_re;
  end

  // sums
  always @(posedge clk) begin
    if (CONJ_B != 0) begin
      sum_re_q <= re_re_q + im_im_q;
      sum_im_q <= im_re_q - re_im_q;
    end else begin
      sum_re_q <= re_re_q - im_im_q;
      sum_im_q <= im_re_q + re_im_q;
    end
  end

  ldb_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(OUT_W)
  ) u_round_re (
      .din (sum_re_q),
      .dout(round_re)
  );

  ldb_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(OUT_W)
  ) u_round_im (
      .din (sum_im_q),
      .dout(round_im)
  );

  always @(posedge clk) begin
    p_re <= round_re;
    p_im <= round_im;
  end

endmodule

`default_nettype wire
