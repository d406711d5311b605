`default_nettype none

module ldb_cpr_argmin #(
    parameter integer SUM_W = 19
) (
    input  wire                clk,
    input  wire [32*SUM_W-1:0] sums,
    output wire [         4:0] index
);

  // level l holds 32 >> l candidates, each a sum and its index
  wire [32*SUM_W-1:0] level_sum[0:5];
  wire [32*5-1:0] level_index[0:5];

  genvar l, c;
  generate
    assign level_sum[0] = sums;
    for (c = 0; c < 32; c = c + 1) begin : g_leaf
      assign level_index[0][5*c+:5] = c;
    end

    for (l = 0; l < 5; l = l + 1) begin : g_level
      localparam integer COUNT = 16 >> l;
      for (c = 0; c < COUNT; c = c + 1) begin : g_pair
        wire [SUM_W-1:0] left_sum = level_sum[l][SUM_W*(2*c)+:SUM_W];
        wire [SUM_W-1:0] right_sum = level_sum[l][SUM_W*(2*c+1)+:SUM_W];
        wire [4:0] left_index = level_index[l][5*(2*c)+:5];
        wire [4:0] right_index = level_index[l][5*(2*c+1)+:5];

        reg [SUM_W-1:0] win_sum;
        reg [4:0] win_index;

        // the lower index keeps a tie
        always @(posedge clk) begin
          if (right_sum < left_sum) begin
            win_sum   <= right_sum;
            win_index <= right_index;
          end else begin
            win_sum   <= left_sum;
            win_index <= left_index;
          end
        end

        assign level_sum[l+1][SUM_W*c+:SUM_W] = win_sum;
        assign level_index[l+1][5*c+:5] = win_index;
      end
      if (COUNT < 32) begin : g_fill
        assign level_sum[l+1][32*SUM_W-1:COUNT*SUM_W] = {((32 - COUNT) * SUM_W) {1'b0}};
        assign level_index[l+1][32*5-1:COUNT*5] = {((32 - COUNT) * 5) {1'b0}};
      end
    end
  endgenerate

  assign index = level_index[5][4:0];

endmodule

`default_nettype wire
