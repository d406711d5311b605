`default_nettype none

module ldb_cpr_derot #(
    parameter integer LANES = 256,
    parameter integer ANGLE_GROUPS = LANES / 16
) (
    input  wire                       clk,
    input  wire                       enable,
    input  wire [  16*(LANES/16)-1:0] theta_s0,
    input  wire [   24*(LANES/2)-1:0] sym_s1,
    output wire [   24*(LANES/2)-1:0] sym_s4,
    output wire [28*ANGLE_GROUPS-1:0] angle_s4
);

  `include "ldb_cpr_fine_table.vh"

  localparam integer SYMS = LANES / 2;
  localparam integer GROUPS = SYMS / 8;
  localparam integer TAB_W = 13;
  localparam integer PROD_W = 25;
  localparam integer OUT_W = 12;
  localparam integer ANGLE_W = 2 + 2 * TAB_W;

  reg [1:0] quadrant_s1[0:GROUPS-1];
  reg signed [TAB_W-1:0] cos_s1[0:GROUPS-1];
  reg signed [TAB_W-1:0] sin_s1[0:GROUPS-1];
  reg [ANGLE_W-1:0] angle_s2[0:GROUPS-1];
  reg [ANGLE_W-1:0] angle_s3[0:GROUPS-1];
  reg [ANGLE_W-1:0] angle_s3_r[0:GROUPS-1];

  genvar k, s;
  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_group
      wire [15:0] applied = enable ? theta_s0[16*k+:16] : 16'd0;
      wire [ 9:0] index;
      wire [ 5:0] unused_fraction;

      assign {index, unused_fraction} = applied + 16'd32;

      // applied angle and table look-up
      always @(posedge clk) begin
        quadrant_s1[k] <= index[9:8];
        cos_s1[k] <= CPR_FINE_COS[TAB_W*index[7:0]+:TAB_W];
        sin_s1[k] <= CPR_FINE_SIN[TAB_W*index[7:0]+:TAB_W];
      end

      always @(posedge clk) begin
        angle_s2[k]   <= {quadrant_s1[k], cos_s1[k], sin_s1[k]};
        angle_s3[k]   <= angle_s2[k];
        angle_s3_r[k] <= angle_s3[k];
      end

      if (k < ANGLE_GROUPS) begin : g_angle_out
        assign angle_s4[ANGLE_W*k+:ANGLE_W] = angle_s3_r[k];
      end
    end

    for (s = 0; s < SYMS; s = s + 1) begin : g_sym
      localparam integer K = s / 8;

      wire signed [ OUT_W-1:0] z_i = sym_s1[24*s+:12];
      wire signed [ OUT_W-1:0] z_q = sym_s1[24*s+12+:12];

      reg signed  [PROD_W-1:0] ic_s2;
      reg signed  [PROD_W-1:0] qs_s2;
      reg signed  [PROD_W-1:0] qc_s2;
      reg signed  [PROD_W-1:0] is_s2;

      // products
      always @(posedge clk) begin
        ic_s2 <= z_i * cos_s1[K];
        qs_s2 <= z_q * sin_s1[K];
        qc_s2 <= z_q * cos_s1[K];
        is_s2 <= z_i * sin_s1[K];
      end

      // round and saturate
      wire signed [ PROD_W:0] sum_i = {ic_s2[PROD_W-1], ic_s2} + {qs_s2[PROD_W-1], qs_s2};
      wire signed [ PROD_W:0] sum_q = {qc_s2[PROD_W-1], qc_s2} - {is_s2[PROD_W-1], is_s2};
      wire signed [OUT_W-1:0] v_i;
      wire signed [OUT_W-1:0] v_q;

      ldb_round_sat #(
          .IN_W (PROD_W + 1),
          .SHIFT(11),
          .OUT_W(OUT_W)
      ) u_round_i (
          .din (sum_i),
          .dout(v_i)
      );

      ldb_round_sat #(
          .IN_W (PROD_W + 1),
          .SHIFT(11),
          .OUT_W(OUT_W)
      ) u_round_q (
          .din (sum_q),
          .dout(v_q)
      );

      reg signed [OUT_W-1:0] v_i_s3;
      reg signed [OUT_W-1:0] v_q_s3;

      always @(posedge clk) begin
        v_i_s3 <= v_i;
        v_q_s3 <= v_q;
      end

      // quadrant turn by (-j)^q
      reg signed [OUT_W-1:0] y_i_s4;
      reg signed [OUT_W-1:0] y_q_s4;
      wire [1:0] quadrant_s3 = angle_s3[K][ANGLE_W-1-:2];

      always @(posedge clk) begin
        case (quadrant_s3)
          2'd1: begin
            y_i_s4 <= v_q_s3;
            y_q_s4 <= -v_i_s3;
          end
          2'd2: begin
            y_i_s4 <= -v_i_s3;
            y_q_s4 <= -v_q_s3;
          end
          2'd3: begin
            y_i_s4 <= -v_q_s3;
            y_q_s4 <= v_i_s3;
          end
          default: begin
            y_i_s4 <= v_i_s3;
            y_q_s4 <= v_q_s3;
          end
        endcase
      end

      assign sym_s4[24*s+:12]    = y_i_s4;
      assign sym_s4[24*s+12+:12] = y_q_s4;
    end
  endgenerate

endmodule

`default_nettype wire
