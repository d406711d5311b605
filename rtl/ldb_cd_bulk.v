`default_nettype none

module ldb_cd_bulk #(
    parameter integer LANES = 256
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [20*LANES-1:0] cdb_x_in,
    input  wire [20*LANES-1:0] cdb_y_in,
    input  wire                cdb_valid_in,
    input  wire                cdb_token_in,
    output wire [20*LANES-1:0] cdb_x_out,
    output wire [20*LANES-1:0] cdb_y_out,
    output wire                cdb_valid_out,
    output wire                cdb_token_out,
    input  wire [         4:0] sh_cd_trim,
    input  wire [        10:0] sh_cd_edge,
    input  wire                commit_now,
    input  wire                seq_swap,
    input  wire                cdc_start,
    input  wire [        15:0] cdc_disp,
    output wire                cdc_busy,
    output wire                cdc_done,
    output wire                st_cd_bank_sel,
    output wire [ 8*LANES-1:0] cdb_band_x,
    output wire [ 8*LANES-1:0] cdb_band_y,
    output wire                cdb_bin_valid,
    output wire                cdb_bin_half,
    output wire                cdb_bin_token,
    output wire                cdb_bin_valid_early,
    output wire                cdb_bin_half_early
);

  `include "ldb_cd_params.vh"

  localparam integer BIN_BUS_W = 32 * LANES;
  localparam integer BANK_BUS_W = 2 * COEF_W * BANK_SIZE;

  // forward transforms
  wire [BIN_BUS_W-1:0] cdb_bin_x0;
  wire [BIN_BUS_W-1:0] cdb_bin_x1;
  wire [BIN_BUS_W-1:0] cdb_bin_y0;
  wire [BIN_BUS_W-1:0] cdb_bin_y1;
  wire unused_fft_y_valid;
  wire unused_fft_y_half;
  wire unused_fft_y_token;
  wire unused_fft_y_valid_early;
  wire unused_fft_y_half_early;

  // Port registers of the controls that drive wide logic here. commit_now only comes in a stall,
  // when no word is in the unit, so one clock later changes nothing.
  reg commit_now_q;
  reg cdc_start_q;
  reg coef_busy_q;
  wire coef_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_now_q <= 1'b0;
      cdc_start_q  <= 1'b0;
      coef_busy_q  <= 1'b0;
    end else begin
      commit_now_q <= commit_now;
      cdc_start_q  <= cdc_start;
      coef_busy_q  <= coef_busy;
    end
  end

  assign cdc_busy = coef_busy_q;

  ldb_fft #(
      .LANES(LANES)
  ) u_fft_x (
      .clk            (clk),
      .rst_n          (rst_n),
      .fft_x_in       (cdb_x_in),
      .fft_valid_in   (cdb_valid_in),
      .fft_token_in   (cdb_token_in),
      .commit_now     (commit_now_q),
      .fft_bins0_out  (cdb_bin_x0),
      .fft_bins1_out  (cdb_bin_x1),
      .fft_valid_out  (cdb_bin_valid),
      .fft_half_out   (cdb_bin_half),
      .fft_token_out  (cdb_bin_token),
      .fft_valid_early(cdb_bin_valid_early),
      .fft_half_early (cdb_bin_half_early)
  );

  ldb_fft #(
      .LANES(LANES)
  ) u_fft_y (
      .clk            (clk),
      .rst_n          (rst_n),
      .fft_x_in       (cdb_y_in),
      .fft_valid_in   (cdb_valid_in),
      .fft_token_in   (cdb_token_in),
      .commit_now     (commit_now_q),
      .fft_bins0_out  (cdb_bin_y0),
      .fft_bins1_out  (cdb_bin_y1),
      .fft_valid_out  (unused_fft_y_valid),
      .fft_half_out   (unused_fft_y_half),
      .fft_token_out  (unused_fft_y_token),
      .fft_valid_early(unused_fft_y_valid_early),
      .fft_half_early (unused_fft_y_half_early)
  );

  // clock tone band for the timing detector, bin k at lane k/4 of word (k/2) mod 2
  genvar slot;
  generate
    for (slot = 0; slot < LANES / 8; slot = slot + 1) begin : gen_band
      localparam integer BIN_V = LANES - LANES / 8 + 2 * slot;
      localparam integer BIN_U = BIN_V + 2 * LANES;

      assign cdb_band_x[64*slot+:32] = ((BIN_U / 2) % 2 == 0) ? cdb_bin_x0[32*(BIN_U/4)+:32] : cdb_bin_x1[32*(BIN_U/4)+:32];
      assign cdb_band_x[64*slot+32+:32] = ((BIN_V / 2) % 2 == 0) ? cdb_bin_x0[32*(BIN_V/4)+:32] : cdb_bin_x1[32*(BIN_V/4)+:32];
      assign cdb_band_y[64*slot+:32] = ((BIN_U / 2) % 2 == 0) ? cdb_bin_y0[32*(BIN_U/4)+:32] : cdb_bin_y1[32*(BIN_U/4)+:32];
      assign cdb_band_y[64*slot+32+:32] = ((BIN_V / 2) % 2 == 0) ? cdb_bin_y0[32*(BIN_V/4)+:32] : cdb_bin_y1[32*(BIN_V/4)+:32];
    end
  endgenerate

  // coefficient generator and banks
  wire                                         wr_en;
  wire [                                  5:0] wr_step;
  wire [24*((LANES <= 64) ? 4 : LANES/16)-1:0] wr_data;
  wire                                         bank_swap;
  wire                                         bank_written;
  wire                                         bank_all_pass;
  wire [                       BANK_BUS_W-1:0] bank0_values;
  wire [                       BANK_BUS_W-1:0] bank1_values;

  ldb_cd_coef #(
      .LANES(LANES)
  ) u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .cdc_start  (cdc_start_q),
      .cdc_disp   (cdc_disp),
      .cdc_busy   (coef_busy),
      .cdc_done   (cdc_done),
      .cdc_wr_en  (wr_en),
      .cdc_wr_step(wr_step),
      .cdc_wr_data(wr_data)
  );

  ldb_cd_bank #(
      .LANES(LANES)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .cdc_start    (cdc_start_q),
      .cdc_done     (cdc_done),
      .cdc_wr_en    (wr_en),
      .cdc_wr_step  (wr_step),
      .cdc_wr_data  (wr_data),
      .bank_swap    (bank_swap),
      .bank_sel     (st_cd_bank_sel),
      .bank_written (bank_written),
      .bank_all_pass(bank_all_pass),
      .bank0_values (bank0_values),
      .bank1_values (bank1_values)
  );

  // bank multiply
  wire [BIN_BUS_W-1:0] mul_x0;
  wire [BIN_BUS_W-1:0] mul_x1;
  wire [BIN_BUS_W-1:0] mul_y0;
  wire [BIN_BUS_W-1:0] mul_y1;
  wire                 mul_valid;
  wire                 mul_half;
  wire                 mul_token;

  ldb_cd_mult #(
      .LANES(LANES)
  ) u_mult (
      .clk          (clk),
      .rst_n        (rst_n),
      .mul_x0_in    (cdb_bin_x0),
      .mul_x1_in    (cdb_bin_x1),
      .mul_y0_in    (cdb_bin_y0),
      .mul_y1_in    (cdb_bin_y1),
      .mul_valid_in (cdb_bin_valid),
      .mul_half_in  (cdb_bin_half),
      .mul_token_in (cdb_bin_token),
      .commit_now   (commit_now),
      .seq_swap     (seq_swap),
      .sh_cd_trim   (sh_cd_trim),
      .sh_cd_edge   (sh_cd_edge),
      .bank_sel     (st_cd_bank_sel),
      .bank_written (bank_written),
      .bank_all_pass(bank_all_pass),
      .bank0_values (bank0_values),
      .bank1_values (bank1_values),
      .bank_swap    (bank_swap),
      .mul_x0_out   (mul_x0),
      .mul_x1_out   (mul_x1),
      .mul_y0_out   (mul_y0),
      .mul_y1_out   (mul_y1),
      .mul_valid_out(mul_valid),
      .mul_half_out (mul_half),
      .mul_token_out(mul_token)
  );

  // inverse transforms
  wire unused_ifft_y_valid;
  wire unused_ifft_y_token;

  ldb_ifft #(
      .LANES(LANES)
  ) u_ifft_x (
      .clk           (clk),
      .rst_n         (rst_n),
      .ifft_bins0_in (mul_x0),
      .ifft_bins1_in (mul_x1),
      .ifft_valid_in (mul_valid),
      .ifft_half_in  (mul_half),
      .ifft_token_in (mul_token),
      .ifft_y_out    (cdb_x_out),
      .ifft_valid_out(cdb_valid_out),
      .ifft_token_out(cdb_token_out)
  );

  ldb_ifft #(
      .LANES(LANES)
  ) u_ifft_y (
      .clk           (clk),
      .rst_n         (rst_n),
      .ifft_bins0_in (mul_y0),
      .ifft_bins1_in (mul_y1),
      .ifft_valid_in (mul_valid),
      .ifft_half_in  (mul_half),
      .ifft_token_in (mul_token),
      .ifft_y_out    (cdb_y_out),
      .ifft_valid_out(unused_ifft_y_valid),
      .ifft_token_out(unused_ifft_y_token)
  );

endmodule

`default_nettype wire
