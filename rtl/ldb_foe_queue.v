`default_nettype none

module ldb_foe_queue #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 18
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire [WIDTH-1:0] second,
    output reg              empty,
    output reg              full
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_COUNT = DEPTH;

  reg [WIDTH-1:0] slot[0:DEPTH-1];
  reg [COUNT_W-1:0] count;

  wire pop_ok = pop && !empty;
  wire push_ok = push && (!full || pop_ok);
  wire [COUNT_W-1:0] count_next = count + {{(COUNT_W - 1) {1'b0}}, push_ok} -
      {{(COUNT_W - 1) {1'b0}}, pop_ok};

  // occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
      empty <= 1'b1;
      full  <= 1'b0;
    end else begin
      count <= count_next;
      empty <= (count_next == {COUNT_W{1'b0}});
      full  <= (count_next == DEPTH_COUNT[COUNT_W-1:0]);
    end
  end

  // entries move towards the head on a pop, so the head is a plain register
  genvar entry;

  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_slot
      localparam [31:0] AT_COUNT = entry;
      localparam [31:0] AFTER_POP_COUNT = entry + 1;
      wire [WIDTH-1:0] behind;
      wire tail_now = (count == AT_COUNT[COUNT_W-1:0]);
      wire tail_after_pop = (count == AFTER_POP_COUNT[COUNT_W-1:0]);

      if (entry < DEPTH - 1) begin : g_inner
        assign behind = slot[entry+1];
      end else begin : g_last
        assign behind = slot[entry];
      end

      always @(posedge clk) begin
        if (pop_ok) begin
          if (push_ok && tail_after_pop) slot[entry] <= push_data;
          else slot[entry] <= behind;
        end else if (push_ok && tail_now) begin
          slot[entry] <= push_data;
        end
      end
    end
  endgenerate

  assign head   = slot[0];
  assign second = slot[1];

endmodule

`default_nettype wire
