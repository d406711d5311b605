`default_nettype none

module ldb_cd_sincos (
    input  wire       [ 9:0] phase,
    output reg signed [11:0] cos_out,
    output reg signed [11:0] sin_out
);

  `include "ldb_cos_table.vh"

  wire [1:0] quadrant = phase[9:8];
  wire [7:0] index = phase[7:0];

  wire [COS_TABLE_W-1:0] near_value = COS_TABLE_NEAR[COS_TABLE_W*index+:COS_TABLE_W];
  wire [COS_TABLE_W-1:0] far_value = COS_TABLE_FAR[COS_TABLE_W*index+:COS_TABLE_W];
  wire signed [11:0] near_pos = {1'b0, near_value};
  wire signed [11:0] far_pos = {1'b0, far_value};

  always @(*) begin
    case (quadrant)
      2'd0: begin
        cos_out = near_pos;
        sin_out = far_pos;
      end
      2'd1: begin
        cos_out = -far_pos;
        sin_out = near_pos;
      end
      2'd2: begin
        cos_out = -near_pos;
        sin_out = -far_pos;
      end
      default: begin
        cos_out = far_pos;
        sin_out = -near_pos;
      end
    endcase
  end

endmodule

`default_nettype wire
