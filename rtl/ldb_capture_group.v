`default_nettype none

module ldb_capture_group #(
    parameter integer ROW_W = 384
) (
    input  wire               clk,
    input  wire [4*ROW_W-1:0] cap_rows,
    input  wire [        3:0] cap_sel,
    output reg  [  ROW_W-1:0] cap_row_out
);

  wire [ROW_W-1:0] row_0 = cap_rows[0*ROW_W+:ROW_W];
  wire [ROW_W-1:0] row_1 = cap_rows[1*ROW_W+:ROW_W];
  wire [ROW_W-1:0] row_2 = cap_rows[2*ROW_W+:ROW_W];
  wire [ROW_W-1:0] row_3 = cap_rows[3*ROW_W+:ROW_W];

  // one-hot and-or, zero with no select
  always @(posedge clk) begin
    cap_row_out <= (row_0 & {ROW_W{cap_sel[0]}}) | (row_1 & {ROW_W{cap_sel[1]}}) |
        (row_2 & {ROW_W{cap_sel[2]}}) | (row_3 & {ROW_W{cap_sel[3]}});
  end

endmodule

`default_nettype wire
