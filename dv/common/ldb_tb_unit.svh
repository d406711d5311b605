// clock and reset of a unit testbench. The including module declares HALF_PERIOD. Reset is
// applied from time zero, so no monitor sees the design before it.

logic clk = 1'b0;
logic rst_n = 1'b0;

always #(HALF_PERIOD) clk = ~clk;

task automatic release_reset(input int clocks);
  repeat (clocks) @(negedge clk);
  rst_n = 1'b1;
endtask
