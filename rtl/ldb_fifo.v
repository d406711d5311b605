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
  reg [WIDTH-1:0] head_q;

  // Every register has its next value formed twice, with and without a pop, and pop picks one in
  // the last level, so the sink's ready meets one level of logic before a register. The keep
  // stops synthesis from folding pop back into the candidates.
  wire can_pop = !empty;
  wire push_hold = push && !full;
  wire push_pop = push && (!full || can_pop);
  wire [PTR_W-1:0] wr_ptr_inc = (wr_ptr == LAST) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
  wire [PTR_W-1:0] rd_ptr_inc = (rd_ptr == LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
  wire [PTR_W-1:0] rd_ptr_pop = can_pop ? rd_ptr_inc : rd_ptr;
  wire [CNT_W-1:0] count_hold = count + {{(CNT_W - 1) {1'b0}}, push_hold};
  wire [CNT_W-1:0] count_pop = count + {{(CNT_W - 1) {1'b0}}, push_pop} -
      {{(CNT_W - 1) {1'b0}}, can_pop};
  (* keep *) wire [PTR_W-1:0] wr_ptr_hold = push_hold ? wr_ptr_inc : wr_ptr;
  (* keep *) wire [PTR_W-1:0] wr_ptr_pop = push_pop ? wr_ptr_inc : wr_ptr;
  (* keep *) wire [PTR_W-1:0] rd_ptr_kept = rd_ptr_pop;
  (* keep *) wire [CNT_W-1:0] count_hold_kept = count_hold;
  (* keep *) wire [CNT_W-1:0] count_pop_kept = count_pop;
  (* keep *) wire full_hold = (count_hold == DEPTH_COUNT);
  (* keep *) wire full_pop = (count_pop == DEPTH_COUNT);
  (* keep *) wire empty_hold = (count_hold == {CNT_W{1'b0}});
  (* keep *) wire empty_pop = (count_pop == {CNT_W{1'b0}});

  // one register per entry, so synthesis infers no memory
  genvar entry;

  generate
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_entry
      if (entry < DEPTH) begin : g_used
        localparam [PTR_W-1:0] ENTRY_ID = entry;
        reg [WIDTH-1:0] word_q;
        (* keep *) wire [WIDTH-1:0] word_hold = (push_hold && wr_ptr == ENTRY_ID) ? push_data : word_q;
        (* keep *) wire [WIDTH-1:0] word_pop = (push_pop && wr_ptr == ENTRY_ID) ? push_data : word_q;

        always @(posedge clk) begin
          word_q <= pop ? word_pop : word_hold;
        end

        assign storage[WIDTH*entry+:WIDTH] = word_q;
      end else begin : g_unused
        assign storage[WIDTH*entry+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  // The head is a register loaded with the entry that the read pointer selects next, so
  // pop_data leaves a register and equals that entry in every clock.
  (* keep *) wire [WIDTH-1:0] head_hold = (push_hold && wr_ptr == rd_ptr) ? push_data :
      storage[WIDTH*rd_ptr+:WIDTH];
  (* keep *) wire [WIDTH-1:0] head_pop = (push_pop && wr_ptr == rd_ptr_pop) ? push_data :
      storage[WIDTH*rd_ptr_pop+:WIDTH];

  always @(posedge clk) begin
    head_q <= pop ? head_pop : head_hold;
  end

  assign pop_data = head_q;

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {CNT_W{1'b0}};
      full   <= 1'b0;
      empty  <= 1'b1;
    end else begin
      wr_ptr <= pop ? wr_ptr_pop : wr_ptr_hold;
      rd_ptr <= pop ? rd_ptr_kept : rd_ptr;
      count  <= pop ? count_pop_kept : count_hold_kept;
      full   <= pop ? full_pop : full_hold;
      empty  <= pop ? empty_pop : empty_hold;
    end
  end

endmodule

`default_nettype wire
