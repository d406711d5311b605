`default_nettype none

module ldb_dmp_axis (
    input  wire               clk,
    input  wire        [ 1:0] format_s1,
    input  wire signed [11:0] value,
    output reg signed  [13:0] metric0_s2,
    output reg signed  [13:0] metric1_s2,
    output reg signed  [13:0] metric2_s2
);

  // magnitude and sign
  reg [12:0] t_s1;
  reg negative_s1;

  always @(posedge clk) begin
    t_s1 <= value[11] ? 13'd0 - {value[11], value} : {1'b0, value};
    negative_s1 <= value[11];
  end

  // piecewise metrics, the sign of the first bit applied in the same adder
  wire signed [13:0] t = {1'b0, t_s1};
  reg signed  [13:0] slope_t;
  reg signed  [13:0] offset;
  reg signed  [13:0] bit1;
  reg signed  [13:0] bit2;

  always @(*) begin
    slope_t = t;
    offset = 14'sd0;
    bit1 = 14'sd0;
    bit2 = 14'sd0;
    case (format_s1)
      2'd1: begin
        if (t > 14'sd512) begin
          slope_t = t <<< 1;
          offset  = 14'sd512;
        end
        bit1 = t - 14'sd512;
      end
      2'd2: begin
        if (t > 14'sd768) begin
          slope_t = t <<< 2;
          offset  = 14'sd1536;
        end else if (t > 14'sd512) begin
          slope_t = t + (t <<< 1);
          offset  = 14'sd768;
        end else if (t > 14'sd256) begin
          slope_t = t <<< 1;
          offset  = 14'sd256;
        end

        if (t > 14'sd768) bit1 = (t <<< 1) - 14'sd1280;
        else if (t > 14'sd256) bit1 = t - 14'sd512;
        else bit1 = (t <<< 1) - 14'sd768;

        if (t > 14'sd512) bit2 = t - 14'sd768;
        else bit2 = 14'sd256 - t;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    metric0_s2 <= negative_s1 ? offset - slope_t : slope_t - offset;
    metric1_s2 <= bit1;
    metric2_s2 <= bit2;
  end

endmodule

`default_nettype wire
