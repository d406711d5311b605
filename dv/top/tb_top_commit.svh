// A commit that changes the format holds CTRL_EFF.LLR_EN low until its token has left the
// packer, so before the first word it is completed by commit_now in an input stall instead.
task automatic commit_in_stall();
  logic [31:0] status;
  logic [31:0] unused;
  logic error;
  apb_write(ADDR_STALL_CLOCKS, 32'(RST_STALL_CLOCKS));
  apb_transfer(1'b1, ADDR_COMMIT, 32'h1, 4'hF, unused, error);
  checks++;
  if (error) fail("COMMIT refused");
  do apb_read(ADDR_STATUS, status); while (status[0]);
  top_model_commit_now(model);
  apb_write(ADDR_STALL_CLOCKS, 32'hFFFF);
endtask
