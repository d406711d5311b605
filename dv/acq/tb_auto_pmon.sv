module tb_auto_pmon #(
    parameter int LANES = 16
) (
    input logic clk
);

  import tb_top_pkg::*;
  import tb_mon_pkg::*;

  chandle mon_top;

  initial mon_top = null;

  // In the acquisition and sequencer benches the monitor model follows each new chain model and
  // takes the design's CPR words, which the chain model compares at its own boundary. It is renewed
  // at the falling edge, so that the monitor never sees a model without its chain.
  always @(negedge clk) begin
    tb_acq_pkg::pmon_windows_compared = pmon_windows;
    if (tb_acq_pkg::compare_on && model != null && model != mon_top) begin
      mon = mon_new(LANES, model);
      mon_top = model;
      pmon_from_design = 1'b1;
    end
  end

endmodule
