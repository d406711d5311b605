`default_nettype none

module ldb_ing_tree #(
    parameter integer COUNT     = 16,
    parameter integer IN_W      = 8,
    parameter integer IS_SIGNED = 1
) (
    input  wire                          clk,
    input  wire [        COUNT*IN_W-1:0] din,
    output wire [IN_W+$clog2(COUNT)-1:0] dout
);

  localparam integer LEVELS = $clog2(COUNT);

  genvar level, node;
  generate
    if (LEVELS == 0) begin : g_pass
      assign dout = din;
    end else begin : g_tree
      for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
        localparam integer NODES = COUNT >> level;
        localparam integer SUM_W = IN_W + level;
        reg [NODES*SUM_W-1:0] sum;
        wire [NODES*2*(SUM_W-1)-1:0] below;

        if (level == 1) begin : g_first
          assign below = din;
        end else begin : g_next
          assign below = g_level[level-1].sum;
        end

        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire [SUM_W-2:0] left = below[(2*node)*(SUM_W-1)+:SUM_W-1];
          wire [SUM_W-2:0] right = below[(2*node+1)*(SUM_W-1)+:SUM_W-1];
          wire left_ext = (IS_SIGNED != 0) && left[SUM_W-2];
          wire right_ext = (IS_SIGNED != 0) && right[SUM_W-2];

          always @(posedge clk) begin
            sum[node*SUM_W+:SUM_W] <= {left_ext, left} + {right_ext, right};
          end
        end
      end

      assign dout = g_level[LEVELS].sum;
    end
  endgenerate

endmodule

`default_nettype wire
