module ldb_dbp_nl_chk #(
    parameter int LANES = 256
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               valid_s2,
    input logic [                  LANES-1:0] history_enable,
    input logic [                       46:0] settings_active,
    input logic [                 LANES*47-1:0] settings_copy
);

  // history enables follow the valid pipeline
  history_enable_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) history_enable == {LANES{valid_s2}})
  else $error("ldb_dbp_nl_chk: history enables %h with valid %b", history_enable, valid_s2);

  // every copy is the active settings of two clocks before
  settings_copy_is_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) |-> settings_copy == {LANES{$past(settings_active, 2)}})
  else $error("ldb_dbp_nl_chk: a settings copy differs from the active settings");

endmodule
