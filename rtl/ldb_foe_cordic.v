`default_nettype none

module ldb_foe_cordic (
    clk,
    rst_n,
    advance,
    in_valid,
    in_x,
    in_y,
    out_valid,
    out_angle
);

  `include "ldb_foe_tables.vh"

  localparam integer IN_W = 28;
  localparam integer XY_W = 31;
  localparam integer STAGES = FOE_ATAN_STEPS + 1;
  localparam [FOE_ANGLE_W-1:0] HALF_TURN = {1'b1, {(FOE_ANGLE_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire in_valid;
  input wire [IN_W-1:0] in_x;
  input wire [IN_W-1:0] in_y;
  output wire out_valid;
  output wire [FOE_ANGLE_W-1:0] out_angle;

  reg [STAGES-1:0] cordic_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cordic_valid <= {STAGES{1'b0}};
    else if (advance) cordic_valid <= {cordic_valid[STAGES-2:0], in_valid};
  end

  assign out_valid = cordic_valid[STAGES-1];

  // half-turn step into the right half plane
  wire signed [XY_W-1:0] x_wide = {{(XY_W - IN_W) {in_x[IN_W-1]}}, in_x};
  wire signed [XY_W-1:0] y_wide = {{(XY_W - IN_W) {in_y[IN_W-1]}}, in_y};
  // x and y of the last step are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STAGES*XY_W-1:0] x_stage;
  wire [STAGES*XY_W-1:0] y_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STAGES*FOE_ANGLE_W-1:0] angle_stage;
  reg signed [XY_W-1:0] x_start, y_start;
  reg [FOE_ANGLE_W-1:0] angle_start;

  always @(posedge clk) begin
    if (advance) begin
      if (x_wide < 0) begin
        x_start <= -x_wide;
        y_start <= -y_wide;
        angle_start <= HALF_TURN;
      end else begin
        x_start <= x_wide;
        y_start <= y_wide;
        angle_start <= {FOE_ANGLE_W{1'b0}};
      end
    end
  end

  assign x_stage[0+:XY_W] = x_start;
  assign y_stage[0+:XY_W] = y_start;
  assign angle_stage[0+:FOE_ANGLE_W] = angle_start;

  // one rotation per stage
  genvar step;

  generate
    for (step = 0; step < FOE_ATAN_STEPS; step = step + 1) begin : g_step
      localparam [FOE_ANGLE_W-1:0] ATAN = FOE_ATAN[FOE_ANGLE_W*step+:FOE_ANGLE_W];
      wire signed [XY_W-1:0] x = x_stage[XY_W*step+:XY_W];
      wire signed [XY_W-1:0] y = y_stage[XY_W*step+:XY_W];
      wire [FOE_ANGLE_W-1:0] angle = angle_stage[FOE_ANGLE_W*step+:FOE_ANGLE_W];
      wire signed [XY_W-1:0] x_shift = x >>> step;
      wire signed [XY_W-1:0] y_shift = y >>> step;
      reg signed [XY_W-1:0] x_next, y_next;
      reg [FOE_ANGLE_W-1:0] angle_next;

      always @(posedge clk) begin
        if (advance) begin
          if (!y[XY_W-1]) begin
            x_next <= x + y_shift;
            y_next <= y - x_shift;
            angle_next <= angle + ATAN;
          end else begin
            x_next <= x - y_shift;
            y_next <= y + x_shift;
            angle_next <= angle - ATAN;
          end
        end
      end

      assign x_stage[XY_W*(step+1)+:XY_W] = x_next;
      assign y_stage[XY_W*(step+1)+:XY_W] = y_next;
      assign angle_stage[FOE_ANGLE_W*(step+1)+:FOE_ANGLE_W] = angle_next;
    end
  endgenerate

  assign out_angle = angle_stage[FOE_ANGLE_W*(STAGES-1)+:FOE_ANGLE_W];

endmodule

`default_nettype wire
