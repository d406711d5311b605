`default_nettype none

module ldb_capture_tap #(
    parameter integer LANES = 256,
    parameter integer SAMPLE_W = 10,
    parameter integer ENTRIES = LANES,
    parameter integer SPLIT = 0
) (
    input  wire                          clk,
    input  wire [2*SAMPLE_W*ENTRIES-1:0] cap_x,
    input  wire [2*SAMPLE_W*ENTRIES-1:0] cap_y,
    input  wire                          cap_valid,
    input  wire [                   2:0] cap_en,
    input  wire [          24*LANES-1:0] cap_bus_in,
    input  wire                          cap_valid_in,
    output reg  [          24*LANES-1:0] cap_bus_out,
    output reg                           cap_valid_out
);

  `include "ldb_params.vh"
  `include "ldb_cap_params.vh"

  localparam integer WORD_W = 2 * SAMPLE_W * ENTRIES;
  localparam integer LEAF_LOADS = 32;
  localparam integer LEAVES = (WORD_W + LEAF_LOADS - 1) / LEAF_LOADS;

  // enable trees
  // The chain is not reset. Its registers carry the enables of the capture unit, which are reset,
  // and they have settled when the capture unit takes its first word after a reset. This keeps
  // the thousands of tap registers off the reset tree.
  wire [2*LEAVES-1:0] word_en;
  wire valid_en;

  ldb_fanout #(
      .WIDTH (2),
      .LEAVES(LEAVES),
      .DEPTH (CAP_EN_DEPTH),
      .RESET (0)
  ) u_word_en (
      .clk  (clk),
      .rst_n(1'b1),
      .din  (cap_en[CAP_EN_Y:CAP_EN_X]),
      .dout (word_en)
  );

  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(1),
      .DEPTH (CAP_EN_DEPTH),
      .RESET (0)
  ) u_valid_en (
      .clk  (clk),
      .rst_n(1'b1),
      .din  (cap_en[CAP_EN_VALID]),
      .dout (valid_en)
  );

  // gate both polarizations
  wire [WORD_W-1:0] gated;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin : g_gate
      assign gated[bit_index] =
          (cap_x[bit_index] & word_en[2*(bit_index/LEAF_LOADS)+CAP_EN_X]) |
          (cap_y[bit_index] & word_en[2*(bit_index/LEAF_LOADS)+CAP_EN_Y]);
    end
  endgenerate

  // widen to entries of 12-bit i and q
  wire [24*LANES-1:0] row;

  genvar entry;
  generate
    for (entry = 0; entry < LANES; entry = entry + 1) begin : g_entry
      if (entry < ENTRIES) begin : g_used
        wire [SAMPLE_W-1:0] sample_i;
        wire [SAMPLE_W-1:0] sample_q;

        if (SPLIT != 0) begin : g_split
          assign sample_i = gated[SAMPLE_W*entry+:SAMPLE_W];
          assign sample_q = gated[SAMPLE_W*ENTRIES+SAMPLE_W*entry+:SAMPLE_W];
        end else begin : g_paired
          assign sample_i = gated[2*SAMPLE_W*entry+:SAMPLE_W];
          assign sample_q = gated[2*SAMPLE_W*entry+SAMPLE_W+:SAMPLE_W];
        end

        if (SAMPLE_W < CAP_HALF_W) begin : g_extend
          assign row[CAP_ENTRY_W*entry+:CAP_ENTRY_W] = {
            {(CAP_HALF_W - SAMPLE_W) {sample_q[SAMPLE_W-1]}},
            sample_q,
            {(CAP_HALF_W - SAMPLE_W) {sample_i[SAMPLE_W-1]}},
            sample_i
          };
        end else begin : g_full
          assign row[CAP_ENTRY_W*entry+:CAP_ENTRY_W] = {sample_q, sample_i};
        end
      end else begin : g_empty
        assign row[CAP_ENTRY_W*entry+:CAP_ENTRY_W] = {CAP_ENTRY_W{1'b0}};
      end
    end
  endgenerate

  // join the bus
  always @(posedge clk) begin
    cap_bus_out <= row | cap_bus_in;
  end

  always @(posedge clk) begin
    cap_valid_out <= (cap_valid & valid_en) | cap_valid_in;
  end

endmodule

`default_nettype wire
