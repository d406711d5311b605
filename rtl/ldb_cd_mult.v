`default_nettype none

module ldb_cd_mult #(
    parameter integer LANES = 256
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [      32*LANES-1:0] mul_x0_in,
    input  wire [      32*LANES-1:0] mul_x1_in,
    input  wire [      32*LANES-1:0] mul_y0_in,
    input  wire [      32*LANES-1:0] mul_y1_in,
    input  wire                      mul_valid_in,
    input  wire                      mul_half_in,
    input  wire                      mul_token_in,
    input  wire                      commit_now,
    input  wire                      seq_swap,
    input  wire [               4:0] sh_cd_trim,
    input  wire [              10:0] sh_cd_edge,
    input  wire                      bank_sel,
    input  wire                      bank_written,
    input  wire                      bank_all_pass,
    input  wire [24*(2*LANES+1)-1:0] bank0_values,
    input  wire [24*(2*LANES+1)-1:0] bank1_values,
    output wire                      bank_swap,
    output wire [      32*LANES-1:0] mul_x0_out,
    output wire [      32*LANES-1:0] mul_x1_out,
    output wire [      32*LANES-1:0] mul_y0_out,
    output wire [      32*LANES-1:0] mul_y1_out,
    output reg                       mul_valid_out,
    output reg                       mul_half_out,
    output reg                       mul_token_out
);

  `include "ldb_cd_params.vh"

  localparam integer BIN_W = 16;
  localparam integer ENTRY_W = 2 * COEF_W;
  localparam integer BE_W = 2 * COEF_W;
  localparam integer BE_SUM_W = BE_W + 1;
  localparam integer TRIM_SHIFT = 8 - LOG2_L;
  localparam [COEF_W-1:0] ONE = COEF_ONE[COEF_W-1:0];

  // active copy
  reg  [ 4:0] trim_active;
  reg  [10:0] edge_active;

  wire        token_now = mul_valid_in && mul_token_in;
  assign bank_swap = (token_now || commit_now || seq_swap) && bank_written;

  wire        sel_eff = bank_swap ? ~bank_sel : bank_sel;
  wire        all_pass_eff = bank_all_pass && !bank_swap;
  wire [ 4:0] trim_eff = all_pass_eff ? 5'd0 : (token_now ? sh_cd_trim : trim_active);
  wire [10:0] edge_eff = token_now ? sh_cd_edge : edge_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_active <= 5'd0;
      edge_active <= 11'd0;
    end else if (token_now || commit_now) begin
      trim_active <= sh_cd_trim;
      edge_active <= sh_cd_edge;
    end
  end

  // control pipeline
  reg [3:0] valid_pipe;
  reg [3:0] half_pipe;
  reg [3:0] token_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 4'd0;
      half_pipe <= 4'd0;
      token_pipe <= 4'd0;
      mul_valid_out <= 1'b0;
      mul_half_out <= 1'b0;
      mul_token_out <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[2:0], mul_valid_in};
      half_pipe <= {half_pipe[2:0], mul_half_in};
      token_pipe <= {token_pipe[2:0], token_now};
      mul_valid_out <= valid_pipe[3];
      mul_half_out <= half_pipe[3];
      mul_token_out <= token_pipe[3];
    end
  end

  genvar word, lane;
  generate
    for (word = 0; word < 2; word = word + 1) begin : gen_word
      for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
        localparam integer BIN0 = 4 * lane + 2 * word;
        localparam integer BIN1 = BIN0 + 1;
        localparam integer MAG0 = (BIN0 < 2 * LANES) ? BIN0 : 4 * LANES - BIN0;
        localparam integer MAG1 = (BIN1 < 2 * LANES) ? BIN1 : 4 * LANES - BIN1;
        localparam [9:0] BIN0_CODE = BIN0[9:0];
        localparam [9:0] BIN1_CODE = BIN1[9:0];
        localparam [10:0] MAG0_CODE = MAG0[10:0];
        localparam [10:0] MAG1_CODE = MAG1[10:0];

        wire [BIN_W-1:0] x0_re = (word == 0) ? mul_x0_in[2*BIN_W*lane+:BIN_W] : mul_x1_in[2*BIN_W*lane+:BIN_W];
        wire [BIN_W-1:0] x0_im = (word == 0) ? mul_x0_in[2*BIN_W*lane+BIN_W+:BIN_W] : mul_x1_in[2*BIN_W*lane+BIN_W+:BIN_W];
        wire [BIN_W-1:0] y0_re = (word == 0) ? mul_y0_in[2*BIN_W*lane+:BIN_W] : mul_y1_in[2*BIN_W*lane+:BIN_W];
        wire [BIN_W-1:0] y0_im = (word == 0) ? mul_y0_in[2*BIN_W*lane+BIN_W+:BIN_W] : mul_y1_in[2*BIN_W*lane+BIN_W+:BIN_W];

        // bank value and trim factor
        wire [ENTRY_W-1:0] entry_bank0 = mul_half_in ? bank0_values[ENTRY_W*MAG1+:ENTRY_W] : bank0_values[ENTRY_W*MAG0+:ENTRY_W];
        wire [ENTRY_W-1:0] entry_bank1 = mul_half_in ? bank1_values[ENTRY_W*MAG1+:ENTRY_W] : bank1_values[ENTRY_W*MAG0+:ENTRY_W];
        wire [ENTRY_W-1:0] entry = sel_eff ? entry_bank1 : entry_bank0;

        wire [9:0] bin_code = mul_half_in ? BIN1_CODE : BIN0_CODE;
        wire [10:0] mag_code = mul_half_in ? MAG1_CODE : MAG0_CODE;
        wire signed [9:0] trim_product = $signed(trim_eff) * $signed(bin_code);
        wire [9:0] trim_scaled = (-trim_product) <<< TRIM_SHIFT;
        wire signed [COEF_W-1:0] trim_re;
        wire signed [COEF_W-1:0] trim_im;

        ldb_cd_sincos u_trim (
            .phase  (trim_scaled),
            .cos_out(trim_re),
            .sin_out(trim_im)
        );

        // quarter turn of the n/4 delay on the bins, k mod 4 = 2*word + half; the bins are
        // symmetric, so a negation never overflows
        wire [1:0] quarter = {word[0], mul_half_in};

        function automatic [2*BIN_W-1:0] turn(input [1:0] q, input [BIN_W-1:0] re,
                                              input [BIN_W-1:0] im);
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
          bank_re <= all_pass_eff ? ONE : entry[COEF_W-1:0];
          bank_im <= all_pass_eff ? {COEF_W{1'b0}} : entry[ENTRY_W-1:COEF_W];
          trim_re_q <= trim_re;
          trim_im_q <= trim_im;
          zero_q <= !all_pass_eff && (mag_code > edge_eff);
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
        wire [2*BIN_W-1:0] x_out;
        wire [2*BIN_W-1:0] y_out;

        ldb_cd_cmul #(
            .A_W  (BIN_W),
            .B_W  (COEF_W),
            .SHIFT(10)
        ) u_mul_x (
            .clk (clk),
            .a   (x_b),
            .b_re(coef_re_x_b),
            .b_im(coef_im_x_b),
            .p   (x_out)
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
            .p   (y_out)
        );

        if (word == 0) begin : gen_out0
          assign mul_x0_out[2*BIN_W*lane+:2*BIN_W] = x_out;
          assign mul_y0_out[2*BIN_W*lane+:2*BIN_W] = y_out;
        end else begin : gen_out1
          assign mul_x1_out[2*BIN_W*lane+:2*BIN_W] = x_out;
          assign mul_y1_out[2*BIN_W*lane+:2*BIN_W] = y_out;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
