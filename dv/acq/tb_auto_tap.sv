module tb_auto_tap #(
    parameter int UNIT = 0,
    parameter int DELAY = 0,
    parameter bit AFTER = 1'b0,
    parameter bit MARK_SAME_CLOCK = 1'b0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       strobe,
    input logic [3:0] value,
    input logic       mark
);

  import ldb_tb_pkg::*;
  import tb_top_pkg::*;
  import tb_acq_pkg::*;
  import tb_auto_pkg::*;
  import tb_eff_pkg::*;

  // the unit's own setting and the one the model expects, -1 where the model gives none
  logic [3:0] history[DELAY+1];
  int expected[DELAY+1];
  bit held;
  bit strobe_before;

  function automatic int model_setting();
    if (!eff_known) return -1;
    case (UNIT)
      AT_CD: return 0;
      AT_FOE:
      return eff_value[EFF_FOE] | (eff_value[EFF_ACQ] << 1) | (eff_value[EFF_TRACK] << 3);
      AT_CPR: return eff_value[EFF_CPR];
      AT_PACK: return eff_value[EFF_LLR];
      default: return eff_value[EFF_MIMO];
    endcase
  endfunction

  // A mark (bank swap, INIT pulse) belongs to the next strobe, or to a strobe in its own clock
  // where MARK_SAME_CLOCK is set. AFTER takes the value in the clock after the strobe. The model
  // steps with the setting that the sequencer model and the host writes give, and the unit's own
  // input is held to it.
  always @(posedge clk) begin
    bit fire;
    for (int d = DELAY; d > 0; d--) begin
      history[d] = history[d-1];
      expected[d] = expected[d-1];
    end
    history[0]  = value;
    expected[0] = model_setting();
    fire = AFTER ? strobe_before : strobe === 1'b1;
    strobe_before = strobe === 1'b1;
    if (!rst_n) begin
      held = 1'b0;
    end else if (auto_model_on) begin
      bit marked;
      marked = held || (MARK_SAME_CLOCK && mark === 1'b1);
      if (fire) begin
        checks++;
        if (expected[DELAY] < 0) fail($sformatf("unit %0d: no model setting for this word", UNIT));
        else if (history[DELAY] !== 4'(expected[DELAY]))
          fail($sformatf("unit %0d took setting %0d, the model gives %0d", UNIT, history[DELAY],
                         expected[DELAY]));
        // after a failure the run goes on with the unit's own setting
        top_model_control(model, UNIT, (expected[DELAY] < 0 ? int'(history[DELAY]) : expected[DELAY]) |
                          (int'(marked) << 2) | ((auto_scan_est & 32'hFFFF) << 16));
        held = 1'b0;
      end
      if (mark === 1'b1 && !(fire && MARK_SAME_CLOCK)) held = 1'b1;
    end
  end

endmodule
