`default_nettype none

module ldb_dbp_nl_lane (
    clk,
    nl_c0,
    nl_c1,
    nl_c2,
    nl_gamma,
    nl_taylor2,
    nl_x_lane,
    nl_y_lane,
    nl_power_lane,
    nl_power_window,
    nl_x_center,
    nl_y_center,
    nl_x_lane_out,
    nl_y_lane_out
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"

  localparam integer SQUARE_W = 2 * SMP_W;
  localparam integer POWER_SUM_W = SQUARE_W + 2;
  localparam integer POWER_W = 16;
  localparam integer POWER_SHIFT = 4;
  localparam integer SMOOTH_COEF_W = 10;
  localparam integer SMOOTH_SUM_W = POWER_W + 1 + SMOOTH_COEF_W + 2;
  localparam integer SMOOTH_SHIFT = 9;
  localparam integer GAMMA_W = 16;
  localparam integer GAMMA_PRODUCT_W = GAMMA_W + POWER_W;
  localparam integer PHASE_W = 12;
  localparam integer PHASE_SHIFT = 18;
  localparam integer PHASE_SQUARE_W = 2 * PHASE_W;
  localparam integer HALF_SQUARE_SHIFT = 12;
  localparam integer ROTATE_SHIFT = 11;
  localparam integer HALF_SQUARE_W = PHASE_SQUARE_W + 1 - HALF_SQUARE_SHIFT;
  localparam integer ROTATE_PRODUCT_W = SMP_W + HALF_SQUARE_W + 1;
  localparam integer ROTATE_SUM_W = ROTATE_PRODUCT_W + 2;
  localparam integer SAMPLE_EXT_W = ROTATE_SUM_W - SMP_W - ROTATE_SHIFT;
  localparam integer PRODUCT_EXT_W = ROTATE_SUM_W - ROTATE_PRODUCT_W;
  localparam integer SMOOTH_REACH = 2;
  localparam integer WINDOW_W = POWER_W * (2 * SMOOTH_REACH + 1);

  localparam [POWER_SUM_W-1:0] POWER_HALF = 1 << (POWER_SHIFT - 1);
  localparam [SMOOTH_SUM_W-1:0] SMOOTH_HALF = 1 << (SMOOTH_SHIFT - 1);
  localparam [GAMMA_PRODUCT_W:0] PHASE_HALF = 1 << (PHASE_SHIFT - 1);
  localparam [PHASE_SQUARE_W:0] HALF_SQUARE_HALF = 1 << (HALF_SQUARE_SHIFT - 1);
  localparam [POWER_W-1:0] POWER_MAX = {POWER_W{1'b1}};
  localparam [PHASE_W-1:0] PHASE_MAX = {PHASE_W{1'b1}};

  input wire clk;
  input wire [SMOOTH_COEF_W-1:0] nl_c0;
  input wire [SMOOTH_COEF_W-1:0] nl_c1;
  input wire [SMOOTH_COEF_W-1:0] nl_c2;
  input wire [GAMMA_W-1:0] nl_gamma;
  input wire nl_taylor2;
  input wire [2*SMP_W-1:0] nl_x_lane;
  input wire [2*SMP_W-1:0] nl_y_lane;
  output reg [POWER_W-1:0] nl_power_lane;
  input wire [WINDOW_W-1:0] nl_power_window;
  input wire [2*SMP_W-1:0] nl_x_center;
  input wire [2*SMP_W-1:0] nl_y_center;
  output wire [2*SMP_W-1:0] nl_x_lane_out;
  output wire [2*SMP_W-1:0] nl_y_lane_out;

  // sample delay to the rotation
  reg [2*SMP_W-1:0] nl_x_stage[4:11];
  reg [2*SMP_W-1:0] nl_y_stage[4:11];
  integer stage;

  always @(posedge clk) begin
    nl_x_stage[4] <= nl_x_center;
    nl_y_stage[4] <= nl_y_center;
    for (stage = 5; stage <= 11; stage = stage + 1) begin
      nl_x_stage[stage] <= nl_x_stage[stage-1];
      nl_y_stage[stage] <= nl_y_stage[stage-1];
    end
  end

  wire signed [SMP_W-1:0] xi_in = nl_x_lane[0+:SMP_W];
  wire signed [SMP_W-1:0] xq_in = nl_x_lane[SMP_W+:SMP_W];
  wire signed [SMP_W-1:0] yi_in = nl_y_lane[0+:SMP_W];
  wire signed [SMP_W-1:0] yq_in = nl_y_lane[SMP_W+:SMP_W];

  // squares
  reg [SQUARE_W-1:0] square_xi_s1, square_xq_s1, square_yi_s1, square_yq_s1;

  always @(posedge clk) begin
    square_xi_s1 <= xi_in * xi_in;
    square_xq_s1 <= xq_in * xq_in;
    square_yi_s1 <= yi_in * yi_in;
    square_yq_s1 <= yq_in * yq_in;
  end

  // power word
  wire [POWER_SUM_W-1:0] power_sum = {2'b00, square_xi_s1} + {2'b00, square_xq_s1}
      + {2'b00, square_yi_s1} + {2'b00, square_yq_s1} + POWER_HALF;
  wire [POWER_SUM_W-1:0] power_shifted = power_sum >> POWER_SHIFT;

  always @(posedge clk) begin
    nl_power_lane <= (|power_shifted[POWER_SUM_W-1:POWER_W]) ?
        POWER_MAX : power_shifted[POWER_W-1:0];
  end

  // smoothing pre-add
  reg [POWER_W-1:0] center_s4;
  reg [POWER_W:0] pair1_s4, pair2_s4;

  always @(posedge clk) begin
    center_s4 <= nl_power_window[POWER_W*SMOOTH_REACH+:POWER_W];
    pair1_s4 <= nl_power_window[POWER_W*(SMOOTH_REACH-1)+:POWER_W]
        + nl_power_window[POWER_W*(SMOOTH_REACH+1)+:POWER_W];
    pair2_s4 <= nl_power_window[POWER_W*(SMOOTH_REACH-2)+:POWER_W]
        + nl_power_window[POWER_W*(SMOOTH_REACH+2)+:POWER_W];
  end

  // smoothing products
  reg [POWER_W+SMOOTH_COEF_W-1:0] product0_s5;
  reg [POWER_W+SMOOTH_COEF_W:0] product1_s5, product2_s5;

  always @(posedge clk) begin
    product0_s5 <= center_s4 * nl_c0;
    product1_s5 <= pair1_s4 * nl_c1;
    product2_s5 <= pair2_s4 * nl_c2;
  end

  // smoothed power
  wire [SMOOTH_SUM_W-1:0] smooth_sum = {3'b000, product0_s5} + {2'b00, product1_s5}
      + {2'b00, product2_s5} + SMOOTH_HALF;
  wire [SMOOTH_SUM_W-1:0] smooth_shifted = smooth_sum >> SMOOTH_SHIFT;
  reg [POWER_W-1:0] smooth_s6;

  always @(posedge clk) begin
    smooth_s6 <= (|smooth_shifted[SMOOTH_SUM_W-1:POWER_W]) ?
        POWER_MAX : smooth_shifted[POWER_W-1:0];
  end

  // phase product and phase
  reg  [GAMMA_PRODUCT_W-1:0] gamma_product_s7;
  wire [  GAMMA_PRODUCT_W:0] phase_sum = {1'b0, gamma_product_s7} + PHASE_HALF;
  wire [  GAMMA_PRODUCT_W:0] phase_shifted = phase_sum >> PHASE_SHIFT;
  reg [PHASE_W-1:0] phase_s8, phase_s9, phase_s10;

  always @(posedge clk) begin
    gamma_product_s7 <= smooth_s6 * nl_gamma;
    phase_s8 <= (|phase_shifted[GAMMA_PRODUCT_W:PHASE_W]) ? PHASE_MAX : phase_shifted[PHASE_W-1:0];
    phase_s9 <= phase_s8;
    phase_s10 <= phase_s9;
  end

  // second-order term
  reg  [PHASE_SQUARE_W-1:0] phase_square_s9;
  // the bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PHASE_SQUARE_W:0] half_square_sum = {1'b0, phase_square_s9} + HALF_SQUARE_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ HALF_SQUARE_W-1:0] half_square_s10;

  always @(posedge clk) begin
    phase_square_s9 <= phase_s8 * phase_s8;
    half_square_s10 <= nl_taylor2 ?
        half_square_sum[PHASE_SQUARE_W:HALF_SQUARE_SHIFT] : {HALF_SQUARE_W{1'b0}};
  end

  // rotation, the same phase on both polarizations
  wire signed [SMP_W-1:0] xi_s10 = nl_x_stage[10][0+:SMP_W];
  wire signed [SMP_W-1:0] xq_s10 = nl_x_stage[10][SMP_W+:SMP_W];
  wire signed [SMP_W-1:0] yi_s10 = nl_y_stage[10][0+:SMP_W];
  wire signed [SMP_W-1:0] yq_s10 = nl_y_stage[10][SMP_W+:SMP_W];
  wire signed [SMP_W-1:0] xi_s11 = nl_x_stage[11][0+:SMP_W];
  wire signed [SMP_W-1:0] xq_s11 = nl_x_stage[11][SMP_W+:SMP_W];
  wire signed [SMP_W-1:0] yi_s11 = nl_y_stage[11][0+:SMP_W];
  wire signed [SMP_W-1:0] yq_s11 = nl_y_stage[11][SMP_W+:SMP_W];
  wire signed [HALF_SQUARE_W:0] phase_signed = {{(HALF_SQUARE_W - PHASE_W + 1) {1'b0}}, phase_s10};
  wire signed [HALF_SQUARE_W:0] half_square_signed = {1'b0, half_square_s10};

  reg signed [ROTATE_PRODUCT_W-1:0] xi_phase_s11, xq_phase_s11, yi_phase_s11, yq_phase_s11;
  reg signed [ROTATE_PRODUCT_W-1:0] xi_half_s11, xq_half_s11, yi_half_s11, yq_half_s11;

  always @(posedge clk) begin
    xi_phase_s11 <= xi_s10 * phase_signed;
    xq_phase_s11 <= xq_s10 * phase_signed;
    yi_phase_s11 <= yi_s10 * phase_signed;
    yq_phase_s11 <= yq_s10 * phase_signed;
    xi_half_s11  <= xi_s10 * half_square_signed;
    xq_half_s11  <= xq_s10 * half_square_signed;
    yi_half_s11  <= yi_s10 * half_square_signed;
    yq_half_s11  <= yq_s10 * half_square_signed;
  end

  // samples in units of 2^-11 and products at the sum width
  wire signed [ROTATE_SUM_W-1:0] xi_scaled = {
    {SAMPLE_EXT_W{xi_s11[SMP_W-1]}}, xi_s11, {ROTATE_SHIFT{1'b0}}
  };
  wire signed [ROTATE_SUM_W-1:0] xq_scaled = {
    {SAMPLE_EXT_W{xq_s11[SMP_W-1]}}, xq_s11, {ROTATE_SHIFT{1'b0}}
  };
  wire signed [ROTATE_SUM_W-1:0] yi_scaled = {
    {SAMPLE_EXT_W{yi_s11[SMP_W-1]}}, yi_s11, {ROTATE_SHIFT{1'b0}}
  };
  wire signed [ROTATE_SUM_W-1:0] yq_scaled = {
    {SAMPLE_EXT_W{yq_s11[SMP_W-1]}}, yq_s11, {ROTATE_SHIFT{1'b0}}
  };
  wire signed [ROTATE_SUM_W-1:0] xi_phase_wide = {
    {PRODUCT_EXT_W{xi_phase_s11[ROTATE_PRODUCT_W-1]}}, xi_phase_s11
  };
  wire signed [ROTATE_SUM_W-1:0] xq_phase_wide = {
    {PRODUCT_EXT_W{xq_phase_s11[ROTATE_PRODUCT_W-1]}}, xq_phase_s11
  };
  wire signed [ROTATE_SUM_W-1:0] yi_phase_wide = {
    {PRODUCT_EXT_W{yi_phase_s11[ROTATE_PRODUCT_W-1]}}, yi_phase_s11
  };
  wire signed [ROTATE_SUM_W-1:0] yq_phase_wide = {
    {PRODUCT_EXT_W{yq_phase_s11[ROTATE_PRODUCT_W-1]}}, yq_phase_s11
  };
  wire signed [ROTATE_SUM_W-1:0] xi_half_wide = {
    {PRODUCT_EXT_W{xi_half_s11[ROTATE_PRODUCT_W-1]}}, xi_half_s11
  };
  wire signed [ROTATE_SUM_W-1:0] xq_half_wide = {
    {PRODUCT_EXT_W{xq_half_s11[ROTATE_PRODUCT_W-1]}}, xq_half_s11
  };
  wire signed [ROTATE_SUM_W-1:0] yi_half_wide = {
    {PRODUCT_EXT_W{yi_half_s11[ROTATE_PRODUCT_W-1]}}, yi_half_s11
  };
  wire signed [ROTATE_SUM_W-1:0] yq_half_wide = {
    {PRODUCT_EXT_W{yq_half_s11[ROTATE_PRODUCT_W-1]}}, yq_half_s11
  };

  reg signed [ROTATE_SUM_W-1:0] xi_sum_s12, xq_sum_s12, yi_sum_s12, yq_sum_s12;

  always @(posedge clk) begin
    xi_sum_s12 <= xi_scaled - xi_half_wide + xq_phase_wide;
    xq_sum_s12 <= xq_scaled - xq_half_wide - xi_phase_wide;
    yi_sum_s12 <= yi_scaled - yi_half_wide + yq_phase_wide;
    yq_sum_s12 <= yq_scaled - yq_half_wide - yi_phase_wide;
  end

  // output rounding and saturation
  wire [4*ROTATE_SUM_W-1:0] sum_s12 = {yq_sum_s12, yi_sum_s12, xq_sum_s12, xi_sum_s12};
  wire [4*SMP_W-1:0] rounded_s12;
  reg [4*SMP_W-1:0] out_s13;

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_round
      ldb_round_sat #(
          .IN_W (ROTATE_SUM_W),
          .SHIFT(ROTATE_SHIFT),
          .OUT_W(SMP_W)
      ) u_round (
          .din (sum_s12[ROTATE_SUM_W*part+:ROTATE_SUM_W]),
          .dout(rounded_s12[SMP_W*part+:SMP_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    out_s13 <= rounded_s12;
  end

  assign nl_x_lane_out = out_s13[0+:2*SMP_W];
  assign nl_y_lane_out = out_s13[2*SMP_W+:2*SMP_W];

endmodule

`default_nettype wire
