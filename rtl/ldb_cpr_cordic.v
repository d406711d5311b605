`default_nettype none

module ldb_cpr_cordic #(
    parameter integer IN_W = 22
) (
    input  wire            clk,
    input  wire [IN_W-1:0] re_s0,
    input  wire [IN_W-1:0] im_s0,
    input  wire [    15:0] start_s0,
    output wire [    15:0] angle_s13
);

  localparam integer XY_W = 24;
  localparam integer ITERATIONS = 12;

  // round(65536 * atan(2^-i) / (2 * pi)), i = 0 in the low bits
  localparam [16*ITERATIONS-1:0] ATAN_STEPS = {
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  reg signed [XY_W-1:0] x[0:ITERATIONS-1];
  reg signed [XY_W-1:0] y[0:ITERATIONS-1];
  reg [15:0] angle[0:ITERATIONS];

  wire signed [XY_W-1:0] re_wide = {{(XY_W - IN_W) {re_s0[IN_W-1]}}, re_s0};
  wire signed [XY_W-1:0] im_wide = {{(XY_W - IN_W) {im_s0[IN_W-1]}}, im_s0};

  // half turn
  always @(posedge clk) begin
    if (re_wide < 0) begin
      x[0] <= -re_wide;
      y[0] <= -im_wide;
      angle[0] <= 16'h8000 + start_s0;
    end else begin
      x[0] <= re_wide;
      y[0] <= im_wide;
      angle[0] <= start_s0;
    end
  end

  // iterations, one per stage
  genvar i;
  generate
    for (i = 0; i < ITERATIONS; i = i + 1) begin : g_iteration
      localparam [15:0] STEP = ATAN_STEPS[16*i+:16];

      always @(posedge clk) begin
        if (y[i] >= 0) angle[i+1] <= angle[i] + STEP;
        else angle[i+1] <= angle[i] - STEP;
      end

      // the last iteration needs only the angle
      if (i < ITERATIONS - 1) begin : g_vector
        wire signed [XY_W-1:0] x_shift = x[i] >>> i;
        wire signed [XY_W-1:0] y_shift = y[i] >>> i;

        always @(posedge clk) begin
          if (y[i] >= 0) begin
            x[i+1] <= x[i] + y_shift;
            y[i+1] <= y[i] - x_shift;
          end else begin
            x[i+1] <= x[i] - y_shift;
            y[i+1] <= y[i] + x_shift;
          end
        end
      end
    end
  endgenerate

  assign angle_s13 = angle[ITERATIONS];

endmodule

`default_nettype wire
