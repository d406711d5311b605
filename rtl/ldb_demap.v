`default_nettype none

module ldb_demap #(
    parameter integer LANES = 256
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    commit_now,
    input  wire [             1:0] sh_format,
    input  wire [            11:0] sh_llr_scale,
    input  wire [24*(LANES/2)-1:0] dmp_x_in,
    input  wire [24*(LANES/2)-1:0] dmp_y_in,
    input  wire                    dmp_valid_in,
    input  wire                    dmp_token_in,
    output wire [    30*LANES-1:0] dmp_llr_out,
    output reg  [             1:0] dmp_format_out,
    output reg                     dmp_valid_out,
    output reg                     dmp_token_out
);

  `include "ldb_params.vh"

  localparam integer AXES = 2 * LANES;
  localparam integer METRIC_W = 14;
  localparam integer PROD_W = 27;
  localparam integer AXIS_COPIES = (AXES + 31) / 32;
  localparam integer PLACE_COPIES = (LLR_BEAT + 31) / 32;

  function [3:0] llr_shift;
    input [1:0] format;
    begin
      case (format)
        2'd1: llr_shift = 4'd14;
        2'd2: llr_shift = 4'd13;
        default: llr_shift = 4'd15;
      endcase
    end
  endfunction

  // Port stage. Every input is registered, the shadow fields and commit_now with the words, so
  // the demapper works one clock behind its ports with everything in the order it arrived.
  reg [24*(LANES/2)-1:0] x_port;
  reg [24*(LANES/2)-1:0] y_port;
  reg valid_port;
  reg token_port;
  reg commit_port;

  reg [1:0] format_port;
  reg [11:0] scale_port;

  always @(posedge clk) begin
    x_port <= dmp_x_in;
    y_port <= dmp_y_in;
    format_port <= sh_format;
    scale_port <= sh_llr_scale;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_port <= 1'b0;
      token_port <= 1'b0;
      commit_port <= 1'b0;
    end else begin
      valid_port <= dmp_valid_in;
      token_port <= dmp_valid_in && dmp_token_in;
      commit_port <= commit_now;
    end
  end

  // active copies, taken with the token after the port stage
  reg  [ 1:0] format_active;
  reg  [11:0] scale_active;
  wire [ 1:0] format_s0 = token_port ? format_port : format_active;
  wire [11:0] scale_s0 = token_port ? scale_port : scale_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_active <= FMT_QPSK;
      scale_active  <= 12'd256;
    end else if (commit_port || token_port) begin
      format_active <= format_port;
      scale_active  <= scale_port;
    end
  end

  // word tags
  reg [ 3:1] valid_tag;
  reg [ 3:1] token_tag;
  reg [ 1:0] format_s1;
  reg [ 1:0] format_s2;
  reg [ 1:0] format_s3;
  reg [11:0] scale_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_tag <= 3'b000;
      token_tag <= 3'b000;
      format_s1 <= FMT_QPSK;
      format_s2 <= FMT_QPSK;
      format_s3 <= FMT_QPSK;
      scale_s1 <= 12'd0;
      dmp_valid_out <= 1'b0;
      dmp_token_out <= 1'b0;
      dmp_format_out <= FMT_QPSK;
    end else begin
      valid_tag[1] <= valid_port;
      token_tag[1] <= token_port && !commit_port;
      format_s1 <= format_s0;
      scale_s1 <= scale_s0;
      valid_tag[2] <= valid_tag[1];
      token_tag[2] <= token_tag[1] && !commit_port;
      format_s2 <= format_s1;
      valid_tag[3] <= valid_tag[2];
      token_tag[3] <= token_tag[2] && !commit_port;
      format_s3 <= format_s2;
      dmp_valid_out <= valid_tag[3];
      dmp_token_out <= token_tag[3] && !commit_port;
      dmp_format_out <= format_s3;
    end
  end

  // format and scale copies, one for every 32 axes or 32 output LLRs
  wire [2*AXIS_COPIES-1:0] axis_format_s1;
  wire [12*AXIS_COPIES-1:0] scale_copies_s2;
  wire [2*(AXIS_COPIES+PLACE_COPIES)-1:0] format_copies_s3;

  ldb_fanout #(
      .WIDTH      (2),
      .LEAVES     (AXIS_COPIES),
      .DEPTH      (1),
      .RESET_VALUE(FMT_QPSK)
  ) u_axis_format_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (format_s0),
      .dout (axis_format_s1)
  );

  ldb_fanout #(
      .WIDTH (12),
      .LEAVES(AXIS_COPIES),
      .DEPTH (1)
  ) u_scale_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (scale_s1),
      .dout (scale_copies_s2)
  );

  ldb_fanout #(
      .WIDTH      (2),
      .LEAVES     (AXIS_COPIES + PLACE_COPIES),
      .DEPTH      (2),
      .RESET_VALUE(FMT_QPSK)
  ) u_output_format_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (format_s1),
      .dout (format_copies_s3)
  );

  // metrics, then scaled metrics of every axis
  wire [AXES*3*PROD_W-1:0] scaled_s3;
  wire [12*AXES-1:0] axis_in = {y_port, x_port};

  genvar a, p;
  generate
    for (a = 0; a < AXES; a = a + 1) begin : g_axis
      wire signed [METRIC_W-1:0] metric[0:2];

      ldb_dmp_axis u_axis (
          .clk       (clk),
          .format_s1 (axis_format_s1[2*(a/32)+:2]),
          .value     (axis_in[12*a+:12]),
          .metric0_s2(metric[0]),
          .metric1_s2(metric[1]),
          .metric2_s2(metric[2])
      );

      for (p = 0; p < 3; p = p + 1) begin : g_bit
        reg signed [PROD_W-1:0] product;
        always @(posedge clk) product <= metric[p] * $signed({1'b0, scale_copies_s2[12*(a/32)+:12]});
        assign scaled_s3[PROD_W*(3*a+p)+:PROD_W] = product;
      end
    end
  endgenerate

  // round, saturate and place densely
  wire [AXES*3*LLR_W-1:0] llr_s3;

  generate
    for (a = 0; a < 3 * AXES; a = a + 1) begin : g_llr
      wire [3:0] shift = llr_shift(format_copies_s3[2*(a/96)+:2]);
      wire signed [PROD_W:0] half = $signed({{PROD_W{1'b0}}, 1'b1} << (shift - 4'd1));
      wire signed [PROD_W:0] rounded = $signed(scaled_s3[PROD_W*a+:PROD_W]) + half;
      wire signed [PROD_W:0] shifted = rounded >>> shift;
      assign llr_s3[LLR_W*a+:LLR_W] = (shifted > 15) ? 5'sd15 :
          (shifted < -15) ? -5'sd15 : shifted[LLR_W-1:0];
    end

    // LLR k of symbol s comes from axis 2s (I) or 2s+1 (Q)
    for (p = 0; p < LLR_BEAT; p = p + 1) begin : g_place
      localparam integer QAM64_AXIS = 2 * (p / 6) + ((p % 6) / 3);
      localparam integer QAM64_BIT = (p % 6) % 3;
      wire [LLR_W-1:0] qpsk;
      wire [LLR_W-1:0] qam16;
      wire [LLR_W-1:0] qam64 = llr_s3[LLR_W*(3*QAM64_AXIS+QAM64_BIT)+:LLR_W];

      if (p < 2 * LANES) begin : g_qpsk
        assign qpsk = llr_s3[LLR_W*(3*p)+:LLR_W];
      end else begin : g_qpsk_none
        assign qpsk = {LLR_W{1'b0}};
      end

      if (p < 4 * LANES) begin : g_qam16
        localparam integer QAM16_AXIS = 2 * (p / 4) + ((p % 4) / 2);
        localparam integer QAM16_BIT = (p % 4) % 2;
        assign qam16 = llr_s3[LLR_W*(3*QAM16_AXIS+QAM16_BIT)+:LLR_W];
      end else begin : g_qam16_none
        assign qam16 = {LLR_W{1'b0}};
      end

      reg [LLR_W-1:0] llr_out;
      wire [1:0] place_format = format_copies_s3[2*(AXIS_COPIES+p/32)+:2];

      always @(posedge clk) begin
        case (place_format)
          2'd1: llr_out <= qam16;
          2'd2: llr_out <= qam64;
          default: llr_out <= qpsk;
        endcase
      end

      assign dmp_llr_out[LLR_W*p+:LLR_W] = llr_out;
    end
  endgenerate

endmodule

`default_nettype wire
