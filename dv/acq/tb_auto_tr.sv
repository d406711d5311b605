module tb_auto_tr #(
    parameter int LANES = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tr_bin_valid,
    input logic        tr_bin_half,
    input logic        cfg_eff_tr_en,
    input logic        tr_phase_wr,
    input logic [15:0] st_tr_err,
    input logic [15:0] tr_phase,
    input logic        tr_valid
);

  import ldb_tb_pkg::*;
  import tb_top_pkg::*;
  import tb_auto_pkg::*;
  import tb_eff_pkg::*;

  // clock 0 of a block at the unit input to the clock its error shows in TR_ERR, port stage included
  localparam int ERROR_LATENCY = 1 + 1 + 4 + $clog2(LANES / 4) + 2;

  longint cycle;
  longint error_due[$];
  longint write_cycle;

  // the loop enable of the clock before the error shows, as the unit takes it through its port stage
  logic tr_en_pin_q;
  logic tr_en_known_q;
  int   tr_en_model_q;

  initial begin
    cycle = 0;
    write_cycle = -10;
  end

  // Each block updates the loop with the TR_EN of the clock before its error shows, which the model
  // takes from the sequencer model and the host writes. The design's TR_ERR and tr_phase are compared as
  // the model reaches them.
  always @(posedge clk) begin
    tr_en_pin_q   <= cfg_eff_tr_en;
    tr_en_known_q <= eff_known;
    tr_en_model_q <= eff_value[EFF_TR];
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      error_due.delete();
    end else if (auto_model_on) begin
      if (tr_bin_valid === 1'b1 && tr_bin_half === 1'b0) error_due.push_back(cycle + ERROR_LATENCY);
      if (error_due.size() != 0 && error_due[0] == cycle) begin
        void'(error_due.pop_front());
        checks++;
        if (!tr_en_known_q) begin
          fail("timing: no model setting for the loop enable");
          top_model_defer_timing(model, 0, int'(tr_en_pin_q));
        end else begin
          if (tr_en_pin_q !== 1'(tr_en_model_q))
            fail($sformatf("timing unit TR_EN %b, the model gives %0d", tr_en_pin_q, tr_en_model_q));
          top_model_defer_timing(model, 0, tr_en_model_q);
        end
        if ($isunknown(st_tr_err)) fail("TR_ERR has unknown bits");
        top_model_defer_timing(model, 1, int'($signed(st_tr_err)));
      end
      if (tr_phase_wr === 1'b1) begin
        write_cycle = cycle;
        fail("a TR_PHASE write in automatic mode is not followed by the model");
      end
      if (tr_valid === 1'b1 && cycle != write_cycle + 2) begin
        if ($isunknown(tr_phase)) fail("tr_phase has unknown bits");
        top_model_defer_timing(model, 2, int'(tr_phase));
      end
    end
  end

endmodule
