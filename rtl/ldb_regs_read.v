`default_nettype none

module ldb_regs_read (
    input  wire [   1:0] sec_field,
    input  wire [   2:0] sec_index,
    input  wire          sec_reg_hit,
    input  wire          sec_coef_hit,
    input  wire [   6:0] sec_coef_index,
    input  wire          skew_coef_hit,
    input  wire [   4:0] skew_coef_index,
    input  wire          counter_hit,
    input  wire [   3:0] counter_index,
    input  wire [ 383:0] counter_values,
    input  wire [   5:0] sec_bypass,
    input  wire [   5:0] sec_taylor2,
    input  wire [   5:0] sec_smooth_en,
    input  wire [  29:0] sec_taps,
    input  wire [  95:0] sec_disp,
    input  wire [  95:0] sec_gamma,
    input  wire [ 179:0] sec_smooth,
    input  wire [1559:0] sec_coef,
    input  wire [ 383:0] skew_coef,
    input  wire          ctrl_hit,
    input  wire          ctrl_read_only,
    input  wire [  31:0] ctrl_value,
    input  wire          ing_hit,
    input  wire          ing_read_only,
    input  wire          ing_shadow,
    input  wire [  31:0] ing_value,
    input  wire          cd_hit,
    input  wire          cd_read_only,
    input  wire          cd_shadow,
    input  wire [  31:0] cd_value,
    input  wire          rcv_hit,
    input  wire          rcv_read_only,
    input  wire          rcv_shadow,
    input  wire [  31:0] rcv_value,
    input  wire          mon_hit,
    input  wire          mon_read_only,
    input  wire [  31:0] mon_value,
    output reg           mapped,
    output reg           read_only,
    output reg           shadow,
    output reg  [  31:0] read_value
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SECTIONS = 6;
  localparam integer SKEW_COEF_W = 12;
  localparam integer COEF_W = 20;
  localparam integer COUNTERS = 12;

  // read copies padded to the index range, so no select runs past the end
  wire [7:0] read_bypass = {2'd0, sec_bypass};
  wire [7:0] read_taylor2 = {2'd0, sec_taylor2};
  wire [7:0] read_smooth_en = {2'd0, sec_smooth_en};
  wire [39:0] read_taps = {10'd0, sec_taps};
  wire [127:0] read_disp = {32'd0, sec_disp};
  wire [127:0] read_gamma = {32'd0, sec_gamma};
  wire [239:0] read_smooth = {60'd0, sec_smooth};
  wire [128*COEF_W-1:0] read_coef = {{(128 - SECTIONS * SEC_COEF_TAPS) * COEF_W{1'b0}}, sec_coef};
  wire [16*32-1:0] read_counters = {{(16 - COUNTERS) * 32{1'b0}}, counter_values};

  // section images
  wire [31:0] image_sec_ctrl = {
    19'd0,
    read_taps[5*sec_index+:5],
    5'd0,
    read_smooth_en[sec_index],
    read_taylor2[sec_index],
    read_bypass[sec_index]
  };
  wire [31:0] image_sec_coef = {
    6'd0, read_coef[COEF_W*sec_coef_index+10+:10], 6'd0, read_coef[COEF_W*sec_coef_index+:10]
  };

  // groups hold disjoint words, so at most one of them hits
  wire group_hit = ctrl_hit || ing_hit || cd_hit || rcv_hit || mon_hit;
  wire [31:0] group_value = (ctrl_hit ? ctrl_value : 32'd0) | (ing_hit ? ing_value : 32'd0) |
      (cd_hit ? cd_value : 32'd0) | (rcv_hit ? rcv_value : 32'd0) | (mon_hit ? mon_value : 32'd0);
  wire group_read_only = (ctrl_hit && ctrl_read_only) || (ing_hit && ing_read_only) ||
      (cd_hit && cd_read_only) || (rcv_hit && rcv_read_only) || (mon_hit && mon_read_only);
  wire group_shadow = (ing_hit && ing_shadow) || (cd_hit && cd_shadow) || (rcv_hit && rcv_shadow);

  always @(*) begin
    mapped = 1'b1;
    read_only = 1'b0;
    shadow = 1'b0;
    read_value = 32'd0;

    if (group_hit) begin
      read_value = group_value;
      read_only  = group_read_only;
      shadow     = group_shadow;
    end else if (counter_hit) begin
      read_value = read_counters[32*counter_index+:32];
    end else if (skew_coef_hit) begin
      read_value = {20'd0, skew_coef[SKEW_COEF_W*skew_coef_index+:SKEW_COEF_W]};
      shadow = 1'b1;
    end else if (sec_reg_hit) begin
      shadow = 1'b1;
      case (sec_field)
        2'd0: read_value = image_sec_ctrl;
        2'd1: read_value = {16'd0, read_disp[16*sec_index+:16]};
        2'd2: read_value = {16'd0, read_gamma[16*sec_index+:16]};
        default: read_value = {2'd0, read_smooth[30*sec_index+:30]};
      endcase
    end else if (sec_coef_hit) begin
      read_value = image_sec_coef;
      shadow = 1'b1;
    end else begin
      mapped = 1'b0;
    end
  end

endmodule

`default_nettype wire
