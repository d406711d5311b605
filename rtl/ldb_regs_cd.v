`default_nettype none

module ldb_regs_cd #(
    parameter integer LANES = 256
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire [13:0] word,
    input  wire [13:0] write_word,
    input  wire [31:0] merged,
    input  wire        ctrl_auto,
    input  wire [15:0] seq_scan_est,
    input  wire        scan_host_done,
    input  wire [15:0] scan_result,
    input  wire [15:0] cd_active,
    input  wire [15:0] cd_secsum,
    input  wire [15:0] st_tr_phase,
    input  wire [15:0] st_tr_err,
    input  wire [31:0] st_scan_cost,
    output reg  [15:0] cd_disp,
    output reg  [ 4:0] cd_trim,
    output reg  [10:0] cd_edge,
    output reg  [ 4:0] tr_kp_shift,
    output reg  [ 4:0] tr_ki_shift,
    output reg  [ 3:0] scan_log2_blocks,
    output reg  [15:0] scan_coarse,
    output reg  [15:0] scan_fine,
    output reg  [15:0] eff_scan_est,
    output reg         read_hit,
    output reg         read_only,
    output reg         read_shadow,
    output reg  [31:0] read_value
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RST_CD_EDGE_VALUE = 2 * LANES;
  localparam [10:0] RST_CD_EDGE = RST_CD_EDGE_VALUE[10:0];

  reg [15:0] scan_est;

  // register images
  wire [31:0] image_tr_gain = {19'd0, tr_ki_shift, 3'd0, tr_kp_shift};
  wire [31:0] image_scan_ctrl = {20'd0, scan_log2_blocks, 8'd0};

  // readback
  always @(*) begin
    read_hit    = 1'b1;
    read_only   = 1'b0;
    read_shadow = 1'b0;
    read_value  = 32'd0;

    case (word)
      ADDR_CD_DISP[15:2]: begin
        read_value  = {16'd0, cd_disp};
        read_shadow = 1'b1;
      end
      ADDR_CD_TRIM[15:2]: begin
        read_value  = {27'd0, cd_trim};
        read_shadow = 1'b1;
      end
      ADDR_CD_EDGE[15:2]: begin
        read_value  = {21'd0, cd_edge};
        read_shadow = 1'b1;
      end
      ADDR_CD_ACTIVE[15:2]: begin
        read_value = {16'd0, cd_active};
        read_only  = 1'b1;
      end
      ADDR_CD_SECSUM[15:2]: begin
        read_value = {16'd0, cd_secsum};
        read_only  = 1'b1;
      end
      ADDR_TR_GAIN[15:2]: read_value = image_tr_gain;
      ADDR_TR_PHASE[15:2]: read_value = {16'd0, st_tr_phase};
      ADDR_TR_ERR[15:2]: begin
        read_value = {16'd0, st_tr_err};
        read_only  = 1'b1;
      end
      ADDR_SCAN_CTRL[15:2]: read_value = image_scan_ctrl;
      ADDR_SCAN_STEP[15:2]: read_value = {scan_fine, scan_coarse};
      ADDR_SCAN_EST[15:2]: read_value = {16'd0, scan_est};
      ADDR_SCAN_COST[15:2]: begin
        read_value = st_scan_cost;
        read_only  = 1'b1;
      end
      default: read_hit = 1'b0;
    endcase
  end

  // storage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_disp          <= 16'd0;
      cd_trim          <= 5'd0;
      cd_edge          <= RST_CD_EDGE;
      tr_kp_shift      <= RST_TR_KP_SHIFT;
      tr_ki_shift      <= RST_TR_KI_SHIFT;
      scan_log2_blocks <= RST_SCAN_LOG2_BLOCKS;
      scan_coarse      <= RST_SCAN_COARSE;
      scan_fine        <= RST_SCAN_FINE;
      scan_est         <= 16'd0;
      eff_scan_est     <= 16'd0;
    end else begin
      eff_scan_est <= ctrl_auto ? seq_scan_est : scan_est;

      if (write) begin
        case (write_word)
          ADDR_CD_DISP[15:2]: cd_disp <= merged[15:0];
          ADDR_CD_TRIM[15:2]: cd_trim <= merged[4:0];
          ADDR_CD_EDGE[15:2]: cd_edge <= merged[10:0];
          ADDR_TR_GAIN[15:2]: begin
            tr_kp_shift <= merged[4:0];
            tr_ki_shift <= merged[TR_GAIN_KI_SHIFT_LSB+:5];
          end
          ADDR_SCAN_CTRL[15:2]: scan_log2_blocks <= merged[SCAN_CTRL_LOG2_BLOCKS_LSB+:4];
          ADDR_SCAN_STEP[15:2]: begin
            scan_coarse <= merged[15:0];
            scan_fine   <= merged[SCAN_STEP_FINE_LSB+:16];
          end
          ADDR_SCAN_EST[15:2]: scan_est <= merged[15:0];
          default: ;
        endcase
      end

      // a host scan result wins over a write in the same clock
      if (scan_host_done) scan_est <= scan_result;
    end
  end

endmodule

`default_nettype wire
