module tb_inv;

  import ldb_tb_pkg::*;
  import tb_inv_pkg::*;

  parameter int LANES = 16;

  `include "ldb_tb_top.svh"

  string name;
  string case_base;
  string out_dir;

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
  endfunction

  initial begin
    ing_file = 0;
    dbp_file = 0;
  end

  bind ldb_top tb_inv_mon #(
      .LANES(LANES)
  ) u_inv_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .ing_x_out    (ing_x_out),
      .ing_y_out    (ing_y_out),
      .ing_valid_out(ing_valid_out),
      .ing_token_out(ing_token_out),
      .dbp_x_out    (dbp_x_out),
      .dbp_y_out    (dbp_y_out),
      .dbp_valid_out(dbp_valid_out),
      .dbp_token_out(dbp_token_out)
  );

  // offline comparison with the ideal filter, result line "checks failures snr bound"
  task automatic run_checker();
    int  rc;
    int  file;
    int  checker_checks;
    int  checker_failures;
    real snr;
    real bound;
    rc = $system(
        {
          "PYTHONDONTWRITEBYTECODE=1 python3 dv/inv/check_inv.py --case ",
          case_base,
          " --capture ",
          out_dir,
          " --name ",
          name
        }
    );
    if (rc != 0) fail($sformatf("checker exited with %0d", rc));
    file = $fopen({out_dir, "/result.txt"}, "r");
    if (file == 0) $fatal(1, "tb_inv: checker wrote no %s/result.txt", out_dir);
    if ($fscanf(file, "%d %d %f %f", checker_checks, checker_failures, snr, bound) != 4)
      $fatal(1, "tb_inv: cannot read %s/result.txt", out_dir);
    $fclose(file);
    checks += 64'(checker_checks);
    $display("result %s: SNR %0.2f dB against the ideal filter, bound %0.2f dB", name, snr, bound);
    if (checker_checks == 0) fail("checker performed no checks");
    if (checker_failures != 0) fail($sformatf("%0d checker failures", checker_failures));
  endtask

  initial begin
    int words;

    if (!$value$plusargs("NAME=%s", name)) name = "inv_six_p";
    if (!$value$plusargs("CASE=%s", case_base)) case_base = {"build/cases/inv/", name};
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = {"build/inv/", name};
    if (adc_open(case_base) != 0) $fatal(1, "tb_inv: cannot read the case %s", case_base);
    if (adc_cfg_int("lanes", 0) != LANES)
      $fatal(
          1,
          "tb_inv: case %s is for LANES = %0d, built with %0d",
          case_base,
          adc_cfg_int(
              "lanes", 0
          ),
          LANES
      );
    words = adc_cfg_int("words", 0);
    bench = name;
    watchdog_limit = 64'(words) * 4 + 100000;

    void'($system({"mkdir -p ", out_dir}));
    ing_file = $fopen({out_dir, "/ing.txt"}, "w");
    dbp_file = $fopen({out_dir, "/dbp.txt"}, "w");
    if (ing_file == 0 || dbp_file == 0) $fatal(1, "tb_inv: cannot write into %s", out_dir);

    reset_block(6);

    // manual mode with every loop off, then the case settings in one commit
    apb_write(ADDR_STALL_CLOCKS, 32'hFFFF);
    apb_expect(ADDR_ID, 32'hFFFF_FFFF, RST_ID);
    apb_expect(ADDR_PARAMS, 32'h0000_01FF, 32'(LANES));
    apb_write(ADDR_CTRL, 32'h0);
    apb_expect(ADDR_CTRL_EFF, 32'h7E, 32'h0);
    load_registers({case_base, ".regs"}, 1);
    apb_write(ADDR_COMMIT, 32'h1);

    run_words(words, adc_cfg_int("gap", 0));
    repeat (400) @(posedge clk);

    $fclose(ing_file);
    $fclose(dbp_file);
    ing_file = 0;
    dbp_file = 0;
    run_checker();

    if (errors != 0 || checks == 0) $fatal(1, "tb_inv: %0d errors", errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule
