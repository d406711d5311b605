module tb_eff_tap #(
    parameter int FIELD = 0,
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] value
);

  import ldb_tb_pkg::*;
  import tb_eff_pkg::*;

  int reported;
  bit reset_seen;

  initial reset_seen = 1'b0;

  // the expected field of this clock, stored at its falling edge, against the unit input
  always @(posedge clk) begin
    if (!rst_n) reset_seen = 1'b1;
    if (rst_n && reset_seen && eff_known && tb_acq_pkg::compare_on) begin
      checks++;
      eff_unit_checks[FIELD]++;
      if (value !== WIDTH'(eff_value[FIELD])) begin
        if (reported < 10)
          fail($sformatf("unit input of effective field %0d is %0d, expected %0d", FIELD,
                         value, eff_value[FIELD]));
        else errors++;
        reported++;
      end
    end
  end

endmodule
