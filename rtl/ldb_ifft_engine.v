`default_nettype none

module ldb_ifft_engine #(
    parameter integer LANES = 256
) (
    input  wire                clk,
    input  wire [32*LANES-1:0] din,
    output wire [32*LANES-1:0] dout
);

  /* verilator no_inline_module */

  // The inverse engine is a module of its own, so that synthesis can build it once beside
  // the forward engine, which has the same module name and other parameters.
  ldb_fft_engine #(
      .LANES  (LANES),
      .INVERSE(1)
  ) u_engine (
      .clk (clk),
      .din (din),
      .dout(dout)
  );

endmodule

`default_nettype wire
