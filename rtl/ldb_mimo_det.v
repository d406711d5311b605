`default_nettype none

module ldb_mimo_det (
    clk,
    rst_n,
    advance,
    resp,
    cfg_mimo_sing,
    det_singular
);

  localparam integer RESP_W = 21;
  localparam integer NORM_W = 16;
  localparam integer PROD_W = 2 * NORM_W;
  localparam integer DET_W = PROD_W + 2;
  localparam integer POWER_W = PROD_W + 1;
  localparam integer LEAD_W = 5;
  localparam integer TOP_BIT = 13;
  localparam integer WIDE_W = RESP_W + TOP_BIT;

  localparam integer DET_SHIFT = 15;
  localparam integer ENERGY_SHIFT = 15;
  localparam integer PRODUCT_SHIFT = 14;

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire [8*RESP_W-1:0] resp;
  input wire [15:0] cfg_mimo_sing;
  output reg det_singular;

  // highest magnitude bit of a row, 0 for a row of zeros
  function [LEAD_W-1:0] lead;
    input [4*RESP_W-1:0] row;
    reg [RESP_W-1:0] any;
    integer part, bit_index;
    begin
      any = {RESP_W{1'b0}};
      for (part = 0; part < 4; part = part + 1)
      any = any | (row[RESP_W*part+:RESP_W] ^ {RESP_W{row[RESP_W*part+RESP_W-1]}});
      lead = {LEAD_W{1'b0}};
      for (bit_index = 0; bit_index < RESP_W; bit_index = bit_index + 1)
      if (any[bit_index]) lead = bit_index[LEAD_W-1:0];
    end
  endfunction

  // rows brought to a top magnitude bit of 13, which leaves the test unchanged
  reg [8*RESP_W-1:0] det_resp;
  reg [LEAD_W-1:0] det_lead_x, det_lead_y;
  reg [8*NORM_W-1:0] det_norm;
  integer index;

  always @(posedge clk) begin
    if (advance) begin
      det_resp <= resp;
      det_lead_x <= lead(resp[0+:4*RESP_W]);
      det_lead_y <= lead(resp[4*RESP_W+:4*RESP_W]);
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      for (index = 0; index < 8; index = index + 1)
      det_norm[NORM_W*index+:NORM_W] <= norm_part(
          det_resp[RESP_W*index+:RESP_W], (index < 4) ? det_lead_x : det_lead_y
      );
    end
  end

  // the shifted part fits in its low 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  function [NORM_W-1:0] norm_part;
    input [RESP_W-1:0] value;
    input [LEAD_W-1:0] shift;
    reg signed [WIDE_W-1:0] wide;
    begin
      wide = $signed({value, {TOP_BIT{1'b0}}}) >>> shift;
      norm_part = wide[NORM_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [NORM_W-1:0] xx_re = det_norm[0*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] xx_im = det_norm[1*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] xy_re = det_norm[2*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] xy_im = det_norm[3*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yx_re = det_norm[4*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yx_im = det_norm[5*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yy_re = det_norm[6*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yy_im = det_norm[7*NORM_W+:NORM_W];

  // determinant and row energies
  reg signed [PROD_W-1:0] det_a_rr, det_a_ii, det_a_ri, det_a_ir;
  reg signed [PROD_W-1:0] det_b_rr, det_b_ii, det_b_ri, det_b_ir;
  reg [PROD_W-1:0] det_sq[0:7];
  reg signed [PROD_W:0] det_a_re, det_a_im, det_b_re, det_b_im;
  reg [PROD_W:0] det_p_xx, det_p_xy, det_p_yx, det_p_yy;
  reg signed [DET_W-1:0] det_re, det_im;
  reg [POWER_W:0] det_p_x, det_p_y;

  always @(posedge clk) begin
    if (advance) begin
      det_a_rr <= xx_re * yy_re;
      det_a_ii <= xx_im * yy_im;
      det_a_ri <= xx_re * yy_im;
      det_a_ir <= xx_im * yy_re;
      det_b_rr <= xy_re * yx_re;
      det_b_ii <= xy_im * yx_im;
      det_b_ri <= xy_re * yx_im;
      det_b_ir <= xy_im * yx_re;
      for (index = 0; index < 8; index = index + 1)
      det_sq[index] <= $signed(det_norm[NORM_W*index+:NORM_W]) * $signed(det_norm[NORM_W*index+:NORM_W]);

      det_a_re <= {det_a_rr[PROD_W-1], det_a_rr} - {det_a_ii[PROD_W-1], det_a_ii};
      det_a_im <= {det_a_ri[PROD_W-1], det_a_ri} + {det_a_ir[PROD_W-1], det_a_ir};
      det_b_re <= {det_b_rr[PROD_W-1], det_b_rr} - {det_b_ii[PROD_W-1], det_b_ii};
      det_b_im <= {det_b_ri[PROD_W-1], det_b_ri} + {det_b_ir[PROD_W-1], det_b_ir};
      det_p_xx <= {1'b0, det_sq[0]} + {1'b0, det_sq[1]};
      det_p_xy <= {1'b0, det_sq[2]} + {1'b0, det_sq[3]};
      det_p_yx <= {1'b0, det_sq[4]} + {1'b0, det_sq[5]};
      det_p_yy <= {1'b0, det_sq[6]} + {1'b0, det_sq[7]};

      det_re   <= {det_a_re[PROD_W], det_a_re} - {det_b_re[PROD_W], det_b_re};
      det_im   <= {det_a_im[PROD_W], det_a_im} - {det_b_im[PROD_W], det_b_im};
      det_p_x  <= {1'b0, det_p_xx} + {1'b0, det_p_xy};
      det_p_y  <= {1'b0, det_p_yx} + {1'b0, det_p_yy};
    end
  end

  // |det|^2 against the threshold times the energy product
  // With normalized rows neither limiter ever acts, because |det| stays below 2^30.
  wire [NORM_W-1:0] det_d_re_limited, det_d_im_limited;

  ldb_floor_sat #(
      .IN_W (DET_W),
      .SHIFT(DET_SHIFT),
      .OUT_W(NORM_W)
  ) u_limit_d_re (
      .din (det_re),
      .dout(det_d_re_limited)
  );

  ldb_floor_sat #(
      .IN_W (DET_W),
      .SHIFT(DET_SHIFT),
      .OUT_W(NORM_W)
  ) u_limit_d_im (
      .din (det_im),
      .dout(det_d_im_limited)
  );

  reg signed [NORM_W-1:0] det_d_re, det_d_im;
  reg [NORM_W-1:0] det_q_x, det_q_y;
  reg [2*NORM_W-1:0] det_n_re, det_n_im;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*NORM_W-1:0] det_q_prod;
  wire [POWER_W:0] det_q_x_wide = det_p_x >> ENERGY_SHIFT;
  wire [POWER_W:0] det_q_y_wide = det_p_y >> ENERGY_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*NORM_W:0] det_n;
  reg [2*NORM_W+2:0] det_n_late;
  reg [2*NORM_W-1:0] det_limit;
  reg [NORM_W-1:0] det_q;
  reg [15:0] det_thresh;

  always @(posedge clk) begin
    if (advance) begin
      det_d_re <= det_d_re_limited;
      det_d_im <= det_d_im_limited;
      det_q_x <= det_q_x_wide[NORM_W-1:0];
      det_q_y <= det_q_y_wide[NORM_W-1:0];

      det_n_re <= det_d_re * det_d_re;
      det_n_im <= det_d_im * det_d_im;
      det_q_prod <= det_q_x * det_q_y;

      det_thresh <= cfg_mimo_sing;
      det_n <= {1'b0, det_n_re} + {1'b0, det_n_im};
      // the product reaches 2^30 only for two rows of -2^14 parts, whose det is zero
      det_q <= (det_q_prod[2*NORM_W-1:PRODUCT_SHIFT+NORM_W] != 0) ? {NORM_W{1'b1}} :
          det_q_prod[PRODUCT_SHIFT+:NORM_W];

      det_n_late <= {det_n, 2'b00};
      det_limit <= det_q * det_thresh;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) det_singular <= 1'b0;
    else if (advance) det_singular <= det_n_late < {3'b000, det_limit};
  end

endmodule

`default_nettype wire
