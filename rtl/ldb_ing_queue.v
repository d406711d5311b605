`default_nettype none

module ldb_ing_queue #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 16,
    parameter integer SKIP  = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,
    output wire             pop_live
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer SKIP_W = $clog2(SKIP + 2);

  reg [WIDTH-1:0] slot[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [SKIP_W-1:0] skip_left;

  wire skipping = (skip_left != {SKIP_W{1'b0}});

  assign pop_live = !skipping;
  assign pop_data = slot[read_ptr];

  always @(posedge clk) begin
    if (push) slot[write_ptr] <= push_data;
  end

  // the first SKIP pops stand for words before word 0 and return no entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr  <= {PTR_W{1'b0}};
      skip_left <= SKIP[SKIP_W-1:0];
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) begin
        if (skipping) skip_left <= skip_left - 1'b1;
        else read_ptr <= read_ptr + 1'b1;
      end
    end
  end

endmodule

`default_nettype wire
