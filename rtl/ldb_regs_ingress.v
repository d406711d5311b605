`default_nettype none

module ldb_regs_ingress (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire [13:0] word,
    input  wire [13:0] write_word,
    input  wire [31:0] merged,
    // bits 15:12 of the ingress status are outside the register fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [27:0] st_ing_iq_x,
    input  wire [27:0] st_ing_iq_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [79:0] st_ing_power,
    input  wire [63:0] st_ing_dc,
    output reg         dc_en,
    output reg         iq_en,
    output reg         iq_adapt,
    output reg  [ 3:0] dc_shift,
    output reg  [ 3:0] iq_shift,
    output reg  [ 7:0] clip_freeze,
    output reg  [ 3:0] pwr_win,
    output reg  [15:0] los_thresh,
    output reg  [15:0] los_words,
    output wire [27:0] iq_host_x,
    output wire [27:0] iq_host_y,
    output wire [14:0] skew_int,
    output reg         read_hit,
    output reg         read_only,
    output reg         read_shadow,
    output reg  [31:0] read_value
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [23:0] iq_host_x_q;
  reg [23:0] iq_host_y_q;
  reg [11:0] skew_int_q;

  wire power_hit = (word[13:2] == ADDR_ING_POWER[15:4]);
  wire dc_hit = (word[13:2] == ADDR_ING_DC[15:4]);
  wire [1:0] lane = word[1:0];

  // register images
  wire [31:0] image_ctrl = {
    8'd0, clip_freeze, 4'd0, iq_shift, dc_shift, 1'b0, iq_adapt, iq_en, dc_en
  };
  wire [31:0] image_skew_int = {
    17'd0, skew_int_q[11:9], 1'b0, skew_int_q[8:6], 1'b0, skew_int_q[5:3], 1'b0, skew_int_q[2:0]
  };

  assign iq_host_x = {iq_host_x_q[23:12], 4'd0, iq_host_x_q[11:0]};
  assign iq_host_y = {iq_host_y_q[23:12], 4'd0, iq_host_y_q[11:0]};
  assign skew_int  = image_skew_int[14:0];

  // readback
  always @(*) begin
    read_hit    = 1'b1;
    read_only   = 1'b0;
    read_shadow = 1'b0;
    read_value  = 32'd0;

    case (word)
      ADDR_ING_CTRL[15:2]: read_value = image_ctrl;
      ADDR_ING_PWR_WIN[15:2]: read_value = {28'd0, pwr_win};
      ADDR_ING_LOS[15:2]: read_value = {los_words, los_thresh};
      ADDR_ING_IQ_HOST_X[15:2]: read_value = {4'd0, iq_host_x};
      ADDR_ING_IQ_HOST_Y[15:2]: read_value = {4'd0, iq_host_y};
      ADDR_ING_IQ_X[15:2]: begin
        read_value = {4'd0, st_ing_iq_x[27:16], 4'd0, st_ing_iq_x[11:0]};
        read_only  = 1'b1;
      end
      ADDR_ING_IQ_Y[15:2]: begin
        read_value = {4'd0, st_ing_iq_y[27:16], 4'd0, st_ing_iq_y[11:0]};
        read_only  = 1'b1;
      end
      ADDR_ING_SKEW_INT[15:2]: begin
        read_value  = image_skew_int;
        read_shadow = 1'b1;
      end
      default: begin
        if (power_hit) begin
          read_value = {12'd0, st_ing_power[20*lane+:20]};
          read_only  = 1'b1;
        end else if (dc_hit) begin
          read_value = {16'd0, st_ing_dc[16*lane+:16]};
          read_only  = 1'b1;
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
  end

  // storage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_en       <= RST_ING_DC_EN;
      iq_en       <= RST_ING_IQ_EN;
      iq_adapt    <= 1'b0;
      dc_shift    <= RST_ING_DC_SHIFT;
      iq_shift    <= RST_ING_IQ_SHIFT;
      clip_freeze <= RST_ING_CLIP_FREEZE;
      pwr_win     <= RST_ING_PWR_WIN;
      los_thresh  <= RST_ING_LOS_THRESH;
      los_words   <= RST_ING_LOS_WORDS;
      iq_host_x_q <= {12'd0, RST_ING_IQ_GAIN};
      iq_host_y_q <= {12'd0, RST_ING_IQ_GAIN};
      skew_int_q  <= 12'd0;
    end else if (write) begin
      case (write_word)
        ADDR_ING_CTRL[15:2]: begin
          dc_en       <= merged[ING_CTRL_DC_EN_BIT];
          iq_en       <= merged[ING_CTRL_IQ_EN_BIT];
          iq_adapt    <= merged[ING_CTRL_IQ_ADAPT_BIT];
          dc_shift    <= merged[ING_CTRL_DC_SHIFT_LSB+:4];
          iq_shift    <= merged[ING_CTRL_IQ_SHIFT_LSB+:4];
          clip_freeze <= merged[ING_CTRL_CLIP_FREEZE_LSB+:8];
        end
        ADDR_ING_PWR_WIN[15:2]: pwr_win <= merged[3:0];
        ADDR_ING_LOS[15:2]: begin
          los_thresh <= merged[15:0];
          los_words  <= merged[ING_LOS_WORDS_LSB+:16];
        end
        ADDR_ING_IQ_HOST_X[15:2]: iq_host_x_q <= {merged[27:16], merged[11:0]};
        ADDR_ING_IQ_HOST_Y[15:2]: iq_host_y_q <= {merged[27:16], merged[11:0]};
        ADDR_ING_SKEW_INT[15:2]:
        skew_int_q <= {merged[14:12], merged[10:8], merged[6:4], merged[2:0]};
        default: ;
      endcase
    end
  end

endmodule

`default_nettype wire
