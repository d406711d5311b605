`default_nettype none

module ldb_mimo_tree (
    clk,
    advance,
    terms,
    half,
    sum
);

  parameter integer N = 4;
  parameter integer IN_W = 16;
  parameter integer LEVELS = 2;
  parameter integer SUB_ODD = 0;

  localparam integer OUT_W = IN_W + LEVELS;

  input wire clk;
  input wire advance;
  input wire [N*IN_W-1:0] terms;
  input wire [OUT_W-1:0] half;
  output wire [OUT_W-1:0] sum;

  // one carry-propagate add per level, pairs of the level before
  genvar level, pair;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer IN_COUNT = (N + (1 << (level - 1)) - 1) >> (level - 1);
      localparam integer OUT_COUNT = (N + (1 << level) - 1) >> level;
      localparam integer PREV_W = IN_W + level - 1;
      localparam integer NEXT_W = IN_W + level;

      wire [ IN_COUNT*PREV_W-1:0] prev;
      wire [OUT_COUNT*NEXT_W-1:0] bus;

      if (level == 1) begin : g_first
        assign prev = terms;
      end else begin : g_later
        assign prev = g_level[level-1].bus;
      end

      for (pair = 0; pair < OUT_COUNT; pair = pair + 1) begin : g_pair
        wire [PREV_W-1:0] a = prev[PREV_W*2*pair+:PREV_W];
        wire [PREV_W-1:0] b;
        wire [NEXT_W-1:0] extra;
        reg  [NEXT_W-1:0] total;

        if (2 * pair + 1 < IN_COUNT) begin : g_two
          assign b = prev[PREV_W*(2*pair+1)+:PREV_W];
        end else begin : g_one
          assign b = {PREV_W{1'b0}};
        end

        wire [NEXT_W-1:0] b_wide = {b[PREV_W-1], b};
        wire subtract = (SUB_ODD != 0) && (level == 1) && (2 * pair + 1 < IN_COUNT);

        if (level == LEVELS) begin : g_half
          assign extra = half;
        end else begin : g_plain
          assign extra = {NEXT_W{1'b0}};
        end

        // subtract here rather than negate the product, which missed the clock ahead of the tree
        always @(posedge clk) begin
          if (advance) begin
            if (subtract) total <= {a[PREV_W-1], a} - b_wide + extra;
            else total <= {a[PREV_W-1], a} + b_wide + extra;
          end
        end

        assign bus[NEXT_W*pair+:NEXT_W] = total;
      end
    end
  endgenerate

  assign sum = g_level[LEVELS].bus[OUT_W-1:0];

endmodule

`default_nettype wire
