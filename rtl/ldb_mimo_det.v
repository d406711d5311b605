`default_nettype none

module ldb_mimo_det (
    clk,
    rst_n,
    advance,
    resp,
    cfg_mimo_sing,
    det_singular
);

  localparam integer NORM_W = 16;
  localparam integer PROD_W = 2 * NORM_W;
  localparam integer DET_W = PROD_W + 2;
  localparam integer POWER_W = PROD_W + 1;

  localparam integer DET_SHIFT = 12;

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire [8*NORM_W-1:0] resp;
  input wire [15:0] cfg_mimo_sing;
  output reg det_singular;

  wire signed [NORM_W-1:0] xx_re = resp[0*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] xx_im = resp[1*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] xy_re = resp[2*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] xy_im = resp[3*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yx_re = resp[4*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yx_im = resp[5*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yy_re = resp[6*NORM_W+:NORM_W];
  wire signed [NORM_W-1:0] yy_im = resp[7*NORM_W+:NORM_W];

  // determinant and row energies
  reg signed [PROD_W-1:0] det_a_rr, det_a_ii, det_a_ri, det_a_ir;
  reg signed [PROD_W-1:0] det_b_rr, det_b_ii, det_b_ri, det_b_ir;
  reg [PROD_W-1:0] det_sq[0:7];
  reg signed [PROD_W:0] det_a_re, det_a_im, det_b_re, det_b_im;
  reg [PROD_W:0] det_p_xx, det_p_xy, det_p_yx, det_p_yy;
  reg signed [DET_W-1:0] det_re, det_im;
  reg [POWER_W:0] det_p_x, det_p_y;
  integer index;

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
      det_sq[index] <= $signed(resp[NORM_W*index+:NORM_W]) * $signed(resp[NORM_W*index+:NORM_W]);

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

  // scaled to 16 bits, then |det|^2 against the threshold times the energy product
  wire [NORM_W-1:0] det_d_re_limited, det_d_im_limited;
  // the energies are never negative, so they take a sign bit into the limiter and drop it after
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NORM_W:0] det_q_x_limited, det_q_y_limited;
  /* verilator lint_on UNUSEDSIGNAL */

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

  ldb_floor_sat #(
      .IN_W (POWER_W + 2),
      .SHIFT(DET_SHIFT),
      .OUT_W(NORM_W + 1)
  ) u_limit_q_x (
      .din ({1'b0, det_p_x}),
      .dout(det_q_x_limited)
  );

  ldb_floor_sat #(
      .IN_W (POWER_W + 2),
      .SHIFT(DET_SHIFT),
      .OUT_W(NORM_W + 1)
  ) u_limit_q_y (
      .din ({1'b0, det_p_y}),
      .dout(det_q_y_limited)
  );

  reg signed [NORM_W-1:0] det_d_re, det_d_im;
  reg [NORM_W-1:0] det_q_x, det_q_y;
  reg [2*NORM_W-1:0] det_n_re, det_n_im;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*NORM_W-1:0] det_q_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*NORM_W-1:0] det_n, det_n_late, det_limit;
  reg [NORM_W-1:0] det_q;
  reg [15:0] det_thresh;

  always @(posedge clk) begin
    if (advance) begin
      det_d_re <= det_d_re_limited;
      det_d_im <= det_d_im_limited;
      det_q_x <= det_q_x_limited[NORM_W-1:0];
      det_q_y <= det_q_y_limited[NORM_W-1:0];

      det_n_re <= det_d_re * det_d_re;
      det_n_im <= det_d_im * det_d_im;
      det_q_prod <= det_q_x * det_q_y;

      det_thresh <= cfg_mimo_sing;
      det_n <= det_n_re + det_n_im;
      det_q <= det_q_prod[2*NORM_W-1-:NORM_W];

      det_n_late <= det_n;
      det_limit <= det_q * det_thresh;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) det_singular <= 1'b0;
    else if (advance) det_singular <= det_n_late < det_limit;
  end

endmodule

`default_nettype wire
