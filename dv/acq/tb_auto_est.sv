module tb_auto_est (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] seq_scan_est
);

  import tb_top_pkg::*;
  import tb_auto_pkg::*;

  // a later commit or bank update takes its bulk target from this estimate
  always @(posedge clk) begin
    if (rst_n && auto_model_on && int'($signed(seq_scan_est)) != auto_scan_est) begin
      auto_scan_est = int'($signed(seq_scan_est));
      top_model_scan_est(model, auto_scan_est);
    end
  end

endmodule
