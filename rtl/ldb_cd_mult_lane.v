`default_nettype none

module ldb_cd_mult_lane #(
    parameter integer LANES = 256
) (
    input  wire        clk,
    input  wire        mul_word,
    input  wire        mul_half_in,
    input  wire [ 9:0] mul_bin0,
    input  wire [ 9:0] mul_bin1,
    input  wire [10:0] mul_mag0,
    input  wire [10:0] mul_mag1,
    input  wire        mul_sel,
    input  wire        mul_all_pass,
    input  wire [ 4:0] mul_trim,
    input  wire [10:0] mul_edge,
    input  wire [23:0] mul_bank0_mag0,
    input  wire [23:0] mul_bank0_mag1,
    input  wire [23:0] mul_bank1_mag0,
    input  wire [23:0] mul_bank1_mag1,
    input  wire [31:0] mul_x_in,
    input  wire [31:0] mul_y_in,
    output wire [31:0] mul_x_out,
    output wire [31:0] mul_y_out
);

  `include "ldb_cd_params.vh"

  localparam integer BIN_W = 16;
  localparam integer ENTRY_W = 2 * COEF_W;
  localparam integer BE_W = 2 * COEF_W;
  localparam integer BE_SUM_W = BE_W + 1;
  localparam integer TRIM_SHIFT = 8 - LOG2_L;
  localparam [COEF_W-1:0] ONE = COEF_ONE[COEF_W-1:0];

  // bins wait for the port register and the select tree
  reg [2*BIN_W-1:0] x_wait[0:2];
  reg [2*BIN_W-1:0] y_wait[0:2];

  always @(posedge clk) begin
    x_wait[0] <= mul_x_in;
    y_wait[0] <= mul_y_in;
    x_wait[1] <= x_wait[0];
    y_wait[1] <= y_wait[0];
    x_wait[2] <= x_wait[1];
    y_wait[2] <= y_wait[1];
  end

  wire [BIN_W-1:0] x0_re = x_wait[2][0+:BIN_W];
  wire [BIN_W-1:0] x0_im = x_wait[2][BIN_W+:BIN_W];
  wire [BIN_W-1:0] y0_re = y_wait[2][0+:BIN_W];
  wire [BIN_W-1:0] y0_im = y_wait[2][BIN_W+:BIN_W];

  // bank value and trim factor
  wire [ENTRY_W-1:0] entry_bank0 = mul_half_in ? mul_bank0_mag1 : mul_bank0_mag0;
  wire [ENTRY_W-1:0] entry_bank1 = mul_half_in ? mul_bank1_mag1 : mul_bank1_mag0;
  wire [ENTRY_W-1:0] entry = mul_sel ? entry_bank1 : entry_bank0;

  wire [9:0] bin_code = mul_half_in ? mul_bin1 : mul_bin0;
  wire [10:0] mag_code = mul_half_in ? mul_mag1 : mul_mag0;
  wire signed [9:0] trim_product = $signed(mul_trim) * $signed(bin_code);
  wire [9:0] trim_scaled = (-trim_product) <<< TRIM_SHIFT;
  wire signed [COEF_W-1:0] trim_re;
  wire signed [COEF_W-1:0] trim_im;

  ldb_cd_sincos u_trim (
      .phase  (trim_scaled),
      .cos_out(trim_re),
      .sin_out(trim_im)
  );

  // The all-pass bank takes the factor of a zero trim after the table, not a zero trim
  // before the product, so the bank swap of the same clock stays off the trim path.
  wire signed [COEF_W-1:0] trim_zero_re;
  wire signed [COEF_W-1:0] trim_zero_im;

  ldb_cd_sincos u_trim_zero (
      .phase  (10'd0),
      .cos_out(trim_zero_re),
      .sin_out(trim_zero_im)
  );

  // quarter turn of the n/4 delay on the bins, k mod 4 = 2*word + half; the bins are
  // symmetric, so a negation never overflows
  wire [1:0] quarter = {mul_word, mul_half_in};

  function automatic [2*BIN_W-1:0] turn(input [1:0] q, input [BIN_W-1:0] re, input [BIN_W-1:0] im);
    case (q)
      2'd0: turn = {im, re};
      2'd1: turn = {-re, im};
      2'd2: turn = {-im, -re};
      default: turn = {re, -im};
    endcase
  endfunction

  // stage 0: operands
  reg signed [COEF_W-1:0] bank_re;
  reg signed [COEF_W-1:0] bank_im;
  reg signed [COEF_W-1:0] trim_re_q;
  reg signed [COEF_W-1:0] trim_im_q;
  reg zero_q;
  reg [2*BIN_W-1:0] x_q;
  reg [2*BIN_W-1:0] y_q;

  always @(posedge clk) begin
    bank_re <= mul_all_pass ? ONE : entry[COEF_W-1:0];
    bank_im <= mul_all_pass ? {COEF_W{1'b0}} : entry[ENTRY_W-1:COEF_W];
    trim_re_q <= mul_all_pass ? trim_zero_re : trim_re;
    trim_im_q <= mul_all_pass ? trim_zero_im : trim_im;
    zero_q <= !mul_all_pass && (mag_code > mul_edge);
    x_q <= turn(quarter, x0_re, x0_im);
    y_q <= turn(quarter, y0_re, y0_im);
  end

  // stage a: coefficient products
  reg signed [   BE_W-1:0] prod_rr;
  reg signed [   BE_W-1:0] prod_ii;
  reg signed [   BE_W-1:0] prod_ri;
  reg signed [   BE_W-1:0] prod_ir;
  reg                      zero_a;
  reg        [2*BIN_W-1:0] x_a;
  reg        [2*BIN_W-1:0] y_a;

  always @(posedge clk) begin
    prod_rr <= bank_re * trim_re_q;
    prod_ii <= bank_im * trim_im_q;
    prod_ri <= bank_re * trim_im_q;
    prod_ir <= bank_im * trim_re_q;
    zero_a <= zero_q;
    x_a <= x_q;
    y_a <= y_q;
  end

  // stage b: coefficient
  wire signed [BE_SUM_W-1:0] sum_re = prod_rr - prod_ii;
  wire signed [BE_SUM_W-1:0] sum_im = prod_ri + prod_ir;
  wire signed [  COEF_W-1:0] be_re;
  wire signed [  COEF_W-1:0] be_im;

  ldb_round_sat #(
      .IN_W (BE_SUM_W),
      .SHIFT(10),
      .OUT_W(COEF_W)
  ) u_round_be_re (
      .din (sum_re),
      .dout(be_re)
  );

  ldb_round_sat #(
      .IN_W (BE_SUM_W),
      .SHIFT(10),
      .OUT_W(COEF_W)
  ) u_round_be_im (
      .din (sum_im),
      .dout(be_im)
  );

  reg signed [COEF_W-1:0] coef_re_x_b;
  reg signed [COEF_W-1:0] coef_im_x_b;
  reg signed [COEF_W-1:0] coef_re_y_b;
  reg signed [COEF_W-1:0] coef_im_y_b;
  reg [2*BIN_W-1:0] x_b;
  reg [2*BIN_W-1:0] y_b;

  // One coefficient register per polarization halves the load on it. With one register
  // for both products, this stage missed the clock by 1 ps in the assembled top at 16
  // lanes. The keep stops synthesis from joining the copies again.
  (* keep *)
  always @(posedge clk) begin
    coef_re_x_b <= zero_a ? {COEF_W{1'b0}} : be_re;
    coef_im_x_b <= zero_a ? {COEF_W{1'b0}} : be_im;
    coef_re_y_b <= zero_a ? {COEF_W{1'b0}} : be_re;
    coef_im_y_b <= zero_a ? {COEF_W{1'b0}} : be_im;
  end

  always @(posedge clk) begin
    x_b <= x_a;
    y_b <= y_a;
  end

  // stage c and d: bin products and rounding
  ldb_cd_cmul #(
      .A_W  (BIN_W),
      .B_W  (COEF_W),
      .SHIFT(10)
  ) u_mul_x (
      .clk (clk),
      .a   (x_b),
      .b_re(coef_re_x_b),
      .b_im(coef_im_x_b),
      .p   (mul_x_out)
  );

  ldb_cd_cmul #(
      .A_W  (BIN_W),
      .B_W  (COEF_W),
      .SHIFT(10)
  ) u_mul_y (
      .clk (clk),
      .a   (y_b),
      .b_re(coef_re_y_b),
      .b_im(coef_im_y_b),
      .p   (mul_y_out)
  );

endmodule

`default_nettype wire
