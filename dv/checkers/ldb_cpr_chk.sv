module ldb_cpr_chk #(
    parameter int GROUPS = 16,
    parameter int ERR_DELAY = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic       cpr_valid_out,
    input logic       cpr_token_out,
    input logic       cpr_err_valid,
    input logic [8:0] inc_slip_x,
    input logic [8:0] inc_slip_y
);

  // slip increments
  slips_only_with_a_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpr_valid_out || (inc_slip_x == 9'd0 && inc_slip_y == 9'd0))
  else $error("ldb_cpr_chk: slip increment %0d %0d without an output word", $sampled(inc_slip_x),
             $sampled(inc_slip_y));

  slips_at_most_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(inc_slip_x) <= GROUPS && int'(inc_slip_y) <= GROUPS)
  else $error("ldb_cpr_chk: slip increment %0d %0d above %0d groups", $sampled(inc_slip_x),
             $sampled(inc_slip_y), GROUPS);

  // tags
  token_with_a_word :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_token_out |-> cpr_valid_out)
  else $error("ldb_cpr_chk: token without an output word");

  error_follows_word :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_valid_out |-> ##ERR_DELAY cpr_err_valid)
  else $error("ldb_cpr_chk: no error word %0d clocks after an output word", ERR_DELAY);

  error_has_a_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpr_err_valid |-> $past(cpr_valid_out, ERR_DELAY) || $past(!rst_n, ERR_DELAY))
  else $error("ldb_cpr_chk: error word without an output word %0d clocks earlier", ERR_DELAY);

endmodule
