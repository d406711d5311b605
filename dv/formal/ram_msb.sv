module ldb_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  // Only the top bit of each row is kept. The other read bits are left undriven, so the prover
  // treats them as free and the proof covers any row content.
  logic [DEPTH-1:0] top_bits;
  logic             top_q;
  logic [WIDTH-2:0] free_bits;

  always_ff @(posedge clk) begin
    if (we) top_bits[waddr] <= wdata[WIDTH-1];
    if (re) top_q <= top_bits[raddr];
  end

  assign rdata = {top_q, free_bits};

endmodule
