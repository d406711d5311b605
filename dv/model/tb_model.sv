module tb_model;
  import "DPI-C" function int ldbm_selftest();

  int result;

  initial begin
    result = ldbm_selftest();
    if (result <= 0) $fatal(1, "model self-test: %0d failures", -result);
    $display("PASS model_selftest checks=%0d", result);
    $finish;
  end

  initial begin
    #1000000;
    $fatal(1, "watchdog: model self-test did not finish");
  end
endmodule
