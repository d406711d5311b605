`default_nettype none

module ldb_cpr_dist (
    input  wire                    clk,
    input  wire signed [     11:0] z_i,
    input  wire signed [     11:0] z_q,
    input  wire        [      1:0] format_s2,
    output wire        [32*13-1:0] dist_s4
);

  `include "ldb_cpr_test_table.vh"

  localparam integer PHASES = 32;
  localparam integer STEPS = 17;
  localparam integer PROD_W = 20;
  localparam integer SUM_W = 21;
  localparam integer ROT_W = 14;
  localparam integer ERR_W = 7;
  localparam integer DIST_W = 13;

  // The test phases are (b - 16) steps of 1/128 turn, so each table value is the cosine or the
  // sine of one of 17 steps k = |b - 16|. Every product of a component with a step is formed
  // once, and each test phase adds two of them in the next stage.
  wire [STEPS*PROD_W-1:0] cos_i_s1;
  wire [STEPS*PROD_W-1:0] cos_q_s1;
  wire [STEPS*PROD_W-1:0] sin_i_s1;
  wire [STEPS*PROD_W-1:0] sin_q_s1;

  // stage 0 copy of the symbol
  reg signed [11:0] z_i_s0;
  reg signed [11:0] z_q_s0;

  always @(posedge clk) begin
    z_i_s0 <= z_i;
    z_q_s0 <= z_q;
  end

  genvar k, b;
  generate
    for (k = 0; k < STEPS; k = k + 1) begin : g_step
      localparam signed [8:0] STEP_COS = CPR_TEST_COS[9*(16-k)+:9];
      localparam signed [8:0] STEP_SIN = -$signed(CPR_TEST_SIN[9*(16-k)+:9]);

      reg signed [PROD_W-1:0] cos_i;
      reg signed [PROD_W-1:0] cos_q;
      reg signed [PROD_W-1:0] sin_i;
      reg signed [PROD_W-1:0] sin_q;

      // the rounding half rides on the cosine products
      always @(posedge clk) begin
        cos_i <= z_i_s0 * STEP_COS + 20'sd64;
        cos_q <= z_q_s0 * STEP_COS + 20'sd64;
        sin_i <= z_i_s0 * STEP_SIN;
        sin_q <= z_q_s0 * STEP_SIN;
      end

      assign cos_i_s1[PROD_W*k+:PROD_W] = cos_i;
      assign cos_q_s1[PROD_W*k+:PROD_W] = cos_q;
      assign sin_i_s1[PROD_W*k+:PROD_W] = sin_i;
      assign sin_q_s1[PROD_W*k+:PROD_W] = sin_q;
    end
  endgenerate

  reg [2:0] err_shift;
  always @(*) begin
    case (format_s2)
      2'd1: err_shift = 3'd3;
      2'd2: err_shift = 3'd2;
      default: err_shift = 3'd4;
    endcase
  end

  generate
    for (b = 0; b < PHASES; b = b + 1) begin : g_phase
      localparam integer STEP = (b < 16) ? 16 - b : b - 16;

      wire signed [PROD_W-1:0] cos_i = cos_i_s1[PROD_W*STEP+:PROD_W];
      wire signed [PROD_W-1:0] cos_q = cos_q_s1[PROD_W*STEP+:PROD_W];
      wire signed [PROD_W-1:0] sin_i = sin_i_s1[PROD_W*STEP+:PROD_W];
      wire signed [PROD_W-1:0] sin_q = sin_q_s1[PROD_W*STEP+:PROD_W];

      // test rotation, rounded without saturation because |u| stays below 2,900
      wire signed [ SUM_W-1:0] sum_i;
      wire signed [ SUM_W-1:0] sum_q;

      if (b < 16) begin : g_negative
        assign sum_i = {cos_i[PROD_W-1], cos_i} - {sin_q[PROD_W-1], sin_q};
        assign sum_q = {cos_q[PROD_W-1], cos_q} + {sin_i[PROD_W-1], sin_i};
      end else begin : g_positive
        assign sum_i = {cos_i[PROD_W-1], cos_i} + {sin_q[PROD_W-1], sin_q};
        assign sum_q = {cos_q[PROD_W-1], cos_q} - {sin_i[PROD_W-1], sin_i};
      end

      wire signed [ROT_W-1:0] rot_i;
      wire signed [ROT_W-1:0] rot_q;
      wire        [      6:0] unused_fraction_i;
      wire        [      6:0] unused_fraction_q;

      assign {rot_i, unused_fraction_i} = sum_i;
      assign {rot_q, unused_fraction_q} = sum_q;

      reg signed [ROT_W-1:0] rot_i_s2;
      reg signed [ROT_W-1:0] rot_q_s2;

      always @(posedge clk) begin
        rot_i_s2 <= rot_i;
        rot_q_s2 <= rot_q;
      end

      // slice and quantize the error
      wire signed [ROT_W:0] slice_err_i;
      wire signed [ROT_W:0] slice_err_q;

      ldb_cpr_slice #(
          .IN_W(ROT_W)
      ) u_slice_i (
          .format(format_s2),
          .value (rot_i_s2),
          .error (slice_err_i)
      );

      ldb_cpr_slice #(
          .IN_W(ROT_W)
      ) u_slice_q (
          .format(format_s2),
          .value (rot_q_s2),
          .error (slice_err_q)
      );

      wire signed [ROT_W+1:0] half = $signed({{ROT_W{1'b0}}, 2'b01} << (err_shift - 3'd1));
      wire signed [ROT_W+1:0] round_i = {slice_err_i[ROT_W], slice_err_i} + half;
      wire signed [ROT_W+1:0] round_q = {slice_err_q[ROT_W], slice_err_q} + half;
      wire signed [ROT_W+1:0] shift_i = round_i >>> err_shift;
      wire signed [ROT_W+1:0] shift_q = round_q >>> err_shift;

      reg signed  [ERR_W-1:0] err_i_s3;
      reg signed  [ERR_W-1:0] err_q_s3;

      always @(posedge clk) begin
        if (shift_i > 63) err_i_s3 <= 7'sd63;
        else if (shift_i < -63) err_i_s3 <= -7'sd63;
        else err_i_s3 <= shift_i[ERR_W-1:0];

        if (shift_q > 63) err_q_s3 <= 7'sd63;
        else if (shift_q < -63) err_q_s3 <= -7'sd63;
        else err_q_s3 <= shift_q[ERR_W-1:0];
      end

      // squared distance
      wire [ERR_W-2:0] mag_i = err_i_s3[ERR_W-1] ? 6'd0 - err_i_s3[ERR_W-2:0] : err_i_s3[ERR_W-2:0];
      wire [ERR_W-2:0] mag_q = err_q_s3[ERR_W-1] ? 6'd0 - err_q_s3[ERR_W-2:0] : err_q_s3[ERR_W-2:0];
      wire [DIST_W-2:0] square_i = mag_i * mag_i;
      wire [DIST_W-2:0] square_q = mag_q * mag_q;

      reg [DIST_W-1:0] dist_r;
      always @(posedge clk) begin
        dist_r <= {1'b0, square_i} + {1'b0, square_q};
      end

      assign dist_s4[DIST_W*b+:DIST_W] = dist_r;
    end
  endgenerate

endmodule

`default_nettype wire
