`default_nettype none

module ldb_dbp_chain (
    clk,
    rst_n,
    commit_now,
    sh_sec_ctrl_bypass,
    sh_sec_ctrl_taylor2,
    sh_sec_ctrl_smooth_en,
    sh_sec_ctrl_taps,
    sh_sec_gamma,
    sh_sec_smooth,
    sh_sec_coef,
    dbp_x_in,
    dbp_y_in,
    dbp_valid_in,
    dbp_token_in,
    dbp_x_out,
    dbp_y_out,
    dbp_valid_out,
    dbp_token_out,
    dbp_cap_en,
    dbp_cap_in,
    dbp_cap_valid_in,
    dbp_cap_out,
    dbp_cap_valid_out
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"
  `include "ldb_cap_params.vh"

  localparam integer TAPS_W = 5;
  localparam integer GAMMA_W = 16;
  localparam integer SMOOTH_W = 30;
  localparam integer SEC_COEF_W = 13 * 20;

  input wire clk;
  input wire rst_n;
  input wire commit_now;
  input wire [SECTIONS-1:0] sh_sec_ctrl_bypass;
  input wire [SECTIONS-1:0] sh_sec_ctrl_taylor2;
  input wire [SECTIONS-1:0] sh_sec_ctrl_smooth_en;
  input wire [SECTIONS*TAPS_W-1:0] sh_sec_ctrl_taps;
  input wire [SECTIONS*GAMMA_W-1:0] sh_sec_gamma;
  input wire [SECTIONS*SMOOTH_W-1:0] sh_sec_smooth;
  input wire [SECTIONS*SEC_COEF_W-1:0] sh_sec_coef;
  input wire [SMP_BUS_W-1:0] dbp_x_in;
  input wire [SMP_BUS_W-1:0] dbp_y_in;
  input wire dbp_valid_in;
  input wire dbp_token_in;
  output wire [SMP_BUS_W-1:0] dbp_x_out;
  output wire [SMP_BUS_W-1:0] dbp_y_out;
  output wire dbp_valid_out;
  output wire dbp_token_out;
  input wire [SECTIONS*CAP_EN_W-1:0] dbp_cap_en;
  input wire [CAP_ROW_W-1:0] dbp_cap_in;
  input wire dbp_cap_valid_in;
  output wire [CAP_ROW_W-1:0] dbp_cap_out;
  output wire dbp_cap_valid_out;

  // section boundaries, index s is the input of section s
  wire [SMP_BUS_W-1:0] dbp_x_link[0:SECTIONS];
  wire [SMP_BUS_W-1:0] dbp_y_link[0:SECTIONS];
  wire dbp_valid_link[0:SECTIONS];
  wire dbp_token_link[0:SECTIONS];

  assign dbp_x_link[0] = dbp_x_in;
  assign dbp_y_link[0] = dbp_y_in;
  assign dbp_valid_link[0] = dbp_valid_in;
  assign dbp_token_link[0] = dbp_token_in;

  // capture bus, index s is the bus into the tap of section s
  wire [CAP_ROW_W-1:0] dbp_cap_link[0:SECTIONS];
  wire dbp_cap_valid_link[0:SECTIONS];

  assign dbp_cap_link[0] = dbp_cap_in;
  assign dbp_cap_valid_link[0] = dbp_cap_valid_in;

  genvar section;
  generate
    for (section = 0; section < SECTIONS; section = section + 1) begin : g_section
      ldb_dbp_section #(
          .LANES(LANES)
      ) u_section (
          .clk          (clk),
          .rst_n        (rst_n),
          .commit_now   (commit_now),
          .sh_bypass    (sh_sec_ctrl_bypass[section]),
          .sh_taylor2   (sh_sec_ctrl_taylor2[section]),
          .sh_smooth_en (sh_sec_ctrl_smooth_en[section]),
          .sh_taps      (sh_sec_ctrl_taps[TAPS_W*section+:TAPS_W]),
          .sh_gamma     (sh_sec_gamma[GAMMA_W*section+:GAMMA_W]),
          .sh_smooth    (sh_sec_smooth[SMOOTH_W*section+:SMOOTH_W]),
          .sh_coef      (sh_sec_coef[SEC_COEF_W*section+:SEC_COEF_W]),
          .sec_x_in     (dbp_x_link[section]),
          .sec_y_in     (dbp_y_link[section]),
          .sec_valid_in (dbp_valid_link[section]),
          .sec_token_in (dbp_token_link[section]),
          .sec_x_out    (dbp_x_link[section+1]),
          .sec_y_out    (dbp_y_link[section+1]),
          .sec_valid_out(dbp_valid_link[section+1]),
          .sec_token_out(dbp_token_link[section+1])
      );

      ldb_capture_tap #(
          .LANES   (LANES),
          .SAMPLE_W(SMP_W),
          .ENTRIES (LANES)
      ) u_cap_tap (
          .clk          (clk),
          .cap_x        (dbp_x_link[section+1]),
          .cap_y        (dbp_y_link[section+1]),
          .cap_valid    (dbp_valid_link[section+1]),
          .cap_en       (dbp_cap_en[CAP_EN_W*section+:CAP_EN_W]),
          .cap_bus_in   (dbp_cap_link[section]),
          .cap_valid_in (dbp_cap_valid_link[section]),
          .cap_bus_out  (dbp_cap_link[section+1]),
          .cap_valid_out(dbp_cap_valid_link[section+1])
      );
    end
  endgenerate

  assign dbp_x_out = dbp_x_link[SECTIONS];
  assign dbp_y_out = dbp_y_link[SECTIONS];
  assign dbp_valid_out = dbp_valid_link[SECTIONS];
  assign dbp_token_out = dbp_token_link[SECTIONS];
  assign dbp_cap_out = dbp_cap_link[SECTIONS];
  assign dbp_cap_valid_out = dbp_cap_valid_link[SECTIONS];

endmodule

`default_nettype wire
