`default_nettype none

module ldb_regs_recovery (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire [13:0] word,
    input  wire [31:0] merged,
    input  wire [31:0] st_mimo_tap,
    input  wire [23:0] st_foe_est,
    input  wire [23:0] st_foe_freq,
    input  wire [27:0] st_foe_track_sum,
    input  wire [15:0] st_cpr_phase_x,
    input  wire [15:0] st_cpr_phase_y,
    output reg  [ 3:0] mimo_mu_shift,
    output reg         mimo_init_spike,
    output reg  [ 3:0] mimo_taps,
    output reg  [19:0] mimo_cma_r2,
    output reg  [15:0] mimo_sing,
    output reg  [ 7:0] centre_thresh,
    output reg         centre_en,
    output reg  [ 1:0] mimo_tap_filter,
    output reg  [ 3:0] mimo_tap_index,
    output reg  [ 3:0] foe_log2_avg,
    output reg  [ 3:0] foe_gain_shift,
    output reg         foe_acq,
    output reg         foe_track,
    output reg         foe_freeze,
    output reg  [ 7:0] foe_track_gain,
    output reg  [ 2:0] cpr_win,
    output reg  [15:0] cpr_slip,
    output reg  [ 1:0] format,
    output reg  [11:0] llr_scale,
    output reg         read_hit,
    output reg         read_only,
    output reg         read_shadow,
    output reg  [31:0] read_value
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // register images
  wire [31:0] image_mimo_ctrl = {22'd0, mimo_init_spike, 1'b0, 4'd0, mimo_mu_shift};
  wire [31:0] image_mimo_tap_sel = {20'd0, mimo_tap_index, 6'd0, mimo_tap_filter};
  wire [31:0] image_foe_ctrl = {
    13'd0, foe_freeze, foe_track, foe_acq, 4'd0, foe_gain_shift, 4'd0, foe_log2_avg
  };
  localparam [7:0] GAIN_MAX = 8'd96;

  // readback
  always @(*) begin
    read_hit    = 1'b1;
    read_only   = 1'b0;
    read_shadow = 1'b0;
    read_value  = 32'd0;

    case (word)
      ADDR_MIMO_CTRL[15:2]: read_value = image_mimo_ctrl;
      ADDR_MIMO_TAPS[15:2]: begin
        read_value  = {28'd0, mimo_taps};
        read_shadow = 1'b1;
      end
      ADDR_MIMO_CMA_R2[15:2]: read_value = {12'd0, mimo_cma_r2};
      ADDR_MIMO_SING[15:2]: read_value = {16'd0, mimo_sing};
      ADDR_MIMO_CENTRE[15:2]: read_value = {23'd0, centre_en, centre_thresh};
      ADDR_MIMO_TAP_SEL[15:2]: read_value = image_mimo_tap_sel;
      ADDR_MIMO_TAP_DATA[15:2]: read_value = st_mimo_tap;

      ADDR_FOE_CTRL[15:2]: read_value = image_foe_ctrl;
      ADDR_FOE_FREQ[15:2]: read_value = {8'd0, st_foe_freq};
      ADDR_FOE_EST[15:2]: begin
        read_value = {8'd0, st_foe_est};
        read_only  = 1'b1;
      end
      ADDR_FOE_TRACK[15:2]: read_value = {24'd0, foe_track_gain};
      ADDR_FOE_TRACK_SUM[15:2]: begin
        read_value = {4'd0, st_foe_track_sum};
        read_only  = 1'b1;
      end
      ADDR_CPR_WIN[15:2]: begin
        read_value  = {29'd0, cpr_win};
        read_shadow = 1'b1;
      end
      ADDR_CPR_SLIP[15:2]: read_value = {16'd0, cpr_slip};
      ADDR_CPR_PHASE_X[15:2]: begin
        read_value = {16'd0, st_cpr_phase_x};
        read_only  = 1'b1;
      end
      ADDR_CPR_PHASE_Y[15:2]: begin
        read_value = {16'd0, st_cpr_phase_y};
        read_only  = 1'b1;
      end

      ADDR_FORMAT[15:2]: begin
        read_value  = {30'd0, format};
        read_shadow = 1'b1;
      end
      ADDR_LLR_SCALE[15:2]: begin
        read_value  = {20'd0, llr_scale};
        read_shadow = 1'b1;
      end
      default: read_hit = 1'b0;
    endcase
  end

  // storage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mimo_mu_shift   <= RST_MIMO_MU_SHIFT;
      mimo_init_spike <= RST_MIMO_INIT_SPIKE;
      mimo_taps       <= RST_MIMO_TAPS;
      mimo_cma_r2     <= RST_MIMO_CMA_R2;
      mimo_sing       <= RST_MIMO_SING;
      centre_thresh   <= RST_MIMO_CENTRE_THRESH;
      centre_en       <= RST_MIMO_CENTRE_EN;
      mimo_tap_filter <= 2'd0;
      mimo_tap_index  <= 4'd0;
      foe_log2_avg    <= RST_FOE_LOG2_AVG;
      foe_gain_shift  <= RST_FOE_GAIN_SHIFT;
      foe_acq         <= RST_FOE_ACQ;
      foe_track       <= RST_FOE_TRACK;
      foe_freeze      <= RST_FOE_FREEZE;
      foe_track_gain  <= RST_FOE_TRACK_GAIN;
      cpr_win         <= RST_CPR_WIN;
      cpr_slip        <= RST_CPR_SLIP;
      format          <= 2'd0;
      llr_scale       <= RST_LLR_SCALE;
    end else if (write) begin
      case (word)
        ADDR_MIMO_CTRL[15:2]: begin
          mimo_mu_shift   <= merged[3:0];
          mimo_init_spike <= merged[MIMO_CTRL_INIT_SPIKE_BIT];
        end
        ADDR_MIMO_TAPS[15:2]:   mimo_taps <= merged[3:0];
        ADDR_MIMO_CMA_R2[15:2]: mimo_cma_r2 <= merged[19:0];
        ADDR_MIMO_SING[15:2]:   mimo_sing <= merged[15:0];
        ADDR_MIMO_CENTRE[15:2]: begin
          centre_thresh <= merged[7:0];
          centre_en     <= merged[MIMO_CENTRE_EN_BIT];
        end
        ADDR_MIMO_TAP_SEL[15:2]: begin
          mimo_tap_filter <= merged[1:0];
          mimo_tap_index  <= merged[MIMO_TAP_SEL_TAP_LSB+:4];
        end

        ADDR_FOE_CTRL[15:2]: begin
          foe_log2_avg   <= merged[3:0];
          foe_gain_shift <= merged[FOE_CTRL_GAIN_SHIFT_LSB+:4];
          foe_acq        <= merged[FOE_CTRL_ACQ_BIT];
          foe_track      <= merged[FOE_CTRL_TRACK_BIT];
          foe_freeze     <= merged[FOE_CTRL_FREEZE_BIT];
        end
        ADDR_FOE_TRACK[15:2]: foe_track_gain <= (merged[7:0] > GAIN_MAX) ? GAIN_MAX : merged[7:0];
        ADDR_CPR_WIN[15:2]: cpr_win <= merged[2:0];
        ADDR_CPR_SLIP[15:2]: cpr_slip <= merged[15:0];
        ADDR_FORMAT[15:2]: format <= merged[1:0];
        ADDR_LLR_SCALE[15:2]: llr_scale <= merged[11:0];
        default: ;
      endcase
    end
  end

endmodule

`default_nettype wire
