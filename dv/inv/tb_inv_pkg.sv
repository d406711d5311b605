package tb_inv_pkg;

  localparam int MAX_LANES = 256;
  localparam int ADC_BUS_MAX = 8 * MAX_LANES;

  import "DPI-C" function int adc_open(input string base);
  import "DPI-C" function int adc_cfg_int(
    input string key,
    input int fallback
  );
  import "DPI-C" function void adc_next(
    input int tr_phase,
    output bit [ADC_BUS_MAX-1:0] xi,
    output bit [ADC_BUS_MAX-1:0] xq,
    output bit [ADC_BUS_MAX-1:0] yi,
    output bit [ADC_BUS_MAX-1:0] yq
  );

  // capture files, open while the monitor records
  int ing_file;
  int dbp_file;
  longint checks;
  int errors;

  function automatic void fail(input string what);
    errors++;
    $error("tb_inv: %s", what);
  endfunction

endpackage
