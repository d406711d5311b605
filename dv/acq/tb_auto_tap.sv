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

  logic [3:0] history[DELAY+1];
  bit held;
  bit strobe_before;

  // A mark (bank swap, INIT pulse) belongs to the next strobe, or to a strobe in its own clock
  // where MARK_SAME_CLOCK is set. AFTER takes the value in the clock after the strobe.
  always @(posedge clk) begin
    bit fire;
    for (int d = DELAY; d > 0; d--) history[d] = history[d-1];
    history[0] = value;
    fire = AFTER ? strobe_before : strobe === 1'b1;
    strobe_before = strobe === 1'b1;
    if (!rst_n) begin
      held = 1'b0;
    end else if (auto_model_on) begin
      bit marked;
      marked = held || (MARK_SAME_CLOCK && mark === 1'b1);
      if (fire) begin
        if ($isunknown(history[DELAY])) fail($sformatf("unit %0d setting has unknown bits", UNIT));
        top_model_control(model, UNIT, int'(history[DELAY]) | (int'(marked) << 2) |
                          ((auto_scan_est & 32'hFFFF) << 16));
        held = 1'b0;
      end
      if (mark === 1'b1 && !(fire && MARK_SAME_CLOCK)) held = 1'b1;
    end
  end

endmodule
