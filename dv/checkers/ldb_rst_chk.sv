module ldb_rst_chk #(
    parameter int COPIES = 1,
    parameter int DEPTH  = 1
) (
    input logic              clk,
    input logic              rst_n_in,
    input logic [COPIES-1:0] rst_n_out
);

  // the copies start from any value, so nothing is checked before the first reset
  bit seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) seen_reset <= 1'b1;
  end

  // every copy leaves reset in the same clock
  copies_together :
  assert property (@(posedge clk) disable iff (!seen_reset) rst_n_out == '0 || rst_n_out == '1)
  else $error("ldb_rst_chk: reset copies differ: %b", rst_n_out);

  held_in_reset :
  assert property (@(posedge clk) disable iff (!seen_reset) !rst_n_in |-> rst_n_out == '0)
  else $error("ldb_rst_chk: a copy is released while rst_n is low");

  // Two synchronizer stages and DEPTH tree stages take the edges after rst_n rises. The
  // repetition counts one more edge because the copies are sampled before the edge updates them.
  release_edge :
  assert property (@(posedge clk) disable iff (!seen_reset)
      !rst_n_in ##1 rst_n_in [* (DEPTH + 3)] |-> rst_n_out == '1)
  else $error("ldb_rst_chk: copies not released %0d edges after rst_n", DEPTH + 2);

  no_early_release :
  assert property (@(posedge clk) disable iff (!seen_reset)
      !rst_n_in ##1 rst_n_in [* (DEPTH + 2)] |-> rst_n_out == '0)
  else $error("ldb_rst_chk: copies released before %0d edges after rst_n", DEPTH + 2);

endmodule
