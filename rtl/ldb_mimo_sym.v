`default_nettype none

module ldb_mimo_sym (
    clk,
    win_x,
    win_y,
    taps,
    sym_x,
    sym_y
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"
  `include "ldb_mimo_params.vh"

  localparam integer WIN_W = 2 * SMP_W * MIMO_NTAPS;
  localparam integer PROD_W = SMP_W + MIMO_TAP_W;
  localparam integer TERMS = 4 * MIMO_NTAPS;
  localparam integer LEVELS = 6;
  localparam integer ACC_W = PROD_W + LEVELS;
  localparam integer OUT_SHIFT = 11;

  localparam [ACC_W-1:0] HALF = 1 << (OUT_SHIFT - 1);
  localparam signed [ACC_W-1:0] SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam signed [ACC_W-1:0] SYM_MIN = -SYM_MAX;

  input wire clk;
  input wire [WIN_W-1:0] win_x;
  input wire [WIN_W-1:0] win_y;
  input wire [MIMO_TAP_BUS_W-1:0] taps;
  output wire [2*SYM_W-1:0] sym_x;
  output wire [2*SYM_W-1:0] sym_y;

  genvar out_pol, in_pol, tap;

  generate
    for (out_pol = 0; out_pol < 2; out_pol = out_pol + 1) begin : g_out
      wire [TERMS*PROD_W-1:0] re_terms;
      wire [TERMS*PROD_W-1:0] im_terms;

      // products, tap j on window sample 14 - j
      for (in_pol = 0; in_pol < 2; in_pol = in_pol + 1) begin : g_in
        wire [WIN_W-1:0] win = (in_pol == 0) ? win_x : win_y;

        for (tap = 0; tap < MIMO_NTAPS; tap = tap + 1) begin : g_tap
          localparam integer SLOT = (out_pol * 2 + in_pol) * MIMO_NTAPS + tap;
          localparam integer TERM = 2 * (in_pol * MIMO_NTAPS + tap);

          wire signed [SMP_W-1:0] s_re = win[2*SMP_W*(MIMO_NTAPS-1-tap)+:SMP_W];
          wire signed [SMP_W-1:0] s_im = win[2*SMP_W*(MIMO_NTAPS-1-tap)+SMP_W+:SMP_W];
          wire signed [MIMO_TAP_W-1:0] h_re = taps[2*MIMO_TAP_W*SLOT+:MIMO_TAP_W];
          wire signed [MIMO_TAP_W-1:0] h_im = taps[2*MIMO_TAP_W*SLOT+MIMO_TAP_W+:MIMO_TAP_W];
          reg signed [PROD_W-1:0] rr, ii_neg, ri, ir;

          always @(posedge clk) begin
            rr <= s_re * h_re;
            ii_neg <= -(s_im * h_im);
            ri <= s_re * h_im;
            ir <= s_im * h_re;
          end

          assign re_terms[PROD_W*TERM+:2*PROD_W] = {ii_neg, rr};
          assign im_terms[PROD_W*TERM+:2*PROD_W] = {ir, ri};
        end
      end

      // sums, with the rounding half at the last level
      wire signed [ACC_W-1:0] acc_re, acc_im;

      ldb_mimo_tree #(
          .N     (TERMS),
          .IN_W  (PROD_W),
          .LEVELS(LEVELS)
      ) u_tree_re (
          .clk    (clk),
          .advance(1'b1),
          .terms  (re_terms),
          .half   (HALF),
          .sum    (acc_re)
      );

      ldb_mimo_tree #(
          .N     (TERMS),
          .IN_W  (PROD_W),
          .LEVELS(LEVELS)
      ) u_tree_im (
          .clk    (clk),
          .advance(1'b1),
          .terms  (im_terms),
          .half   (HALF),
          .sum    (acc_im)
      );

      // shift and saturate
      reg [2*SYM_W-1:0] sym;

      always @(posedge clk) begin
        sym <= {saturate(acc_im >>> OUT_SHIFT), saturate(acc_re >>> OUT_SHIFT)};
      end

      if (out_pol == 0) begin : g_x
        assign sym_x = sym;
      end else begin : g_y
        assign sym_y = sym;
      end
    end
  endgenerate

  function [SYM_W-1:0] saturate;
    input signed [ACC_W-1:0] value;
    begin
      if (value > SYM_MAX) saturate = SYM_MAX[SYM_W-1:0];
      else if (value < SYM_MIN) saturate = SYM_MIN[SYM_W-1:0];
      else saturate = value[SYM_W-1:0];
    end
  endfunction

endmodule

`default_nettype wire
