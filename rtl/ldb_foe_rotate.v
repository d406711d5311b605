`default_nettype none

module ldb_foe_rotate (
    clk,
    phase,
    freq,
    enable,
    sym_x,
    sym_y,
    rot_x,
    rot_y,
    rot_value
);

  parameter integer LANE = 0;

  `include "ldb_foe_tables.vh"

  localparam integer SYM_W = 12;
  localparam integer PHASE_W = 24;
  localparam integer INDEX_W = 10;
  localparam integer ROT_W = 13;
  localparam integer PROD_W = SYM_W + ROT_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer ROT_SHIFT = 11;
  localparam [PHASE_W-1:0] LANE_N = LANE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] INDEX_HALF = 1 << (PHASE_W - INDEX_W - 1);
  localparam [512*FOE_SINE_W-1:0] SINE_PADDED = {{((512 - 257) * FOE_SINE_W) {1'b0}}, FOE_SINE};
  localparam signed [SUM_W-1:0] HALF = 1 << (ROT_SHIFT - 1);
  localparam signed [SUM_W-1:0] SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SYM_MIN = -SYM_MAX;

  input wire clk;
  input wire [PHASE_W-1:0] phase;
  input wire [PHASE_W-1:0] freq;
  input wire enable;
  input wire [2*SYM_W-1:0] sym_x;
  input wire [2*SYM_W-1:0] sym_y;
  output reg [2*SYM_W-1:0] rot_x;
  output reg [2*SYM_W-1:0] rot_y;
  output reg [2*ROT_W-1:0] rot_value;

  // symbol phase and table index
  // the bits below the table index are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_W-1:0] lane_phase = phase + LANE_N * freq + INDEX_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [INDEX_W-1:0] index;
  reg [2*SYM_W-1:0] x1, y1;

  always @(posedge clk) begin
    index <= enable ? lane_phase[PHASE_W-1-:INDEX_W] : {INDEX_W{1'b0}};
    x1 <= sym_x;
    y1 <= sym_y;
  end

  // quarter-wave look-up
  wire [1:0] quadrant = index[INDEX_W-1-:2];
  wire [7:0] fine = index[7:0];
  wire [8:0] fine_mirror = 9'd256 - {1'b0, fine};
  wire [FOE_SINE_W-1:0] sine_fine = FOE_SINE[FOE_SINE_W*fine+:FOE_SINE_W];
  wire [FOE_SINE_W-1:0] sine_mirror = SINE_PADDED[FOE_SINE_W*fine_mirror+:FOE_SINE_W];
  wire signed [ROT_W-1:0] pos_fine = {1'b0, sine_fine};
  wire signed [ROT_W-1:0] pos_mirror = {1'b0, sine_mirror};
  reg signed [ROT_W-1:0] cos2, sin2;
  reg [2*SYM_W-1:0] x2, y2;

  always @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        cos2 <= pos_mirror;
        sin2 <= pos_fine;
      end
      2'd1: begin
        cos2 <= -pos_fine;
        sin2 <= pos_mirror;
      end
      2'd2: begin
        cos2 <= -pos_mirror;
        sin2 <= -pos_fine;
      end
      default: begin
        cos2 <= pos_fine;
        sin2 <= -pos_mirror;
      end
    endcase
    x2 <= x1;
    y2 <= y1;
  end

  // z times (c - js)
  wire signed [SYM_W-1:0] x_re = x2[0+:SYM_W];
  wire signed [SYM_W-1:0] x_im = x2[SYM_W+:SYM_W];
  wire signed [SYM_W-1:0] y_re = y2[0+:SYM_W];
  wire signed [SYM_W-1:0] y_im = y2[SYM_W+:SYM_W];
  reg signed [PROD_W-1:0] x_rc, x_is, x_ic, x_rs;
  reg signed [PROD_W-1:0] y_rc, y_is, y_ic, y_rs;
  reg signed [SUM_W-1:0] x_sum_re, x_sum_im, y_sum_re, y_sum_im;
  reg [2*ROT_W-1:0] rot3, rot4;

  always @(posedge clk) begin
    x_rc <= x_re * cos2;
    x_is <= x_im * sin2;
    x_ic <= x_im * cos2;
    x_rs <= x_re * sin2;
    y_rc <= y_re * cos2;
    y_is <= y_im * sin2;
    y_ic <= y_im * cos2;
    y_rs <= y_re * sin2;
    rot3 <= {sin2, cos2};

    x_sum_re <= HALF + x_rc + x_is;
    x_sum_im <= HALF + x_ic - x_rs;
    y_sum_re <= HALF + y_rc + y_is;
    y_sum_im <= HALF + y_ic - y_rs;
    rot4 <= rot3;

    rot_x <= {saturate(x_sum_im >>> ROT_SHIFT), saturate(x_sum_re >>> ROT_SHIFT)};
    rot_y <= {saturate(y_sum_im >>> ROT_SHIFT), saturate(y_sum_re >>> ROT_SHIFT)};
    rot_value <= rot4;
  end

  function [SYM_W-1:0] saturate;
    input signed [SUM_W-1:0] value;
    begin
      if (value > SYM_MAX) saturate = SYM_MAX[SYM_W-1:0];
      else if (value < SYM_MIN) saturate = SYM_MIN[SYM_W-1:0];
      else saturate = value[SYM_W-1:0];
    end
  endfunction

endmodule

`default_nettype wire
