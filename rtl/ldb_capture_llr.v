`default_nettype none

module ldb_capture_llr #(
    parameter integer LANES = 256
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [30*LANES-1:0] cap_llr,
    input  wire [         1:0] cap_llr_format,
    input  wire                cap_valid,
    input  wire [         2:0] cap_en,
    input  wire [24*LANES-1:0] cap_bus_in,
    input  wire                cap_valid_in,
    output reg  [24*LANES-1:0] cap_bus_out,
    output reg                 cap_valid_out
);

  `include "ldb_params.vh"
  `include "ldb_cap_params.vh"

  localparam integer REGION_W = 5 * LANES;
  localparam integer POL_W = 3 * REGION_W;
  localparam integer GROUP_W = 20;
  localparam integer ENTRIES = POL_W / GROUP_W;
  localparam integer LEAF_LOADS = 32;
  localparam integer LEAVES = (REGION_W + LEAF_LOADS - 1) / LEAF_LOADS;

  localparam integer SEL_X = 0;
  localparam integer SEL_QPSK = 1;
  localparam integer SEL_16QAM = 2;
  localparam integer SEL_64QAM = 3;

  // The enables and the format are copied raw in the first stage and decoded into the leaf
  // registers of the second, so the ports meet no logic before a register.
  localparam integer RAW_W = 5;
  localparam integer RAW_COPIES = (3 * LEAVES + LEAF_LOADS - 1) / LEAF_LOADS;

  wire [RAW_W*RAW_COPIES-1:0] raw_copies;

  ldb_fanout #(
      .WIDTH (RAW_W),
      .LEAVES(RAW_COPIES),
      .DEPTH (CAP_EN_DEPTH - 1)
  ) u_raw (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({cap_llr_format, cap_en}),
      .dout (raw_copies)
  );

  // selects of the word's own format, one set per third of the llrs
  function [3:0] region_select;
    input [RAW_W-1:0] raw;
    input integer region;
    reg [2:0] enable;
    reg [1:0] format;
    reg format_qpsk;
    reg format_16qam;
    reg format_64qam;
    reg [3:0] select;
    begin
      enable = raw[2:0];
      format = raw[4:3];
      format_qpsk = (format == FMT_QPSK);
      format_16qam = (format == FMT_16QAM);
      format_64qam = !format_qpsk && !format_16qam;
      select = {
        enable[CAP_EN_Y] && format_64qam,
        enable[CAP_EN_Y] && format_16qam,
        enable[CAP_EN_Y] && format_qpsk,
        enable[CAP_EN_X]
      };

      // the second third holds llrs of the selected polarization unless qpsk, the last only in 64qam
      if (region == 2) region_select = select & {4{format_64qam}};
      else if (region == 1) region_select = select & {4{!format_qpsk}};
      else region_select = select;
    end
  endfunction

  // The selects take two clocks, so the word and its valid are delayed by two registers to meet
  // the selects of their own format.
  wire [4*LEAVES-1:0] region_leaf[0:2];
  wire valid_en;

  genvar region;
  genvar leaf_index;
  generate
    for (region = 0; region < 3; region = region + 1) begin : g_region
      for (leaf_index = 0; leaf_index < LEAVES; leaf_index = leaf_index + 1) begin : g_leaf
        localparam integer COPY = (region * LEAVES + leaf_index) / LEAF_LOADS;
        (* keep *) reg [3:0] leaf_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) leaf_q <= 4'd0;
          else leaf_q <= region_select(raw_copies[RAW_W*COPY+:RAW_W], region);
        end

        assign region_leaf[region][4*leaf_index+:4] = leaf_q;
      end
    end
  endgenerate

  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(1),
      .DEPTH (CAP_EN_DEPTH)
  ) u_valid_en (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (cap_en[CAP_EN_VALID]),
      .dout (valid_en)
  );

  reg [30*LANES-1:0] llr_d1;
  reg [30*LANES-1:0] llr_d2;
  reg valid_d1;
  reg valid_d2;

  always @(posedge clk) begin
    llr_d1 <= cap_llr;
    llr_d2 <= llr_d1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
    end else begin
      valid_d1 <= cap_valid;
      valid_d2 <= valid_d1;
    end
  end

  // the y llrs start after the b*lanes/2 llrs of x
  wire [POL_W-1:0] slice;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < POL_W; bit_index = bit_index + 1) begin : g_slice
      localparam integer REGION = bit_index / REGION_W;
      localparam integer LEAF = (bit_index % REGION_W) / LEAF_LOADS;
      wire [3:0] leaf = region_leaf[REGION][4*LEAF+:4];

      assign slice[bit_index] = (llr_d2[bit_index] & leaf[SEL_X]) |
          (llr_d2[REGION_W+bit_index] & leaf[SEL_QPSK]) |
          (llr_d2[2*REGION_W+bit_index] & leaf[SEL_16QAM]) |
          (llr_d2[3*REGION_W+bit_index] & leaf[SEL_64QAM]);
    end
  endgenerate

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

  // join the bus
  always @(posedge clk) begin
    cap_bus_out <= row | cap_bus_in;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid_out <= 1'b0;
    end else begin
      cap_valid_out <= (valid_d2 & valid_en) | cap_valid_in;
    end
  end

endmodule

`default_nettype wire
