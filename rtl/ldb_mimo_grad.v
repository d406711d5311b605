`default_nettype none

module ldb_mimo_grad (
    clk,
    advance,
    err,
    smp,
    mu_half,
    mu_shift,
    delta_re,
    delta_im
);

  parameter integer UPD = 16;

  localparam integer ERR_W = 16;
  localparam integer SMP_W = 10;
  localparam integer PROD_W = ERR_W + SMP_W;
  localparam integer LEVELS = 5;
  localparam integer GRAD_W = PROD_W + LEVELS;
  localparam integer DELTA_W = 24;

  localparam signed [GRAD_W-1:0] DELTA_MAX = (1 << (DELTA_W - 1)) - 1;
  localparam signed [GRAD_W-1:0] DELTA_MIN = -DELTA_MAX;

  input wire clk;
  input wire advance;
  input wire [2*ERR_W*UPD-1:0] err;
  input wire [2*SMP_W*UPD-1:0] smp;
  input wire [3:0] mu_half;
  input wire [3:0] mu_shift;
  output reg signed [DELTA_W-1:0] delta_re;
  output reg signed [DELTA_W-1:0] delta_im;

  // products e times conj(s), real terms at 2k and 2k+1, the e_re*s_im term subtracted in the tree
  wire [2*UPD*PROD_W-1:0] re_terms;
  wire [2*UPD*PROD_W-1:0] im_terms;
  genvar sym;

  generate
    for (sym = 0; sym < UPD; sym = sym + 1) begin : g_sym
      wire signed [ERR_W-1:0] e_re = err[2*ERR_W*sym+:ERR_W];
      wire signed [ERR_W-1:0] e_im = err[2*ERR_W*sym+ERR_W+:ERR_W];
      wire signed [SMP_W-1:0] s_re = smp[2*SMP_W*sym+:SMP_W];
      wire signed [SMP_W-1:0] s_im = smp[2*SMP_W*sym+SMP_W+:SMP_W];
      reg signed [PROD_W-1:0] rr, ii, ir, ri;

      always @(posedge clk) begin
        if (advance) begin
          rr <= e_re * s_re;
          ii <= e_im * s_im;
          ir <= e_im * s_re;
          ri <= e_re * s_im;
        end
      end

      assign re_terms[PROD_W*2*sym+:2*PROD_W] = {ii, rr};
      assign im_terms[PROD_W*2*sym+:2*PROD_W] = {ri, ir};
    end
  endgenerate

  // sums, with the rounding half of the step at the last level
  wire signed [GRAD_W-1:0] grad_re, grad_im;
  wire [GRAD_W-1:0] half =
      (mu_half == 4'd0) ? {GRAD_W{1'b0}} : ({{(GRAD_W - 1) {1'b0}}, 1'b1} << (mu_half - 4'd1));

  ldb_mimo_tree #(
      .N     (2 * UPD),
      .IN_W  (PROD_W),
      .LEVELS(LEVELS)
  ) u_tree_re (
      .clk    (clk),
      .advance(advance),
      .terms  (re_terms),
      .half   (half),
      .sum    (grad_re)
  );

  ldb_mimo_tree #(
      .N      (2 * UPD),
      .IN_W   (PROD_W),
      .LEVELS (LEVELS),
      .SUB_ODD(1)
  ) u_tree_im (
      .clk    (clk),
      .advance(advance),
      .terms  (im_terms),
      .half   (half),
      .sum    (grad_im)
  );

  // step and limit
  wire signed [GRAD_W-1:0] shifted_re = grad_re >>> mu_shift;
  wire signed [GRAD_W-1:0] shifted_im = grad_im >>> mu_shift;

  always @(posedge clk) begin
    if (advance) begin
      delta_re <= limit(shifted_re);
      delta_im <= limit(shifted_im);
    end
  end

  function [DELTA_W-1:0] limit;
    input signed [GRAD_W-1:0] value;
    begin
      if (value > DELTA_MAX) limit = DELTA_MAX[DELTA_W-1:0];
      else if (value < DELTA_MIN) limit = DELTA_MIN[DELTA_W-1:0];
      else limit = value[DELTA_W-1:0];
    end
  endfunction

endmodule

`default_nettype wire
