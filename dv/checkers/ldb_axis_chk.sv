module ldb_axis_chk #(
    parameter int DATA_W = 32,
    parameter int USER_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser
);

  valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("ldb_axis_chk: TVALID high in reset");

  valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid))
  else $error("ldb_axis_chk: TVALID unknown");

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("ldb_axis_chk: TVALID dropped before TREADY");

  payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ))
  else $error("ldb_axis_chk: TDATA or TUSER changed while stalled");

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      tdata
  ) && !$isunknown(
      tuser
  ))
  else $error("ldb_axis_chk: TDATA or TUSER unknown with TVALID");

endmodule
