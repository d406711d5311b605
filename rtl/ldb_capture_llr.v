`default_nettype none

module ldb_capture_llr #(
    parameter integer LANES = 256
) (
    input  wire                clk,
    input  wire [30*LANES-1:0] cap_llr,
    input  wire [         1:0] cap_llr_format,
    input  wire [         1:0] cap_sel,
    output reg  [24*LANES-1:0] cap_row_out
);

  `include "ldb_params.vh"

  localparam integer POL_W = 15 * LANES;
  localparam integer GROUP_W = 20;
  localparam integer ENTRIES = POL_W / GROUP_W;

  // the word and its format are registered at the source, so the format decode fans out from flops
  wire format_qpsk = (cap_llr_format == FMT_QPSK);
  wire format_16qam = (cap_llr_format == FMT_16QAM);
  wire format_64qam = !format_qpsk && !format_16qam;

  reg [30*LANES-1:0] llr_s1;
  reg take_x_s1;
  reg take_y_qpsk_s1;
  reg take_y_16qam_s1;
  reg take_y_64qam_s1;
  reg keep_second_s1;
  reg keep_third_s1;

  always @(posedge clk) begin
    llr_s1          <= cap_llr & {30 * LANES{cap_sel[0] || cap_sel[1]}};
    take_x_s1       <= cap_sel[0];
    take_y_qpsk_s1  <= cap_sel[1] && format_qpsk;
    take_y_16qam_s1 <= cap_sel[1] && format_16qam;
    take_y_64qam_s1 <= cap_sel[1] && format_64qam;
    keep_second_s1  <= !format_qpsk;
    keep_third_s1   <= format_64qam;
  end

  // the y llrs start after the b*lanes/2 llrs of x
  wire [POL_W-1:0] slice_x = llr_s1[0+:POL_W];
  wire [POL_W-1:0] slice_y_qpsk = llr_s1[5*LANES+:POL_W];
  wire [POL_W-1:0] slice_y_16qam = llr_s1[10*LANES+:POL_W];
  wire [POL_W-1:0] slice_y_64qam = llr_s1[15*LANES+:POL_W];

  // llrs past b*lanes/2 belong to the other polarization or are empty
  wire [POL_W-1:0] keep = {
    {5 * LANES{keep_third_s1}}, {5 * LANES{keep_second_s1}}, {5 * LANES{1'b1}}
  };

  wire [POL_W-1:0] slice = ((slice_x & {POL_W{take_x_s1}}) |
      (slice_y_qpsk & {POL_W{take_y_qpsk_s1}}) | (slice_y_16qam & {POL_W{take_y_16qam_s1}}) |
      (slice_y_64qam & {POL_W{take_y_64qam_s1}})) & keep;

  // four llrs per entry
  wire [24*LANES-1:0] row;

  genvar entry;
  generate
    for (entry = 0; entry < LANES; entry = entry + 1) begin : g_entry
      if (entry < ENTRIES) begin : g_used
        assign row[24*entry+:24] = {4'd0, slice[GROUP_W*entry+:GROUP_W]};
      end else begin : g_empty
        assign row[24*entry+:24] = 24'd0;
      end
    end
  endgenerate

  always @(posedge clk) begin
    cap_row_out <= row;
  end

endmodule

`default_nettype wire
