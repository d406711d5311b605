`default_nettype none

module ldb_floor_sat #(
    parameter integer IN_W = 24,
    parameter integer SHIFT = 8,
    parameter integer OUT_W = 16
) (
    input  wire signed [ IN_W-1:0] din,
    output reg signed  [OUT_W-1:0] dout
);

  localparam integer EXT_W = (IN_W > OUT_W + 1) ? IN_W : OUT_W + 1;
  localparam [EXT_W-1:0] OUT_MAX = {{(EXT_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam [EXT_W-1:0] OUT_MIN = ~OUT_MAX + 1'b1;

  wire signed [IN_W-1:0] shifted = din >>> SHIFT;
  wire signed [EXT_W-1:0] wide;

  generate
    if (EXT_W > IN_W) begin : g_extend
      assign wide = {{(EXT_W - IN_W) {shifted[IN_W-1]}}, shifted};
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
