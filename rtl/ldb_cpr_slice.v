`default_nettype none

module ldb_cpr_slice #(
    parameter integer IN_W = 14
) (
    input  wire        [     1:0] format,
    input  wire signed [IN_W-1:0] value,
    output wire signed [  IN_W:0] error
);

  localparam integer LEVEL_W = IN_W - 7;

  reg        [        3:0] grid_log2;
  reg signed [   IN_W-1:0] level_min;
  reg signed [   IN_W-1:0] level_max;
  reg signed [   IN_W-1:0] floor_level;
  reg signed [LEVEL_W-1:0] level;
  reg signed [       10:0] decision;

  always @(*) begin
    case (format)
      2'd1: begin
        grid_log2 = 4'd8;
        level_min = -2;
        level_max = 1;
      end
      2'd2: begin
        grid_log2 = 4'd7;
        level_min = -4;
        level_max = 3;
      end
      default: begin
        grid_log2 = 4'd9;
        level_min = -1;
        level_max = 0;
      end
    endcase

    // level index of the point at or below the value
    floor_level = value >>> (grid_log2 + 4'd1);
    if (floor_level < level_min) level = level_min[LEVEL_W-1:0];
    else if (floor_level > level_max) level = level_max[LEVEL_W-1:0];
    else level = floor_level[LEVEL_W-1:0];

    decision = ({{(11 - LEVEL_W) {level[LEVEL_W-1]}}, level} <<< (grid_log2 + 4'd1)) |
        (11'sd1 <<< grid_log2);
  end

  assign error = {value[IN_W-1], value} - {{(IN_W - 10) {decision[10]}}, decision};

endmodule

`default_nettype wire
