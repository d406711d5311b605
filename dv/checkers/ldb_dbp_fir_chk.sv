module ldb_dbp_fir_chk #(
    parameter int LANES = 256
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                valid_in,
    input logic [                   LANES-1:0] history_enable,
    input logic [                       259:0] coef_active,
    input logic [((LANES+31)/32)*260-1:0] coef_copy
);

  localparam int COPIES = (LANES + 31) / 32;

  // history enables follow the registered input valid, from nl_valid_ahead three clocks before
  history_enable_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) history_enable == {LANES{valid_in}})
  else $error("ldb_dbp_fir_chk: history enables %h with valid %b", history_enable, valid_in);

  // every copy is the active coefficients of the clock before
  coef_copy_is_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> coef_copy == {COPIES{$past(coef_active)}})
  else $error("ldb_dbp_fir_chk: a coefficient copy differs from the active coefficients");

endmodule
