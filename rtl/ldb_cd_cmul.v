`default_nettype none

module ldb_cd_cmul #(
    parameter integer A_W   = 16,
    parameter integer B_W   = 12,
    parameter integer SHIFT = 10
) (
    input  wire                    clk,
    input  wire        [2*A_W-1:0] a,
    input  wire signed [  B_W-1:0] b_re,
    input  wire signed [  B_W-1:0] b_im,
    output reg         [2*A_W-1:0] p
);

  localparam integer PROD_W = A_W + B_W;
  localparam integer SUM_W = PROD_W + 1;

  wire signed [A_W-1:0] a_re = a[A_W-1:0];
  wire signed [A_W-1:0] a_im = a[2*A_W-1:A_W];

  reg signed [PROD_W-1:0] prod_rr;
  reg signed [PROD_W-1:0] prod_ii;
  reg signed [PROD_W-1:0] prod_ri;
  reg signed [PROD_W-1:0] prod_ir;

  // products
  always @(posedge clk) begin
    prod_rr <= a_re * b_re;
    prod_ii <= a_im * b_im;
    prod_ri <= a_re * b_im;
    prod_ir <= a_im * b_re;
  end

  // sums and rounding
  wire signed [SUM_W-1:0] sum_re = prod_rr - prod_ii;
  wire signed [SUM_W-1:0] sum_im = prod_ri + prod_ir;
  wire signed [  A_W-1:0] round_re;
  wire signed [  A_W-1:0] round_im;

  ldb_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(A_W)
  ) u_round_re (
      .din (sum_re),
      .dout(round_re)
  );

  ldb_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(A_W)
  ) u_round_im (
      .din (sum_im),
      .dout(round_im)
  );

  always @(posedge clk) p <= {round_im, round_re};

endmodule

`default_nettype wire
