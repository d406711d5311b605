`default_nettype none

module ldb_pmon_slice (
    input  wire        [ 1:0] format,
    input  wire signed [11:0] value,
    output reg signed  [10:0] decision,
    output reg         [ 5:0] level_square
);

  reg        [ 3:0] grid_log2;
  reg signed [ 3:0] level_min;
  reg signed [ 3:0] level_max;
  // the level index fits 4 bits after the shift for every format
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [11:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ 3:0] floor_level;
  reg signed [ 3:0] level;
  reg        [ 2:0] level_odd;

  always @(*) begin
    case (format)
      2'd1: begin
        grid_log2 = 4'd8;
        level_min = -4'sd2;
        level_max = 4'sd1;
      end
      2'd2: begin
        grid_log2 = 4'd7;
        level_min = -4'sd4;
        level_max = 4'sd3;
      end
      default: begin
        grid_log2 = 4'd9;
        level_min = -4'sd1;
        level_max = 4'sd0;
      end
    endcase

    // level at or below the value, clamped to the constellation
    shifted = value >>> (grid_log2 + 4'd1);
    floor_level = shifted[3:0];
    if (floor_level < level_min) level = level_min;
    else if (floor_level > level_max) level = level_max;
    else level = floor_level;

    decision  = ({{7{level[3]}}, level} <<< (grid_log2 + 4'd1)) | (11'sd1 <<< grid_log2);

    // |2k+1| is 2k+1 or -(2k+1) = 2(-k-1)+1
    level_odd = level[3] ? {~level[1:0], 1'b1} : {level[1:0], 1'b1};
    case (level_odd)
      3'd3: level_square = 6'd9;
      3'd5: level_square = 6'd25;
      3'd7: level_square = 6'd49;
      default: level_square = 6'd1;
    endcase
  end

endmodule

`default_nettype wire
