module ldb_access_chk #(
    parameter int LANES  = 256,
    parameter int COPIES = 14
) (
    input logic              clk,
    input logic              rst_n,
    input logic [COPIES-1:0] rst_sync_n,
    input logic              psel,
    input logic              penable,
    input logic              pready
);

  // a capture read-out holds the access for its pipeline at most, plus the wait state of every
  // access and the clock in which the ready status is sampled
  localparam int WAIT_MAX = ($clog2(LANES) + 1) / 2 + 3;

  // PREADY is a register, which has no defined value in simulation before the first clock edge
  logic edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  int wait_clocks;

  always @(posedge clk) begin
    if (!(&rst_sync_n) || !(psel && penable && !pready)) wait_clocks <= 0;
    else wait_clocks <= wait_clocks + 1;
  end

  ready_after_every_reset :
  assert property (@(posedge clk) edge_seen && pready |-> &rst_sync_n)
  else $error("ldb_access_chk: access taken while a unit is in reset (%b)", $sampled(rst_sync_n));

  wait_bounded :
  assert property (@(posedge clk) wait_clocks <= WAIT_MAX)
  else $error("ldb_access_chk: access held for more than %0d clocks", WAIT_MAX);

endmodule
