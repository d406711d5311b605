`default_nettype none

module ldb_fft_bfly #(
    parameter integer INVERSE = 0,
    parameter integer ROTATE  = 0
) (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output reg  [31:0] top,
    output reg  [31:0] bot
);

  localparam integer PART_W = 16;
  localparam integer SUM_W = PART_W + 1;

  wire signed [PART_W-1:0] a_re = a[15:0];
  wire signed [PART_W-1:0] a_im = a[31:16];
  wire signed [PART_W-1:0] b_re = b[15:0];
  wire signed [PART_W-1:0] b_im = b[31:16];

  generate
    if (INVERSE == 0) begin : g_forward
      // Bit 1 of each sum or difference comes from the two low bits of the operands, so the
      // ties-to-even carry in does not wait for the full add.
      wire signed [SUM_W-1:0] even_sum_re = {{(SUM_W - 1) {1'b0}}, sum_bit1(a_re[1:0], b_re[1:0])};
      wire signed [SUM_W-1:0] even_sum_im = {{(SUM_W - 1) {1'b0}}, sum_bit1(a_im[1:0], b_im[1:0])};
      wire signed [SUM_W-1:0] even_diff_im = {
        {(SUM_W - 1) {1'b0}}, diff_bit1(a_im[1:0], b_im[1:0])
      };

      // the sign copy above bit 15 is dropped, because the halved sum fits 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] top_re = (a_re + b_re + even_sum_re) >>> 1;
      wire signed [SUM_W-1:0] top_im = (a_im + b_im + even_sum_im) >>> 1;
      wire signed [SUM_W-1:0] bot_re;
      wire signed [SUM_W-1:0] bot_im;
      /* verilator lint_on UNUSEDSIGNAL */

      // -j after rounding, and ties to even is symmetric, so the negated part rounds b - a
      if (ROTATE != 0) begin : g_rotate
        wire signed [SUM_W-1:0] even_back_re = {
          {(SUM_W - 1) {1'b0}}, diff_bit1(b_re[1:0], a_re[1:0])
        };
        assign bot_re = (a_im - b_im + even_diff_im) >>> 1;
        assign bot_im = (b_re - a_re + even_back_re) >>> 1;
      end else begin : g_plain
        wire signed [SUM_W-1:0] even_diff_re = {
          {(SUM_W - 1) {1'b0}}, diff_bit1(a_re[1:0], b_re[1:0])
        };
        assign bot_re = (a_re - b_re + even_diff_re) >>> 1;
        assign bot_im = (a_im - b_im + even_diff_im) >>> 1;
      end

      always @(posedge clk) begin
        top <= {top_im[PART_W-1:0], top_re[PART_W-1:0]};
        bot <= {bot_im[PART_W-1:0], bot_re[PART_W-1:0]};
      end
    end else begin : g_inverse
      wire signed [ SUM_W-1:0] top_re;
      wire signed [ SUM_W-1:0] top_im;
      wire signed [ SUM_W-1:0] bot_re;
      wire signed [ SUM_W-1:0] bot_im;
      wire signed [PART_W-1:0] sat_top_re;
      wire signed [PART_W-1:0] sat_top_im;
      wire signed [PART_W-1:0] sat_bot_re;
      wire signed [PART_W-1:0] sat_bot_im;

      // +j on the lower input
      if (ROTATE != 0) begin : g_rotate
        assign top_re = a_re - b_im;
        assign top_im = a_im + b_re;
        assign bot_re = a_re + b_im;
        assign bot_im = a_im - b_re;
      end else begin : g_plain
        assign top_re = a_re + b_re;
        assign top_im = a_im + b_im;
        assign bot_re = a_re - b_re;
        assign bot_im = a_im - b_im;
      end

      ldb_round_sat #(
          .IN_W (SUM_W),
          .SHIFT(0),
          .OUT_W(PART_W)
      ) u_sat_top_re (
          .din (top_re),
          .dout(sat_top_re)
      );

      ldb_round_sat #(
          .IN_W (SUM_W),
          .SHIFT(0),
          .OUT_W(PART_W)
      ) u_sat_top_im (
          .din (top_im),
          .dout(sat_top_im)
      );

      ldb_round_sat #(
          .IN_W (SUM_W),
          .SHIFT(0),
          .OUT_W(PART_W)
      ) u_sat_bot_re (
          .din (bot_re),
          .dout(sat_bot_re)
      );

      ldb_round_sat #(
          .IN_W (SUM_W),
          .SHIFT(0),
          .OUT_W(PART_W)
      ) u_sat_bot_im (
          .din (bot_im),
          .dout(sat_bot_im)
      );

      always @(posedge clk) begin
        top <= {sat_top_im, sat_top_re};
        bot <= {sat_bot_im, sat_bot_re};
      end
    end
  endgenerate

  // bit 1 of x + y and of x - y
  function sum_bit1;
    input [1:0] x;
    input [1:0] y;
    sum_bit1 = x[1] ^ y[1] ^ (x[0] & y[0]);
  endfunction

  function diff_bit1;
    input [1:0] x;
    input [1:0] y;
    diff_bit1 = x[1] ^ y[1] ^ (~x[0] & y[0]);
  endfunction

endmodule

`default_nettype wire
