`default_nettype none

module ldb_tr_tree #(
    parameter integer TERMS = 4,
    parameter integer IN_W  = 16
) (
    input  wire                                 clk,
    input  wire        [        TERMS*IN_W-1:0] terms,
    output wire signed [IN_W+$clog2(TERMS)-1:0] sum
);

  localparam integer LEVELS = $clog2(TERMS);
  localparam integer OUT_W = IN_W + LEVELS;

  // heap order: node 1 is the root, nodes TERMS to 2*TERMS-1 are the terms
  wire signed [OUT_W-1:0] node[1:2*TERMS-1];

  genvar i;
  generate
    for (i = 0; i < TERMS; i = i + 1) begin : gen_leaf
      wire signed [IN_W-1:0] term = terms[IN_W*i+:IN_W];
      assign node[TERMS+i] = {{LEVELS{term[IN_W-1]}}, term};
    end

    // one adder level per register
    for (i = 1; i < TERMS; i = i + 1) begin : gen_node
      reg signed [OUT_W-1:0] partial;
      always @(posedge clk) partial <= node[2*i] + node[2*i+1];
      assign node[i] = partial;
    end
  endgenerate

  assign sum = node[1];

endmodule

`default_nettype wire
