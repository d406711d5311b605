module tb_inv_mon #(
    parameter int LANES = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic [20*LANES-1:0] ing_x_out,
    input logic [20*LANES-1:0] ing_y_out,
    input logic                ing_valid_out,
    input logic                ing_token_out,
    input logic [20*LANES-1:0] dbp_x_out,
    input logic [20*LANES-1:0] dbp_y_out,
    input logic                dbp_valid_out,
    input logic                dbp_token_out
);

  import ldb_tb_pkg::*;
  import tb_inv_pkg::*;

  longint ing_words;
  longint dbp_words;

  initial begin
    ing_words = 0;
    dbp_words = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ing_words <= 0;
      dbp_words <= 0;
    end else begin
      if (ing_valid_out && ing_file != 0) begin
        if ($isunknown({ing_x_out, ing_y_out, ing_token_out}))
          fail($sformatf("ingress word %0d has unknown bits", ing_words));
        $fdisplay(ing_file, "%0d %0d %h %h", ing_words, ing_token_out, ing_x_out, ing_y_out);
        ing_words <= ing_words + 1;
      end
      if (dbp_valid_out && dbp_file != 0) begin
        if ($isunknown({dbp_x_out, dbp_y_out, dbp_token_out}))
          fail($sformatf("section word %0d has unknown bits", dbp_words));
        $fdisplay(dbp_file, "%0d %0d %h %h", dbp_words, dbp_token_out, dbp_x_out, dbp_y_out);
        dbp_words <= dbp_words + 1;
      end
    end
  end

endmodule
