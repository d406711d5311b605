module ldb_apb_chk #(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  ADDR_W-1:0] paddr,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [         2:0] pprot,
    input logic [  DATA_W-1:0] prdata,
    input logic                pready,
    input logic                pslverr
);

  logic completing;

  assign completing = psel && penable && pready;

  // PREADY is a register, which has no defined value in simulation before the first clock edge
  logic edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // slave
  ready_low_in_reset :
  assert property (@(posedge clk) edge_seen && !rst_n |-> !pready)
  else $error("ldb_apb_chk: PREADY high in reset");

  ready_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(pready))
  else $error("ldb_apb_chk: PREADY unknown");

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) completing |-> !$isunknown(
      pslverr
  ) && !$isunknown(
      prdata
  ))
  else $error("ldb_apb_chk: response unknown");

  error_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> completing)
  else $error("ldb_apb_chk: PSLVERR outside a completing access");

  read_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(completing && !pwrite && !pslverr) |-> prdata == '0)
  else $error("ldb_apb_chk: PRDATA not zero outside a good read");

  // master
  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("ldb_apb_chk: setup phase not followed by access");

  stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ))
  else $error("ldb_apb_chk: master changed a signal before completion");

  access_held :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable)
  else $error("ldb_apb_chk: access dropped before PREADY");

endmodule
