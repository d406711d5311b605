`default_nettype none

module ldb_round_sat #(
    parameter integer IN_W = 24,
    parameter integer SHIFT = 8,
    parameter integer OUT_W = 16,
    parameter integer TIES_EVEN = 0
) (
    input  wire signed [ IN_W-1:0] din,
    output reg signed  [OUT_W-1:0] dout
);

  localparam integer SUM_W = IN_W + 1;
  localparam integer EXT_W = (SUM_W > OUT_W + 1) ? SUM_W : OUT_W + 1;
  localparam [EXT_W-1:0] OUT_MAX = {{(EXT_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam [EXT_W-1:0] OUT_MIN = ~OUT_MAX + 1'b1;
  localparam [SUM_W:0] HALF = ({{SUM_W{1'b0}}, 1'b1} << SHIFT) >> 1;

  wire signed [SUM_W-1:0] rounded;
  wire signed [SUM_W-1:0] shifted = rounded >>> SHIFT;
  wire signed [EXT_W-1:0] wide;

  generate
    // ties to even: add half less one, and the kept lsb as carry in
    if (TIES_EVEN != 0 && SHIFT > 0) begin : g_even
      localparam [SUM_W:0] HALF_LESS_ONE = HALF - 1'b1;
      localparam integer KEPT_LSB = (SHIFT < IN_W) ? SHIFT : IN_W - 1;
      wire signed [SUM_W-1:0] kept_lsb = {{(SUM_W - 1) {1'b0}}, din[KEPT_LSB]};
      assign rounded = din + $signed(HALF_LESS_ONE[SUM_W-1:0]) + kept_lsb;
    end else begin : g_half_up
      assign rounded = din + $signed(HALF[SUM_W-1:0]);
    end

    if (EXT_W > SUM_W) begin : g_extend
      assign wide = {{(EXT_W - SUM_W) {shifted[SUM_W-1]}}, shifted};
    end else begin : g_same
      assign wide = shifted;
    end
  endgenerate

  always @(*) begin
    if (wide > $signed(OUT_MAX)) dout = OUT_MAX[OUT_W-1:0];
    else if (wide < $signed(OUT_MIN)) dout = OUT_MIN[OUT_W-1:0];
    else dout = wide[OUT_W-1:0];
  end

endmodule

`default_nettype wire
