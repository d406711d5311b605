module tb_top_mon #(
    parameter int LANES = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic [20*LANES-1:0] ing_x_out,
    input logic [20*LANES-1:0] ing_y_out,
    input logic                ing_valid_out,
    input logic                ing_token_out,
    input logic [20*LANES-1:0] cdb_x_out,
    input logic [20*LANES-1:0] cdb_y_out,
    input logic                cdb_valid_out,
    input logic                cdb_token_out,
    input logic [20*LANES-1:0] dbp_x_out,
    input logic [20*LANES-1:0] dbp_y_out,
    input logic                dbp_valid_out,
    input logic                dbp_token_out,
    input logic [12*LANES-1:0] mimo_x_out,
    input logic [12*LANES-1:0] mimo_y_out,
    input logic                mimo_valid_out,
    input logic                mimo_token_out,
    input logic [12*LANES-1:0] foe_x_out,
    input logic [12*LANES-1:0] foe_y_out,
    input logic                foe_valid_out,
    input logic                foe_token_out,
    input logic [12*LANES-1:0] cpr_x_out,
    input logic [12*LANES-1:0] cpr_y_out,
    input logic                cpr_valid_out,
    input logic                cpr_token_out,
    input logic [        15:0] tr_phase,
    input logic                tr_valid,
    input logic                commit_now
);

  import ldb_tb_pkg::*;
  import tb_top_pkg::*;

  // clocks from the odd word entering the bulk cd unit to tr_valid
  localparam int LF = (LANES == 16) ? 11 : (LANES == 32) ? 14 : (LANES == 64) ? 15 : (LANES == 128) ? 18 : 19;
  localparam int TR_DELAY = LF + $clog2(LANES) + 9;

  longint cycle;
  longint word_count [6];
  longint odd_cycle  [$];
  longint tr_updates;
  // blocks whose clock 1 reached the detector at or after the last commit_now, LF + 1 clocks after
  // their odd word entered the bulk cd unit, which takes the whole block to the new correction
  int commit_now_blocks;
  int commit_now_count;

  initial begin
    cycle = 0;
    tr_updates = 0;
    commit_now_blocks = 0;
    commit_now_count = 0;
    for (int b = 0; b < 6; b++) word_count[b] = 0;
  end

  task automatic check(input int which, input logic [WORD_BUS_MAX-1:0] x,
                       input logic [WORD_BUS_MAX-1:0] y, input logic token);
    if ($isunknown(x) || $isunknown(y) || $isunknown(token)) begin
      fail($sformatf("boundary %0d word %0d has unknown bits", which, word_count[which]));
    end else if (top_model_check_word(model, which, x, y, int'(token)) != 0) begin
      fail(top_model_message(model));
    end
    word_count[which]++;
    checks++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || !scoreboard_on) begin
      for (int b = 0; b < 6; b++) word_count[b] = 0;
      odd_cycle.delete();
    end else begin
      if (ing_valid_out) begin
        if (word_count[B_ING] % 2 == 1) odd_cycle.push_back(cycle);
        check(B_ING, WORD_BUS_MAX'(ing_x_out), WORD_BUS_MAX'(ing_y_out), ing_token_out);
      end
      if (cdb_valid_out && (chain_checks_on || boundary_checks_on))
        check(B_CDB, WORD_BUS_MAX'(cdb_x_out), WORD_BUS_MAX'(cdb_y_out), cdb_token_out);
      if (dbp_valid_out && (chain_checks_on || boundary_checks_on))
        check(B_DBP, WORD_BUS_MAX'(dbp_x_out), WORD_BUS_MAX'(dbp_y_out), dbp_token_out);
      if (mimo_valid_out && (chain_checks_on || boundary_checks_on))
        check(B_MIMO, WORD_BUS_MAX'(mimo_x_out), WORD_BUS_MAX'(mimo_y_out), mimo_token_out);
      if (foe_valid_out && (chain_checks_on || boundary_checks_on))
        check(B_FOE, WORD_BUS_MAX'(foe_x_out), WORD_BUS_MAX'(foe_y_out), foe_token_out);
      if (cpr_valid_out && (chain_checks_on || boundary_checks_on))
        check(B_CPR, WORD_BUS_MAX'(cpr_x_out), WORD_BUS_MAX'(cpr_y_out), cpr_token_out);

      if (commit_now === 1'b1) begin
        commit_now_count++;
        commit_now_blocks = 0;
        foreach (odd_cycle[k]) if (odd_cycle[k] + LF + 1 >= cycle) commit_now_blocks++;
      end

      if (tr_valid && chain_checks_on) begin
        if (tr_write_pending) begin
          if (tr_phase !== tr_write_value[15:0])
            fail($sformatf(
                 "tr_phase %h after the TR_PHASE write, expected %h", tr_phase, tr_write_value[15:0]
                 ));
          tr_write_pending = 0;
        end else begin
          int expected;
          expected = top_model_tr_next(model);
          if (expected < 0)
            fail($sformatf("tr_valid with no loop update pending (update %0d)", tr_updates));
          else if (tr_phase !== expected[15:0])
            fail($sformatf(
                 "loop update %0d: tr_phase %h, model %h", tr_updates, tr_phase, expected[15:0]));
          if (odd_cycle.size() == 0)
            fail($sformatf("loop update %0d with no block at the bulk cd input", tr_updates));
          else begin
            longint entered;
            entered = odd_cycle.pop_front();
            if (cycle - entered != 64'(TR_DELAY))
              fail($sformatf(
                   "loop update %0d came %0d clocks after its block, expected %0d",
                   tr_updates,
                   cycle - entered,
                   TR_DELAY
                   ));
          end
          tr_updates++;
        end
        checks++;
      end
    end
  end

endmodule
