module ldb_cd_chk (
    input logic clk,
    input logic rst_n,
    input logic cdb_valid_in,
    input logic cdb_token_in,
    input logic cdb_valid_out,
    input logic cdb_token_out,
    input logic cdb_bin_valid,
    input logic cdb_bin_half,
    input logic cdb_bin_token,
    input logic cdc_start,
    input logic cdc_busy,
    input logic cdc_done,
    input logic st_cd_bank_sel,
    input logic bank_swap,
    input logic bank_written,
    input logic commit_now
);

  logic token_dropped;

  always @(posedge clk) begin
    if (!rst_n) token_dropped <= 1'b0;
    else if (commit_now) token_dropped <= 1'b1;
    else if (cdb_valid_in && cdb_token_in) token_dropped <= 1'b0;
  end

  // word and bin pairs
  out_words_in_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cdb_valid_out) |=> cdb_valid_out)
  else $error("ldb_cd_chk: output word 2b without word 2b + 1 in the next clock");

  bins_in_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdb_bin_valid && !cdb_bin_half |=> cdb_bin_valid && cdb_bin_half)
  else $error("ldb_cd_chk: bin clock 0 without clock 1 next");

  token_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cdb_token_out |-> cdb_valid_out)
  else $error("ldb_cd_chk: token without a valid output word");

  token_only_on_input_word :
  assert property (@(posedge clk) disable iff (!rst_n) cdb_token_in |-> cdb_valid_in)
  else $error("ldb_cd_chk: token without a valid input word");

  // generator handshake, with cdc_start registered before the generator and cdc_busy after it
  done_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_done |=> !cdc_done)
  else $error("ldb_cd_chk: done longer than one clock");

  done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_done |-> cdc_busy ##1 !cdc_busy)
  else $error("ldb_cd_chk: done without the end of busy");

  busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_start |-> ##3 cdc_busy)
  else $error("ldb_cd_chk: start without busy");

  // bank select moves only with a written bank
  swap_needs_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_swap |-> bank_written)
  else $error("ldb_cd_chk: bank swap without a written bank");

  select_moves_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) (st_cd_bank_sel != $past(st_cd_bank_sel)) |-> $past(bank_swap))
  else $error("ldb_cd_chk: bank select changed without a swap");

  // the bins reach the bank multiply one clock after the port
  select_at_block_start :
  assert property (@(posedge clk) disable iff (!rst_n) cdb_bin_valid && cdb_bin_half |=> ##1 $stable(
      st_cd_bank_sel
  ))
  else $error("ldb_cd_chk: bank select changed between the two bin clocks of a block");

  token_dropped_by_commit_now :
  assert property (@(posedge clk) disable iff (!rst_n) token_dropped |-> !cdb_bin_token && !cdb_token_out)
  else $error("ldb_cd_chk: a token in flight at commit_now left the unit");

  no_swap_while_generating :
  assert property (@(posedge clk) disable iff (!rst_n) bank_swap |-> !cdc_busy)
  else $error("ldb_cd_chk: bank swap while the generator writes");

endmodule

bind ldb_cd_bulk ldb_cd_chk u_cd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cdb_valid_in  (cdb_valid_in),
    .cdb_token_in  (cdb_token_in),
    .cdb_valid_out (cdb_valid_out),
    .cdb_token_out (cdb_token_out),
    .cdb_bin_valid (cdb_bin_valid),
    .cdb_bin_half  (cdb_bin_half),
    .cdb_bin_token (cdb_bin_token),
    .cdc_start     (cdc_start),
    .cdc_busy      (cdc_busy),
    .cdc_done      (cdc_done),
    .st_cd_bank_sel(st_cd_bank_sel),
    .bank_swap     (bank_swap),
    .bank_written  (bank_written),
    .commit_now    (commit_now)
);
