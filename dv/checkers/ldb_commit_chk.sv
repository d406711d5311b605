module ldb_commit_chk (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic ing_token_in,
    input logic commit_now,
    input logic pk_token_out,
    input logic cdc_start,
    input logic regs_commit_busy,
    input logic regs_stall,
    // a sequencer bank update also holds COMMIT_BUSY; binds without it see no update
    input logic regs_bank_done = 1'b0
);

  int tokens;

  // adc_valid is the port of the register block, which the chain sees one clock later, and the
  // packer token reaches the commit state machine one clock after its port
  logic valid_chain;
  logic token_out_q;

  always @(posedge clk) begin
    valid_chain <= adc_valid;
    token_out_q <= pk_token_out;
  end

  // tokens placed since COMMIT_BUSY rose
  always @(posedge clk) begin
    if (!rst_n || !regs_commit_busy) tokens <= 0;
    else if (ing_token_in) tokens <= tokens + 1;
  end

  token_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_token_in |-> regs_commit_busy && valid_chain && !commit_now)
  else $error("ldb_commit_chk: token outside a commit or without a valid word");

  one_token :
  assert property (@(posedge clk) disable iff (!rst_n) ing_token_in |-> tokens == 0)
  else $error("ldb_commit_chk: second token in one commit");

  commit_now_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_now |-> regs_commit_busy && regs_stall && !valid_chain)
  else $error("ldb_commit_chk: commit_now outside a stalled commit");

  token_out_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_token_out |-> regs_commit_busy && tokens == 1)
  else $error("ldb_commit_chk: pk_token_out without a token in flight");

  busy_ends_by_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_commit_busy && !token_out_q && !commit_now && !regs_bank_done |=> regs_commit_busy)
  else $error("ldb_commit_chk: COMMIT_BUSY fell without the token, commit_now or a bank update");

  start_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_start |-> regs_commit_busy)
  else $error("ldb_commit_chk: generator started outside a commit");

endmodule
