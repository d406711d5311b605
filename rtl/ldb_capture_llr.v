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

  wire select_x = cap_sel[0];
  wire select_y = cap_sel[1];
  wire format_qpsk = (cap_llr_format == FMT_QPSK);
  wire format_16qam = (cap_llr_format == FMT_16QAM);
  wire format_64qam = !format_qpsk && !format_16qam;

  // the y llrs start after the b*lanes/2 llrs of x
  wire take_x = select_x;
  wire take_y_qpsk = select_y && format_qpsk;
  wire take_y_16qam = select_y && format_16qam;
  wire take_y_64qam = select_y && format_64qam;

  wire [POL_W-1:0] slice_x = cap_llr[0+:POL_W];
  wire [POL_W-1:0] slice_y_qpsk = cap_llr[5*LANES+:POL_W];
  wire [POL_W-1:0] slice_y_16qam = cap_llr[10*LANES+:POL_W];
  wire [POL_W-1:0] slice_y_64qam = cap_llr[15*LANES+:POL_W];

  // llrs past b*lanes/2 belong to the other polarization or are empty
  wire [POL_W-1:0] keep = {{5 * LANES{format_64qam}}, {5 * LANES{!format_qpsk}}, {5 * LANES{1'b1}}};

  wire [POL_W-1:0] slice = ((slice_x & {POL_W{take_x}}) | (slice_y_qpsk & {POL_W{take_y_qpsk}}) |
      (slice_y_16qam & {POL_W{take_y_16qam}}) | (slice_y_64qam & {POL_W{take_y_64qam}})) & keep;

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
