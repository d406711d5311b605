`default_nettype none

module ldb_regs_ctrl #(
    parameter integer LANES = 256
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire [13:0] word,
    input  wire [13:0] write_word,
    input  wire [31:0] merged,
    input  wire        seq_llr_en,
    input  wire        seq_tr_en,
    input  wire        seq_foe_en,
    input  wire        seq_cpr_en,
    input  wire [ 1:0] seq_mimo_mode,
    input  wire        format_changing,
    input  wire        format_done,
    input  wire        commit_busy,
    input  wire        stall,
    input  wire        cdc_busy,
    input  wire [ 3:0] st_seq_state,
    input  wire        st_locked,
    input  wire        st_los,
    input  wire        st_cd_bank_sel,
    input  wire        st_cap_busy,
    input  wire        st_cap_done,
    input  wire [ 9:0] irq_status,
    output reg         ctrl_auto,
    output reg  [ 9:0] irq_enable,
    output reg  [15:0] stall_clocks,
    output reg         eff_llr_en,
    output reg         eff_tr_en,
    output reg         eff_foe_en,
    output reg         eff_cpr_en,
    output reg  [ 1:0] eff_mimo_mode,
    output reg         read_hit,
    output reg         read_only,
    output reg  [31:0] read_value
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES_VALUE = LANES;
  localparam [8:0] LANES_FIELD = LANES_VALUE[8:0];

  reg ctrl_llr_en;
  reg ctrl_tr_en;
  reg ctrl_foe_en;
  reg ctrl_cpr_en;
  reg [1:0] ctrl_mimo_mode;

  // Effective sequencer fields. The seq_* inputs select between two values formed from registers,
  // so they meet one multiplexer before the output register. The sequencer samples format_done and
  // leaves LOCKED two clocks after it, so its LLR enable is held off until then.
  reg format_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) format_done_q <= 1'b0;
    else format_done_q <= format_done;
  end

  wire llr_en_seq = (ctrl_auto || ctrl_llr_en) && !format_changing && !format_done && !format_done_q;
  wire llr_en_host = !ctrl_auto && ctrl_llr_en && !format_changing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eff_llr_en    <= 1'b0;
      eff_tr_en     <= 1'b0;
      eff_foe_en    <= 1'b0;
      eff_cpr_en    <= 1'b0;
      eff_mimo_mode <= 2'd0;
    end else begin
      eff_llr_en    <= seq_llr_en ? llr_en_seq : llr_en_host;
      eff_tr_en     <= ctrl_auto ? seq_tr_en : ctrl_tr_en;
      eff_foe_en    <= ctrl_auto ? seq_foe_en : ctrl_foe_en;
      eff_cpr_en    <= ctrl_auto ? seq_cpr_en : ctrl_cpr_en;
      eff_mimo_mode <= ctrl_auto ? seq_mimo_mode : ctrl_mimo_mode;
    end
  end

  // register images
  wire [31:0] image_ctrl = {
    25'd0, ctrl_mimo_mode, ctrl_cpr_en, ctrl_foe_en, ctrl_tr_en, ctrl_llr_en, ctrl_auto
  };
  wire [31:0] image_ctrl_eff = {
    25'd0, eff_mimo_mode, eff_cpr_en, eff_foe_en, eff_tr_en, eff_llr_en, 1'b0
  };
  wire [31:0] image_status = {
    18'd0,
    st_cap_done,
    st_cap_busy,
    st_seq_state,
    2'd0,
    stall,
    st_locked,
    st_los,
    st_cd_bank_sel,
    cdc_busy,
    commit_busy
  };

  // readback
  always @(*) begin
    read_hit   = 1'b1;
    read_only  = 1'b0;
    read_value = 32'd0;

    case (word)
      ADDR_ID[15:2]: begin
        read_value = RST_ID;
        read_only  = 1'b1;
      end
      ADDR_PARAMS[15:2]: begin
        read_value = {RST_VERSION, 7'd0, LANES_FIELD};
        read_only  = 1'b1;
      end
      ADDR_CTRL[15:2]: read_value = image_ctrl;
      ADDR_COMMIT[15:2]: read_value = 32'd0;
      ADDR_STATUS[15:2]: begin
        read_value = image_status;
        read_only  = 1'b1;
      end
      ADDR_IRQ_STATUS[15:2]: read_value = {22'd0, irq_status};
      ADDR_IRQ_ENABLE[15:2]: read_value = {22'd0, irq_enable};
      ADDR_STALL_CLOCKS[15:2]: read_value = {16'd0, stall_clocks};
      ADDR_CTRL_EFF[15:2]: begin
        read_value = image_ctrl_eff;
        read_only  = 1'b1;
      end
      default: read_hit = 1'b0;
    endcase
  end

  // storage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_auto      <= 1'b0;
      ctrl_llr_en    <= 1'b0;
      ctrl_tr_en     <= 1'b0;
      ctrl_foe_en    <= 1'b0;
      ctrl_cpr_en    <= 1'b0;
      ctrl_mimo_mode <= 2'd0;
      irq_enable     <= {IRQ_BITS{1'b0}};
      stall_clocks   <= RST_STALL_CLOCKS;
    end else if (write) begin
      case (write_word)
        ADDR_CTRL[15:2]: begin
          ctrl_auto      <= merged[CTRL_AUTO_BIT];
          ctrl_llr_en    <= merged[CTRL_LLR_EN_BIT];
          ctrl_tr_en     <= merged[CTRL_TR_EN_BIT];
          ctrl_foe_en    <= merged[CTRL_FOE_EN_BIT];
          ctrl_cpr_en    <= merged[CTRL_CPR_EN_BIT];
          ctrl_mimo_mode <= merged[CTRL_MIMO_MODE_LSB+:2];
        end
        ADDR_IRQ_ENABLE[15:2]: irq_enable <= merged[IRQ_BITS-1:0];
        ADDR_STALL_CLOCKS[15:2]: stall_clocks <= merged[15:0];
        default: ;
      endcase
    end
  end

endmodule

`default_nettype wire
