`default_nettype none

module ldb_regs_monitor (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire        read,
    input  wire [13:0] word,
    input  wire [13:0] write_word,
    input  wire [31:0] merged,
    input  wire [31:0] st_pmon_sig_x,
    input  wire [31:0] st_pmon_err_x,
    input  wire [31:0] st_pmon_sig_y,
    input  wire [31:0] st_pmon_err_y,
    input  wire [15:0] eff_scan_est,
    input  wire        st_cap_busy,
    input  wire        st_cap_done,
    input  wire [23:0] st_cap_data,
    output reg  [ 4:0] pmon_log2_symbols,
    output reg  [15:0] pmon_snr_min,
    output reg  [15:0] seq_to_signal,
    output reg  [15:0] seq_to_scan,
    output reg  [15:0] seq_to_timing,
    output reg  [15:0] seq_to_cma,
    output reg  [15:0] seq_to_freq,
    output reg  [15:0] seq_to_radius,
    output reg  [15:0] seq_to_dd,
    output reg  [15:0] seq_slip_max,
    output reg  [15:0] seq_tr_err_max,
    output reg  [ 3:0] cap_tap,
    output reg         cap_pol,
    output reg  [ 3:0] cap_trig,
    output reg  [ 5:0] cap_word,
    output reg  [15:0] cap_lane,
    output reg         read_hit,
    output reg         read_only,
    output reg  [31:0] read_value
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // error sums held by a read of the signal sum of the same pair
  reg [31:0] held_err_x;
  reg [31:0] held_err_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_err_x <= 32'd0;
      held_err_y <= 32'd0;
    end else if (read) begin
      if (word == ADDR_PMON_SIG_X[15:2]) held_err_x <= st_pmon_err_x;
      if (word == ADDR_PMON_SIG_Y[15:2]) held_err_y <= st_pmon_err_y;
    end
  end

  // register images
  wire [31:0] image_cap_ctrl = {20'd0, cap_trig, 2'd0, cap_pol, cap_tap, 1'b0};
  wire [31:0] image_cap_addr = {8'd0, cap_lane, 2'd0, cap_word};

  // readback
  always @(*) begin
    read_hit   = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;

    case (word)
      ADDR_PMON_CTRL[15:2]: read_value = {27'd0, pmon_log2_symbols};
      ADDR_PMON_SIG_X[15:2]: begin
        read_value = st_pmon_sig_x;
        read_only  = 1'b1;
      end
      ADDR_PMON_ERR_X[15:2]: begin
        read_value = held_err_x;
        read_only  = 1'b1;
      end
      ADDR_PMON_SIG_Y[15:2]: begin
        read_value = st_pmon_sig_y;
        read_only  = 1'b1;
      end
      ADDR_PMON_ERR_Y[15:2]: begin
        read_value = held_err_y;
        read_only  = 1'b1;
      end
      ADDR_PMON_SNR_MIN[15:2]: read_value = {16'd0, pmon_snr_min};
      ADDR_PMON_SCAN_EST[15:2]: begin
        read_value = {16'd0, eff_scan_est};
        read_only  = 1'b1;
      end

      ADDR_SEQ_TO_SIGNAL[15:2]: read_value = {16'd0, seq_to_signal};
      ADDR_SEQ_TO_SCAN[15:2]: read_value = {16'd0, seq_to_scan};
      ADDR_SEQ_TO_TIMING[15:2]: read_value = {16'd0, seq_to_timing};
      ADDR_SEQ_TO_CMA[15:2]: read_value = {16'd0, seq_to_cma};
      ADDR_SEQ_TO_FREQ[15:2]: read_value = {16'd0, seq_to_freq};
      ADDR_SEQ_TO_RADIUS[15:2]: read_value = {16'd0, seq_to_radius};
      ADDR_SEQ_TO_DD[15:2]: read_value = {16'd0, seq_to_dd};
      ADDR_SEQ_SLIP_MAX[15:2]: read_value = {16'd0, seq_slip_max};
      ADDR_SEQ_TR_ERR_MAX[15:2]: read_value = {16'd0, seq_tr_err_max};

      ADDR_CAP_CTRL[15:2]: read_value = image_cap_ctrl;
      ADDR_CAP_STATUS[15:2]: begin
        read_value = {30'd0, st_cap_done, st_cap_busy};
        read_only  = 1'b1;
      end
      ADDR_CAP_ADDR[15:2]: read_value = image_cap_addr;
      ADDR_CAP_DATA[15:2]: begin
        read_value = {8'd0, st_cap_data};
        read_only  = 1'b1;
      end
      default: read_hit = 1'b0;
    endcase
  end

  // storage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmon_log2_symbols <= RST_PMON_LOG2_SYMBOLS;
      pmon_snr_min      <= RST_PMON_SNR_MIN;
      seq_to_signal     <= RST_SEQ_TO_SIGNAL;
      seq_to_scan       <= RST_SEQ_TO_SCAN;
      seq_to_timing     <= RST_SEQ_TO_TIMING;
      seq_to_cma        <= RST_SEQ_TO_CMA;
      seq_to_freq       <= RST_SEQ_TO_FREQ;
      seq_to_radius     <= RST_SEQ_TO_RADIUS;
      seq_to_dd         <= RST_SEQ_TO_DD;
      seq_slip_max      <= RST_SEQ_SLIP_MAX;
      seq_tr_err_max    <= RST_SEQ_TR_ERR_MAX;
      cap_tap           <= 4'd0;
      cap_pol           <= 1'b0;
      cap_trig          <= 4'd0;
      cap_word          <= 6'd0;
      cap_lane          <= 16'd0;
    end else if (write) begin
      case (write_word)
        ADDR_PMON_CTRL[15:2]: pmon_log2_symbols <= merged[4:0];
        ADDR_PMON_SNR_MIN[15:2]: pmon_snr_min <= merged[15:0];
        ADDR_SEQ_TO_SIGNAL[15:2]: seq_to_signal <= merged[15:0];
        ADDR_SEQ_TO_SCAN[15:2]: seq_to_scan <= merged[15:0];
        ADDR_SEQ_TO_TIMING[15:2]: seq_to_timing <= merged[15:0];
        ADDR_SEQ_TO_CMA[15:2]: seq_to_cma <= merged[15:0];
        ADDR_SEQ_TO_FREQ[15:2]: seq_to_freq <= merged[15:0];
        ADDR_SEQ_TO_RADIUS[15:2]: seq_to_radius <= merged[15:0];
        ADDR_SEQ_TO_DD[15:2]: seq_to_dd <= merged[15:0];
        ADDR_SEQ_SLIP_MAX[15:2]: seq_slip_max <= merged[15:0];
        ADDR_SEQ_TR_ERR_MAX[15:2]: seq_tr_err_max <= merged[15:0];

        ADDR_CAP_CTRL[15:2]: begin
          cap_tap  <= merged[CAP_CTRL_TAP_LSB+:4];
          cap_pol  <= merged[CAP_CTRL_POL_BIT];
          cap_trig <= merged[CAP_CTRL_TRIG_LSB+:4];
        end
        ADDR_CAP_ADDR[15:2]: begin
          cap_word <= merged[5:0];
          cap_lane <= merged[CAP_ADDR_LANE_LSB+:16];
        end
        default: ;
      endcase
    end
  end

endmodule

`default_nettype wire
