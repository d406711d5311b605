`default_nettype none

module ldb_tr_corr #(
    parameter integer LANES = 256
) (
    input  wire                    clk,
    input  wire [            15:0] cdc_disp,
    input  wire [            95:0] sh_sec_disp,
    input  wire [             5:0] sh_sec_ctrl_bypass,
    input  wire [            15:0] regs_cd_secsum,
    input  wire                    regs_bank_busy,
    output wire [24*(LANES/4)-1:0] corr_next
);

  `include "ldb_cd_params.vh"

  localparam integer SLOTS = LANES / 4;
  localparam integer THETA_W = 24 + LOG2_N;
  localparam [THETA_W-1:0] THETA_ROUND = {{(THETA_W - 1) {1'b0}}, 1'b1} << (13 + LOG2_N);
  localparam signed [18:0] SEC_MAX = 19'sd32767;
  localparam signed [18:0] SEC_MIN = -19'sd32767;
  localparam signed [10:0] DISP_HIGH = -11'sd991;
  localparam signed [9:0] DISP_LOW = -10'sd284;

  // section sum, saturated to 16 bits
  reg signed [16:0] pair_sum [0:2];
  reg signed [15:0] bulk_q;
  reg signed [15:0] bulk_qq;
  reg signed [15:0] active_q;
  reg               bank_q;
  reg signed [15:0] sec_sum;
  reg signed [16:0] total;

  integer           p;
  always @(posedge clk) begin
    for (p = 0; p < 3; p = p + 1) begin
      pair_sum[p] <= (sh_sec_ctrl_bypass[2*p] ? 17'sd0 :
                      $signed({sh_sec_disp[32*p+15], sh_sec_disp[32*p+:16]})) +
          (sh_sec_ctrl_bypass[2*p+1] ? 17'sd0 :
           $signed({sh_sec_disp[32*p+31], sh_sec_disp[32*p+16+:16]}));
    end
    bulk_q   <= cdc_disp;
    bulk_qq  <= bulk_q;
    active_q <= regs_cd_secsum;
    bank_q   <= regs_bank_busy;
  end

  wire signed [18:0] sec_wide = {{2{pair_sum[0][16]}}, pair_sum[0]} + {{2{pair_sum[1][16]}}, pair_sum[1]}
      + {{2{pair_sum[2][16]}}, pair_sum[2]};

  // a bank swap keeps the active sections, so host edits of the shadow must not reach it
  always @(posedge clk) begin
    if (bank_q) sec_sum <= active_q;
    else if (sec_wide > SEC_MAX) sec_sum <= 16'sd32767;
    else if (sec_wide < SEC_MIN) sec_sum <= -16'sd32767;
    else sec_sum <= sec_wide[15:0];
    total <= bulk_qq + sec_sum;
  end

  // total times the dispersion constant, modulo 2^THETA_W
  reg signed [26:0] prod_hi;
  reg signed [25:0] prod_lo;
  reg [THETA_W-1:0] base;

  // The registers hold the link dispersion, and the correction needs its negation. The
  // constant carries the sign, so no negate is added to the path.
  always @(posedge clk) begin
    prod_hi <= total * DISP_HIGH;
    prod_lo <= total * DISP_LOW;
  end

  wire [THETA_W-1:0] hi_part = {{(THETA_W - 27) {prod_hi[26]}}, prod_hi} << 10;
  wire [THETA_W-1:0] lo_part = {{(THETA_W - 26) {prod_lo[25]}}, prod_lo};

  always @(posedge clk) base <= hi_part + lo_part;

  // phase of each offset and its table value
  genvar d;
  generate
    for (d = 0; d < SLOTS; d = d + 1) begin : gen_offset
      localparam integer DELTA = d - LANES / 8;
      localparam [7:0] DELTA_CODE = DELTA[7:0];

      wire [THETA_W-1:0] theta_full = base * {{(THETA_W - 8) {DELTA_CODE[7]}}, DELTA_CODE} + THETA_ROUND;
      wire [THETA_W-11:0] unused_theta_fraction = theta_full[THETA_W-11:0];
      reg [9:0] theta;
      reg [23:0] value;
      wire signed [11:0] cos_value;
      wire signed [11:0] sin_value;

      always @(posedge clk) theta <= theta_full[THETA_W-1-:10];

      ldb_cd_sincos u_sincos (
          .phase  (theta),
          .cos_out(cos_value),
          .sin_out(sin_value)
      );

      always @(posedge clk) value <= {sin_value, cos_value};

      assign corr_next[24*d+:24] = value;
    end
  endgenerate

endmodule

`default_nettype wire
