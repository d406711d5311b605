`default_nettype none

module ldb_regs_sections (
    input  wire          clk,
    // one reset copy per section, the last for the skew coefficients
    input  wire [   6:0] sec_rst_n,
    input  wire          write,
    input  wire [  31:0] merged,
    input  wire [   2:0] sec_index,
    input  wire [   1:0] sec_field,
    input  wire          sec_reg_hit,
    input  wire          sec_coef_hit,
    input  wire [   6:0] sec_coef_index,
    input  wire          skew_coef_hit,
    input  wire [   4:0] skew_coef_index,
    output wire [   5:0] sec_bypass,
    output wire [   5:0] sec_taylor2,
    output wire [   5:0] sec_smooth_en,
    output wire [  29:0] sec_taps,
    output wire [  95:0] sec_disp,
    output wire [  95:0] sec_gamma,
    output wire [ 179:0] sec_smooth,
    output wire [1559:0] sec_coef,
    output wire [ 383:0] skew_coef
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SECTIONS = 6;
  localparam integer SKEW_COEFS = 32;
  localparam integer SKEW_COEF_W = 12;
  localparam integer COEF_W = 20;

  genvar section, tap, coef;

  generate
    for (section = 0; section < SECTIONS; section = section + 1) begin : g_sec
      reg bypass_q;
      reg taylor2_q;
      reg smooth_en_q;
      reg [4:0] taps_q;
      reg [15:0] disp_q;
      reg [15:0] gamma_q;
      reg [29:0] smooth_q;
      localparam [2:0] SECTION_ID = section;
      wire selected = write && sec_reg_hit && (sec_index == SECTION_ID);

      always @(posedge clk or negedge sec_rst_n[section]) begin
        if (!sec_rst_n[section]) begin
          bypass_q    <= RST_SEC_BYPASS;
          taylor2_q   <= 1'b0;
          smooth_en_q <= 1'b0;
          taps_q      <= RST_SEC_TAPS;
          disp_q      <= 16'd0;
          gamma_q     <= 16'd0;
          smooth_q    <= {20'd0, RST_SEC_SMOOTH_C0};
        end else if (selected) begin
          case (sec_field)
            2'd0: begin
              bypass_q    <= merged[SEC_CTRL_BYPASS_BIT];
              taylor2_q   <= merged[SEC_CTRL_TAYLOR2_BIT];
              smooth_en_q <= merged[SEC_CTRL_SMOOTH_EN_BIT];
              taps_q      <= merged[SEC_CTRL_TAPS_LSB+:5];
            end
            2'd1: disp_q <= merged[15:0];
            2'd2: gamma_q <= merged[15:0];
            default: smooth_q <= merged[29:0];
          endcase
        end
      end

      assign sec_bypass[section] = bypass_q;
      assign sec_taylor2[section] = taylor2_q;
      assign sec_smooth_en[section] = smooth_en_q;
      assign sec_taps[5*section+:5] = taps_q;
      assign sec_disp[16*section+:16] = disp_q;
      assign sec_gamma[16*section+:16] = gamma_q;
      assign sec_smooth[30*section+:30] = smooth_q;

      for (tap = 0; tap < SEC_COEF_TAPS; tap = tap + 1) begin : g_tap
        reg [COEF_W-1:0] coef_q;
        localparam integer COEF_VALUE = SEC_COEF_TAPS * section + tap;
        localparam [6:0] COEF_ID = COEF_VALUE[6:0];
        wire coef_selected = write && sec_coef_hit && (sec_coef_index == COEF_ID);

        always @(posedge clk or negedge sec_rst_n[section]) begin
          if (!sec_rst_n[section])
            coef_q <= (tap == 0) ? {10'd0, RST_SEC_COEF_CENTRE} : {COEF_W{1'b0}};
          else if (coef_selected) coef_q <= {merged[SEC_COEF_IM_LSB+:10], merged[9:0]};
        end

        assign sec_coef[COEF_W*(SEC_COEF_TAPS*section+tap)+:COEF_W] = coef_q;
      end
    end

    for (coef = 0; coef < SKEW_COEFS; coef = coef + 1) begin : g_skew
      reg [SKEW_COEF_W-1:0] coef_q;
      localparam [4:0] COEF_ID = coef;
      wire coef_selected = write && skew_coef_hit && (skew_coef_index == COEF_ID);

      always @(posedge clk or negedge sec_rst_n[SECTIONS]) begin
        if (!sec_rst_n[SECTIONS]) begin
          coef_q <= (coef % 8 == RST_ING_SKEW_CENTRE_TAP) ? RST_ING_SKEW_COEF_CENTRE :
              {SKEW_COEF_W{1'b0}};
        end else if (coef_selected) begin
          coef_q <= merged[SKEW_COEF_W-1:0];
        end
      end

      assign skew_coef[SKEW_COEF_W*coef+:SKEW_COEF_W] = coef_q;
    end
  endgenerate

endmodule

`default_nettype wire
