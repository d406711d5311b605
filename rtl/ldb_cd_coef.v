`default_nettype none

module ldb_cd_coef #(
    parameter integer LANES = 256
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           cdc_start,
    input  wire [                                   15:0] cdc_disp,
    output wire                                           cdc_busy,
    output reg                                            cdc_done,
    output reg                                            cdc_wr_en,
    output reg  [                                    5:0] cdc_wr_step,
    output reg  [24*((LANES <= 64) ? 4 : LANES / 16)-1:0] cdc_wr_data
);

  `include "ldb_cd_params.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_MUL = 3'd1;
  localparam [2:0] ST_SUM = 3'd2;
  localparam [2:0] ST_INIT = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;

  localparam integer PROD_HI_W = 26;
  localparam integer PROD_LO_W = 25;
  localparam integer LAST_RUN = GEN_M - 1;
  localparam integer LAST_INIT = GEN_G - 1;
  localparam [STEP_W:0] COUNT_LAST_RUN = LAST_RUN[STEP_W:0];
  localparam [STEP_W:0] COUNT_LAST_INIT = LAST_INIT[STEP_W:0];
  localparam [FR-1:0] ROUND_OFFSET = {{(FR - 1) {1'b0}}, 1'b1} << (FR - 11);
  localparam integer LOW_W = FR / 2;
  localparam integer HIGH_W = FR - LOW_W;

  reg        [          2:0] state;
  reg        [     STEP_W:0] count;
  reg signed [         16:0] disp_q;
  reg signed [PROD_HI_W-1:0] prod_hi;
  reg signed [PROD_LO_W-1:0] prod_lo;
  reg        [       FR-1:0] a_twice;
  reg        [       FR-1:0] a_twice_g;
  reg        [       FR-1:0] a_twice_gg;
  reg        [       FR-1:0] init_u;
  reg        [       FR-1:0] init_v;
  reg        [       FR-1:0] init_w;
  reg        [       FR-1:0] phase      [0:GEN_G-1];
  reg        [       FR-1:0] delta      [0:GEN_G-1];
  reg                        last_q;

  wire       [       FR-1:0] prod_sum;

  // The accumulators add as two halves with both upper sums formed beside the lower one.
  // A single 36-bit add was built as a ripple and missed the clock at 16 lanes.
  function automatic [FR-1:0] add_split(input [FR-1:0] left, input [FR-1:0] right);
    reg [LOW_W:0] low_sum;
    reg [HIGH_W-1:0] high_sum;
    reg [HIGH_W-1:0] high_sum_carry;
    begin
      low_sum = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
      high_sum = left[FR-1:LOW_W] + right[FR-1:LOW_W];
      high_sum_carry = left[FR-1:LOW_W] + right[FR-1:LOW_W] + 1'b1;
      add_split = {low_sum[LOW_W] ? high_sum_carry : high_sum, low_sum[LOW_W-1:0]};
    end
  endfunction

  wire run_last = (state == ST_RUN) && (count == COUNT_LAST_RUN);

  assign cdc_busy = (state != ST_IDLE) || cdc_wr_en;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      count <= {(STEP_W + 1) {1'b0}};
      cdc_wr_en <= 1'b0;
      last_q <= 1'b0;
      cdc_done <= 1'b0;
    end else begin
      cdc_done <= last_q && !cdc_start;
      if (cdc_start) begin
        state <= ST_MUL;
        cdc_wr_en <= 1'b0;
        last_q <= 1'b0;
      end else begin
        cdc_wr_en <= (state == ST_RUN);
        last_q <= run_last;
        case (state)
          ST_MUL:  state <= ST_SUM;
          ST_SUM: begin
            state <= ST_INIT;
            count <= {(STEP_W + 1) {1'b0}};
          end
          ST_INIT: begin
            if (count == COUNT_LAST_INIT) begin
              state <= ST_RUN;
              count <= {(STEP_W + 1) {1'b0}};
            end else begin
              count <= count + 1'b1;
            end
          end
          ST_RUN: begin
            if (run_last) state <= ST_IDLE;
            count <= count + 1'b1;
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // dispersion to phase step
  always @(posedge clk) begin
    if (cdc_start) disp_q <= $signed({cdc_disp[15], cdc_disp});
    prod_hi <= disp_q * $signed(11'sd991);
    prod_lo <= disp_q * $signed(10'sd284);
  end

  // products are taken modulo 2^FR, so sign extend or truncate to FR bits
  generate
    if (FR > PROD_HI_W + 10) begin : gen_sum_wide
      wire [FR-1:0] hi_part = {{(FR - PROD_HI_W - 10) {prod_hi[PROD_HI_W-1]}}, prod_hi, 10'd0};
      wire [FR-1:0] lo_part = {{(FR - PROD_LO_W) {prod_lo[PROD_LO_W-1]}}, prod_lo};
      assign prod_sum = hi_part + lo_part;
    end else begin : gen_sum_narrow
      wire [FR-1:0] hi_part = {prod_hi[FR-11:0], 10'd0};
      wire [FR-1:0] lo_part = {{(FR - PROD_LO_W) {prod_lo[PROD_LO_W-1]}}, prod_lo};
      assign prod_sum = hi_part + lo_part;
    end
  endgenerate

  // serial start values
  always @(posedge clk) begin
    if (state == ST_SUM) begin
      a_twice <= prod_sum[FR-1:0] << 1;
      a_twice_g <= prod_sum[FR-1:0] << (1 + LOG2_G);
      a_twice_gg <= prod_sum[FR-1:0] << (1 + 2 * LOG2_G);
      init_u <= ROUND_OFFSET;
      init_v <= prod_sum[FR-1:0];
      init_w <= prod_sum[FR-1:0] << (2 * LOG2_G);
    end else if (state == ST_INIT) begin
      init_u <= add_split(init_u, init_v);
      init_v <= add_split(init_v, a_twice);
      init_w <= add_split(init_w, a_twice_g);
    end
  end

  // accumulators
  genvar g;
  generate
    for (g = 0; g < GEN_G; g = g + 1) begin : gen_acc
      always @(posedge clk) begin
        if (state == ST_INIT) begin
          if (g == GEN_G - 1) begin
            phase[g] <= init_u;
            delta[g] <= init_w;
          end else begin
            phase[g] <= phase[g+1];
            delta[g] <= delta[g+1];
          end
        end else if (state == ST_RUN) begin
          phase[g] <= add_split(phase[g], delta[g]);
          delta[g] <= add_split(delta[g], a_twice_gg);
        end
      end

      wire signed [11:0] cos_value;
      wire signed [11:0] sin_value;

      ldb_cd_sincos u_sincos (
          .phase  (phase[g][FR-1-:10]),
          .cos_out(cos_value),
          .sin_out(sin_value)
      );

      always @(posedge clk) begin
        if (state == ST_RUN) cdc_wr_data[24*g+:24] <= {sin_value, cos_value};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (state == ST_RUN) cdc_wr_step <= count[STEP_W-1:0];
  end

endmodule

`default_nettype wire
