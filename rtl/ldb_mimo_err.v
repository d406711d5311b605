`default_nettype none

module ldb_mimo_err (
    clk,
    sym,
    r2,
    ring,
    format,
    err
);

  parameter integer LANES = 256;
  parameter integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;

  `include "ldb_params.vh"
  `include "ldb_mimo_rings.vh"

  localparam integer ERR_W = 16;
  localparam integer POWER_W = 2 * SYM_W;
  localparam integer RHO_W = 21;
  localparam integer RADIUS_W = POWER_W + 2;
  localparam integer PROD_W = SYM_W + ERR_W;

  input wire clk;
  input wire [2*SYM_W*UPD-1:0] sym;
  input wire [19:0] r2;
  input wire ring;
  input wire [1:0] format;
  output wire [2*ERR_W*UPD-1:0] err;

  // radius source, shared by the symbols
  reg ring_e2;
  reg [1:0] format_e2;
  reg [RHO_W-1:0] r2_e2;

  always @(posedge clk) begin
    ring_e2   <= ring;
    format_e2 <= format;
    r2_e2     <= {1'b0, r2};
  end

  genvar k;

  generate
    for (k = 0; k < UPD; k = k + 1) begin : g_sym
      wire signed [SYM_W-1:0] z_re = sym[2*SYM_W*k+:SYM_W];
      wire signed [SYM_W-1:0] z_im = sym[2*SYM_W*k+SYM_W+:SYM_W];
      reg signed [SYM_W-1:0] z_re_e1, z_im_e1, z_re_e2, z_im_e2;
      reg signed [SYM_W-1:0] z_re_e3, z_im_e3, z_re_e4, z_im_e4;
      reg [POWER_W-1:0] square_re_e1, square_im_e1;
      reg [POWER_W-1:0] power_e2, power_e3;
      reg [RHO_W-1:0] rho_e3;
      reg cut_e3;
      reg pull_e3;
      reg signed [ERR_W-1:0] radius_e4;
      reg signed [PROD_W-1:0] prod_re_e5, prod_im_e5;
      reg signed [ERR_W-1:0] err_re_e6, err_im_e6;
      wire signed [RADIUS_W-1:0] radius_wide = $signed(
          {{(RADIUS_W - RHO_W) {1'b0}}, rho_e3}
      ) - $signed(
          {{(RADIUS_W - POWER_W) {1'b0}}, power_e3}
      );
      wire signed [ERR_W-1:0] radius_next;
      wire signed [ERR_W-1:0] err_re_next, err_im_next;

      ldb_round_sat #(
          .IN_W (RADIUS_W),
          .SHIFT(8),
          .OUT_W(ERR_W)
      ) u_radius (
          .din (radius_wide),
          .dout(radius_next)
      );

      ldb_round_sat #(
          .IN_W (PROD_W),
          .SHIFT(10),
          .OUT_W(ERR_W)
      ) u_err_re (
          .din (prod_re_e5),
          .dout(err_re_next)
      );

      ldb_round_sat #(
          .IN_W (PROD_W),
          .SHIFT(10),
          .OUT_W(ERR_W)
      ) u_err_im (
          .din (prod_im_e5),
          .dout(err_im_next)
      );

      always @(posedge clk) begin
        square_re_e1 <= z_re * z_re;
        square_im_e1 <= z_im * z_im;
        z_re_e1 <= z_re;
        z_im_e1 <= z_im;

        power_e2 <= square_re_e1 + square_im_e1;
        z_re_e2 <= z_re_e1;
        z_im_e2 <= z_im_e1;

        rho_e3 <= ring_e2 ? ring_target(format_e2, power_e2) : r2_e2;
        // no 64qam error past the outer ring, where noise alone would pull the scale down
        cut_e3 <= ring_e2 && (format_e2 == FMT_64QAM) && (power_e2 >= CUT64);
        // a fixed inward pull past the 16qam outer ring, so that no scale above nominal is stable
        pull_e3 <= ring_e2 && (format_e2 == FMT_16QAM) && (power_e2 >= CUT16);
        power_e3 <= power_e2;
        z_re_e3 <= z_re_e2;
        z_im_e3 <= z_im_e2;

        if (cut_e3) radius_e4 <= {ERR_W{1'b0}};
        else if (pull_e3) radius_e4 <= PULL16;
        else radius_e4 <= radius_next;
        z_re_e4 <= z_re_e3;
        z_im_e4 <= z_im_e3;

        prod_re_e5 <= z_re_e4 * radius_e4;
        prod_im_e5 <= z_im_e4 * radius_e4;

        err_re_e6 <= err_re_next;
        err_im_e6 <= err_im_next;
      end

      assign err[2*ERR_W*k+:2*ERR_W] = {err_im_e6, err_re_e6};
    end
  endgenerate

  // target of the nearest ring, ties to the outer ring
  function [RHO_W-1:0] ring_target;
    input [1:0] fmt;
    input [POWER_W-1:0] power;
    begin
      case (fmt)
        FMT_16QAM: begin
          if (power >= THR16_1) ring_target = TARGET16_2;
          else if (power >= THR16_0) ring_target = TARGET16_1;
          else ring_target = TARGET16_0;
        end
        FMT_64QAM: begin
          if (power >= THR64_7) ring_target = TARGET64_8;
          else if (power >= THR64_6) ring_target = TARGET64_7;
          else if (power >= THR64_5) ring_target = TARGET64_6;
          else if (power >= THR64_4) ring_target = TARGET64_5;
          else if (power >= THR64_3) ring_target = TARGET64_4;
          else if (power >= THR64_2) ring_target = TARGET64_3;
          else if (power >= THR64_1) ring_target = TARGET64_2;
          else if (power >= THR64_0) ring_target = TARGET64_1;
          else ring_target = TARGET64_0;
        end
        default: ring_target = RING_QPSK;
      endcase
    end
  endfunction

endmodule

`default_nettype wire
