`default_nettype none

module ldb_regs_counter #(
    parameter integer INC_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [INC_W-1:0] inc,
    output reg  [     31:0] count
);

  wire [32:0] sum = {1'b0, count} + {{(33 - INC_W) {1'b0}}, inc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= 32'd0;
    else if (clear) count <= {{(32 - INC_W) {1'b0}}, inc};
    else if (sum[32]) count <= 32'hFFFF_FFFF;
    else count <= sum[31:0];
  end

endmodule

`default_nettype wire
