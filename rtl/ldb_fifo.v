`default_nettype none

module ldb_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 32
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           push,
    input  wire [              WIDTH-1:0] push_data,
    input  wire                           pop,
    output wire [              WIDTH-1:0] pop_data,
    output reg  [$clog2(DEPTH + 1) - 1:0] count,
    output reg                            full,
    output reg                            empty
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer SLOTS = 1 << PTR_W;
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_WORDS = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] DEPTH_COUNT = DEPTH_WORDS[CNT_W-1:0];

  wire [SLOTS*WIDTH-1:0] storage;
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;

  wire pop_ok = pop && !empty;
  wire push_ok = push && (!full || pop_ok);
  wire [CNT_W-1:0] count_next = count + {{(CNT_W - 1) {1'b0}}, push_ok} -
      {{(CNT_W - 1) {1'b0}}, pop_ok};

  // one register per entry, so synthesis infers no memory
  genvar entry;

  generate
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_entry
      if (entry < DEPTH) begin : g_used
        localparam [PTR_W-1:0] ENTRY_ID = entry;
        reg [WIDTH-1:0] word_q;

        always @(posedge clk) begin
          if (push_ok && wr_ptr == ENTRY_ID) word_q <= push_data;
        end

        assign storage[WIDTH*entry+:WIDTH] = word_q;
      end else begin : g_unused
        assign storage[WIDTH*entry+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  assign pop_data = storage[WIDTH*rd_ptr+:WIDTH];

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {CNT_W{1'b0}};
      full   <= 1'b0;
      empty  <= 1'b1;
    end else begin
      if (push_ok) wr_ptr <= (wr_ptr == LAST) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      if (pop_ok) rd_ptr <= (rd_ptr == LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      count <= count_next;
      full  <= (count_next == DEPTH_COUNT);
      empty <= (count_next == {CNT_W{1'b0}});
    end
  end

endmodule

`default_nettype wire
