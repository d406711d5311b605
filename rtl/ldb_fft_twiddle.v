`default_nettype none

module ldb_fft_twiddle #(
    parameter [31:0] COEF0 = 32'h0000_4000,
    parameter [31:0] COEF1 = 32'h0000_4000,
    parameter integer CONJ = 0
) (
    input  wire        clk,
    // unused where both coefficients are equal
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] din,
    output wire [31:0] dout
);

  localparam [31:0] ONE = 32'h0000_4000;
  localparam [31:0] MINUS_J = 32'hc000_0000;
  localparam integer PART_W = 16;
  localparam integer PROD_W = 32;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer FRAC = 14;

  localparam signed [PART_W-1:0] COEF0_RE = COEF0[15:0];
  localparam signed [PART_W-1:0] COEF0_IM = (CONJ != 0) ? -$signed(COEF0[31:16]) : COEF0[31:16];
  localparam signed [PART_W-1:0] COEF1_RE = COEF1[15:0];
  localparam signed [PART_W-1:0] COEF1_IM = (CONJ != 0) ? -$signed(COEF1[31:16]) : COEF1[31:16];

  generate
    if (COEF0 == ONE && COEF1 == ONE) begin : g_one
      reg [31:0] delay_q[0:1];

      always @(posedge clk) begin
        delay_q[0] <= din;
        delay_q[1] <= delay_q[0];
      end

      assign dout = delay_q[1];
    end else if (COEF0 == MINUS_J && COEF1 == MINUS_J) begin : g_quarter
      wire [PART_W-1:0] din_re = din[15:0];
      wire [PART_W-1:0] din_im = din[31:16];
      reg [31:0] delay_q[0:1];

      // -j or, conjugated, +j
      always @(posedge clk) begin
        if (CONJ != 0) delay_q[0] <= {din_re, -din_im};
        else delay_q[0] <= {-din_re, din_im};
        delay_q[1] <= delay_q[0];
      end

      assign dout = delay_q[1];
    end else begin : g_multiply
      wire signed [PART_W-1:0] din_re = din[15:0];
      wire signed [PART_W-1:0] din_im = din[31:16];
      reg signed [PROD_W-1:0] re_re_q;
      reg signed [PROD_W-1:0] im_im_q;
      reg signed [PROD_W-1:0] re_im_q;
      reg signed [PROD_W-1:0] im_re_q;
      wire signed [SUM_W-1:0] sum_re = re_re_q - im_im_q;
      wire signed [SUM_W-1:0] sum_im = re_im_q + im_re_q;
      wire signed [PART_W-1:0] round_re;
      wire signed [PART_W-1:0] round_im;
      reg [31:0] product_q;

      // both constant products are formed and the select picks one, which is faster than
      // a general multiplier behind a coefficient mux
      always @(posedge clk) begin
        re_re_q <= sel ? din_re * COEF1_RE : din_re * COEF0_RE;
        im_im_q <= sel ? din_im * COEF1_IM : din_im * COEF0_IM;
        re_im_q <= sel ? din_re * COEF1_IM : din_re * COEF0_IM;
        im_re_q <= sel ? din_im * COEF1_RE : din_im * COEF0_RE;
      end

      // sums, rounded
      ldb_round_sat #(
          .IN_W (SUM_W),
          .SHIFT(FRAC),
          .OUT_W(PART_W)
      ) u_round_re (
          .din (sum_re),
          .dout(round_re)
      );

      ldb_round_sat #(
          .IN_W (SUM_W),
          .SHIFT(FRAC),
          .OUT_W(PART_W)
      ) u_round_im (
          .din (sum_im),
          .dout(round_im)
      );

      always @(posedge clk) begin
        product_q <= {round_im, round_re};
      end

      assign dout = product_q;
    end
  endgenerate

endmodule

`default_nettype wire
