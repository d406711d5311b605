// Stands in for ldb_ram_1r1w in the proofs: only the top bit of every row is stored, and the
// other read bits are left free, which covers any content.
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

  logic [DEPTH-1:0] top_bits;
  logic             top_q;
  logic [WIDTH-2:0] free_bits;

  always_ff @(posedge clk) begin
    if (we) top_bits[waddr] <= wdata[WIDTH-1];
    if (re) top_q <= top_bits[raddr];
  end

  assign rdata = {top_q, free_bits};

endmodule
