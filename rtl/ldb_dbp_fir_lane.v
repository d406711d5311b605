`default_nettype none

module ldb_dbp_fir_lane (
    clk,
    fir_coef,
    fir_x_window,
    fir_y_window,
    fir_x_lane,
    fir_y_lane
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"

  localparam integer REACH = 12;
  localparam integer TAP_COUNT = REACH + 1;
  localparam integer COEF_W = 10;
  localparam integer COEF_PAIR_W = 2 * COEF_W;
  localparam integer COEF_BUS_W = COEF_PAIR_W * TAP_COUNT;
  localparam integer PRE_W = SMP_W + 1;
  localparam integer PRODUCT_W = PRE_W + COEF_W;
  localparam integer TAP_SUM_W = PRODUCT_W + 4;
  localparam integer TAP_EXT_W = TAP_SUM_W - PRODUCT_W;
  localparam integer OUT_SUM_W = TAP_SUM_W + 1;
  localparam integer OUT_SHIFT = 8;
  localparam integer LANE_WINDOW_W = 2 * SMP_W * (2 * REACH + 1);
  localparam integer LOW_TAPS = 7;

  input wire clk;
  input wire [COEF_BUS_W-1:0] fir_coef;
  input wire [LANE_WINDOW_W-1:0] fir_x_window;
  input wire [LANE_WINDOW_W-1:0] fir_y_window;
  output wire [2*SMP_W-1:0] fir_x_lane;
  output wire [2*SMP_W-1:0] fir_y_lane;

  // The coefficients are registered at the pin, as the last stage of the parent's fan-out
  // tree, so the route from the parent ends on a register and not on the tap multipliers.
  reg [COEF_BUS_W-1:0] coef_q;

  always @(posedge clk) begin
    coef_q <= fir_coef;
  end

  wire signed [TAP_SUM_W-1:0] sum_rr  [0:TAP_COUNT];
  wire signed [TAP_SUM_W-1:0] sum_ii  [0:TAP_COUNT];
  wire signed [TAP_SUM_W-1:0] sum_ri  [0:TAP_COUNT];
  wire signed [TAP_SUM_W-1:0] sum_ir  [0:TAP_COUNT];
  wire signed [TAP_SUM_W-1:0] sum_y_rr[0:TAP_COUNT];
  wire signed [TAP_SUM_W-1:0] sum_y_ii[0:TAP_COUNT];
  wire signed [TAP_SUM_W-1:0] sum_y_ri[0:TAP_COUNT];
  wire signed [TAP_SUM_W-1:0] sum_y_ir[0:TAP_COUNT];

  assign sum_rr[0]   = {TAP_SUM_W{1'b0}};
  assign sum_ii[0]   = {TAP_SUM_W{1'b0}};
  assign sum_ri[0]   = {TAP_SUM_W{1'b0}};
  assign sum_ir[0]   = {TAP_SUM_W{1'b0}};
  assign sum_y_rr[0] = {TAP_SUM_W{1'b0}};
  assign sum_y_ii[0] = {TAP_SUM_W{1'b0}};
  assign sum_y_ri[0] = {TAP_SUM_W{1'b0}};
  assign sum_y_ir[0] = {TAP_SUM_W{1'b0}};

  genvar tap;
  generate
    for (tap = 0; tap < TAP_COUNT; tap = tap + 1) begin : g_tap
      wire signed [ SMP_W-1:0] xi_early = fir_x_window[2*SMP_W*(REACH-tap)+:SMP_W];
      wire signed [ SMP_W-1:0] xq_early = fir_x_window[2*SMP_W*(REACH-tap)+SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] xi_late = fir_x_window[2*SMP_W*(REACH+tap)+:SMP_W];
      wire signed [ SMP_W-1:0] xq_late = fir_x_window[2*SMP_W*(REACH+tap)+SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] yi_early = fir_y_window[2*SMP_W*(REACH-tap)+:SMP_W];
      wire signed [ SMP_W-1:0] yq_early = fir_y_window[2*SMP_W*(REACH-tap)+SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] yi_late = fir_y_window[2*SMP_W*(REACH+tap)+:SMP_W];
      wire signed [ SMP_W-1:0] yq_late = fir_y_window[2*SMP_W*(REACH+tap)+SMP_W+:SMP_W];
      wire signed [COEF_W-1:0] coef_re = coef_q[COEF_PAIR_W*tap+:COEF_W];
      wire signed [COEF_W-1:0] coef_im = coef_q[COEF_PAIR_W*tap+COEF_W+:COEF_W];

      // pre-add
      reg signed [PRE_W-1:0] xi_s2, xq_s2, yi_s2, yq_s2;

      always @(posedge clk) begin
        if (tap == 0) begin
          xi_s2 <= {xi_early[SMP_W-1], xi_early};
          xq_s2 <= {xq_early[SMP_W-1], xq_early};
          yi_s2 <= {yi_early[SMP_W-1], yi_early};
          yq_s2 <= {yq_early[SMP_W-1], yq_early};
        end else begin
          xi_s2 <= xi_early + xi_late;
          xq_s2 <= xq_early + xq_late;
          yi_s2 <= yi_early + yi_late;
          yq_s2 <= yq_early + yq_late;
        end
      end

      // tap products
      reg signed [PRODUCT_W-1:0] x_rr_s3, x_ii_s3, x_ri_s3, x_ir_s3;
      reg signed [PRODUCT_W-1:0] y_rr_s3, y_ii_s3, y_ri_s3, y_ir_s3;

      always @(posedge clk) begin
        x_rr_s3 <= coef_re * xi_s2;
        x_ii_s3 <= coef_im * xq_s2;
        x_ri_s3 <= coef_re * xq_s2;
        x_ir_s3 <= coef_im * xi_s2;
        y_rr_s3 <= coef_re * yi_s2;
        y_ii_s3 <= coef_im * yq_s2;
        y_ri_s3 <= coef_re * yq_s2;
        y_ir_s3 <= coef_im * yi_s2;
      end

      // products at the tap sum width
      wire signed [TAP_SUM_W-1:0] x_rr_wide = {{TAP_EXT_W{x_rr_s3[PRODUCT_W-1]}}, x_rr_s3};
      wire signed [TAP_SUM_W-1:0] x_ii_wide = {{TAP_EXT_W{x_ii_s3[PRODUCT_W-1]}}, x_ii_s3};
      wire signed [TAP_SUM_W-1:0] x_ri_wide = {{TAP_EXT_W{x_ri_s3[PRODUCT_W-1]}}, x_ri_s3};
      wire signed [TAP_SUM_W-1:0] x_ir_wide = {{TAP_EXT_W{x_ir_s3[PRODUCT_W-1]}}, x_ir_s3};
      wire signed [TAP_SUM_W-1:0] y_rr_wide = {{TAP_EXT_W{y_rr_s3[PRODUCT_W-1]}}, y_rr_s3};
      wire signed [TAP_SUM_W-1:0] y_ii_wide = {{TAP_EXT_W{y_ii_s3[PRODUCT_W-1]}}, y_ii_s3};
      wire signed [TAP_SUM_W-1:0] y_ri_wide = {{TAP_EXT_W{y_ri_s3[PRODUCT_W-1]}}, y_ri_s3};
      wire signed [TAP_SUM_W-1:0] y_ir_wide = {{TAP_EXT_W{y_ir_s3[PRODUCT_W-1]}}, y_ir_s3};

      // Taps from LOW_TAPS on start a second partial sum. Thirteen products in one add missed
      // the clock by 1 ps at 16 lanes, so the two halves are joined in the combine stage.
      wire restart = (tap == LOW_TAPS);
      wire signed [TAP_SUM_W-1:0] base_rr = restart ? {TAP_SUM_W{1'b0}} : sum_rr[tap];
      wire signed [TAP_SUM_W-1:0] base_ii = restart ? {TAP_SUM_W{1'b0}} : sum_ii[tap];
      wire signed [TAP_SUM_W-1:0] base_ri = restart ? {TAP_SUM_W{1'b0}} : sum_ri[tap];
      wire signed [TAP_SUM_W-1:0] base_ir = restart ? {TAP_SUM_W{1'b0}} : sum_ir[tap];
      wire signed [TAP_SUM_W-1:0] base_y_rr = restart ? {TAP_SUM_W{1'b0}} : sum_y_rr[tap];
      wire signed [TAP_SUM_W-1:0] base_y_ii = restart ? {TAP_SUM_W{1'b0}} : sum_y_ii[tap];
      wire signed [TAP_SUM_W-1:0] base_y_ri = restart ? {TAP_SUM_W{1'b0}} : sum_y_ri[tap];
      wire signed [TAP_SUM_W-1:0] base_y_ir = restart ? {TAP_SUM_W{1'b0}} : sum_y_ir[tap];

      assign sum_rr[tap+1]   = base_rr + x_rr_wide;
      assign sum_ii[tap+1]   = base_ii + x_ii_wide;
      assign sum_ri[tap+1]   = base_ri + x_ri_wide;
      assign sum_ir[tap+1]   = base_ir + x_ir_wide;
      assign sum_y_rr[tap+1] = base_y_rr + y_rr_wide;
      assign sum_y_ii[tap+1] = base_y_ii + y_ii_wide;
      assign sum_y_ri[tap+1] = base_y_ri + y_ri_wide;
      assign sum_y_ir[tap+1] = base_y_ir + y_ir_wide;
    end
  endgenerate

  // partial tap sums
  reg signed [TAP_SUM_W-1:0] x_rr_low_s4, x_ii_low_s4, x_ri_low_s4, x_ir_low_s4;
  reg signed [TAP_SUM_W-1:0] y_rr_low_s4, y_ii_low_s4, y_ri_low_s4, y_ir_low_s4;
  reg signed [TAP_SUM_W-1:0] x_rr_high_s4, x_ii_high_s4, x_ri_high_s4, x_ir_high_s4;
  reg signed [TAP_SUM_W-1:0] y_rr_high_s4, y_ii_high_s4, y_ri_high_s4, y_ir_high_s4;

  always @(posedge clk) begin
    x_rr_low_s4  <= sum_rr[LOW_TAPS];
    x_ii_low_s4  <= sum_ii[LOW_TAPS];
    x_ri_low_s4  <= sum_ri[LOW_TAPS];
    x_ir_low_s4  <= sum_ir[LOW_TAPS];
    y_rr_low_s4  <= sum_y_rr[LOW_TAPS];
    y_ii_low_s4  <= sum_y_ii[LOW_TAPS];
    y_ri_low_s4  <= sum_y_ri[LOW_TAPS];
    y_ir_low_s4  <= sum_y_ir[LOW_TAPS];
    x_rr_high_s4 <= sum_rr[TAP_COUNT];
    x_ii_high_s4 <= sum_ii[TAP_COUNT];
    x_ri_high_s4 <= sum_ri[TAP_COUNT];
    x_ir_high_s4 <= sum_ir[TAP_COUNT];
    y_rr_high_s4 <= sum_y_rr[TAP_COUNT];
    y_ii_high_s4 <= sum_y_ii[TAP_COUNT];
    y_ri_high_s4 <= sum_y_ri[TAP_COUNT];
    y_ir_high_s4 <= sum_y_ir[TAP_COUNT];
  end

  // complex combine
  reg signed [OUT_SUM_W-1:0] xi_s5, xq_s5, yi_s5, yq_s5;

  always @(posedge clk) begin
    xi_s5 <= x_rr_low_s4 + x_rr_high_s4 - x_ii_low_s4 - x_ii_high_s4;
    xq_s5 <= x_ri_low_s4 + x_ri_high_s4 + x_ir_low_s4 + x_ir_high_s4;
    yi_s5 <= y_rr_low_s4 + y_rr_high_s4 - y_ii_low_s4 - y_ii_high_s4;
    yq_s5 <= y_ri_low_s4 + y_ri_high_s4 + y_ir_low_s4 + y_ir_high_s4;
  end

  // output rounding and saturation
  wire [4*OUT_SUM_W-1:0] sum_s5 = {yq_s5, yi_s5, xq_s5, xi_s5};
  wire [4*SMP_W-1:0] rounded_s5;
  reg [4*SMP_W-1:0] out_s6;

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_round
      ldb_round_sat #(
          .IN_W (OUT_SUM_W),
          .SHIFT(OUT_SHIFT),
          .OUT_W(SMP_W)
      ) u_round (
          .din (sum_s5[OUT_SUM_W*part+:OUT_SUM_W]),
          .dout(rounded_s5[SMP_W*part+:SMP_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    out_s6 <= rounded_s5;
  end

  assign fir_x_lane = out_s6[0+:2*SMP_W];
  assign fir_y_lane = out_s6[2*SMP_W+:2*SMP_W];

endmodule

`default_nettype wire
