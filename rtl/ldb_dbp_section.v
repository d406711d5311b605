`default_nettype none

module ldb_dbp_section (
    clk,
    rst_n,
    commit_now,
    sh_bypass,
    sh_taylor2,
    sh_smooth_en,
    sh_taps,
    sh_gamma,
    sh_smooth,
    sh_coef,
    sec_x_in,
    sec_y_in,
    sec_valid_in,
    sec_token_in,
    sec_x_out,
    sec_y_out,
    sec_valid_out,
    sec_token_out
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"

  localparam integer TAPS_W = 5;
  localparam integer GAMMA_W = 16;
  localparam integer SMOOTH_W = 30;
  localparam integer SEC_COEF_W = 13 * 20;

  input wire clk;
  input wire rst_n;
  input wire commit_now;
  input wire sh_bypass;
  input wire sh_taylor2;
  input wire sh_smooth_en;
  input wire [TAPS_W-1:0] sh_taps;
  input wire [GAMMA_W-1:0] sh_gamma;
  input wire [SMOOTH_W-1:0] sh_smooth;
  input wire [SEC_COEF_W-1:0] sh_coef;
  input wire [SMP_BUS_W-1:0] sec_x_in;
  input wire [SMP_BUS_W-1:0] sec_y_in;
  input wire sec_valid_in;
  input wire sec_token_in;
  output wire [SMP_BUS_W-1:0] sec_x_out;
  output wire [SMP_BUS_W-1:0] sec_y_out;
  output wire sec_valid_out;
  output wire sec_token_out;

  wire [SMP_BUS_W-1:0] nl_x;
  wire [SMP_BUS_W-1:0] nl_y;
  wire nl_valid;
  wire nl_token;
  wire nl_valid_ahead;

  ldb_dbp_nl #(
      .LANES(LANES)
  ) u_nl (
      .clk(clk),
      .rst_n(rst_n),
      .commit_now(commit_now),
      .sh_bypass(sh_bypass),
      .sh_taylor2(sh_taylor2),
      .sh_smooth_en(sh_smooth_en),
      .sh_gamma(sh_gamma),
      .sh_smooth(sh_smooth),
      .nl_x_in(sec_x_in),
      .nl_y_in(sec_y_in),
      .nl_valid_in(sec_valid_in),
      .nl_token_in(sec_token_in),
      .nl_x_out(nl_x),
      .nl_y_out(nl_y),
      .nl_valid_out(nl_valid),
      .nl_token_out(nl_token),
      .nl_valid_ahead(nl_valid_ahead)
  );

  ldb_dbp_fir #(
      .LANES(LANES)
  ) u_fir (
      .clk(clk),
      .rst_n(rst_n),
      .commit_now(commit_now),
      .sh_bypass(sh_bypass),
      .sh_taps(sh_taps),
      .sh_coef(sh_coef),
      .fir_x_in(nl_x),
      .fir_y_in(nl_y),
      .fir_valid_in(nl_valid),
      .fir_token_in(nl_token),
      .fir_valid_ahead(nl_valid_ahead),
      .fir_x_out(sec_x_out),
      .fir_y_out(sec_y_out),
      .fir_valid_out(sec_valid_out),
      .fir_token_out(sec_token_out)
  );

endmodule

`default_nettype wire
