package tb_auto_pkg;

  import ldb_tb_pkg::*;

  // automatic mode against the chain model, fed with the settings of the sequencer model
  localparam int AT_CD = 0;
  localparam int AT_MIMO = 1;
  localparam int AT_FOE = 2;
  localparam int AT_CPR = 3;
  localparam int AT_PACK = 4;
  localparam int AT_ROW = 5;

  bit auto_model_on;
  int auto_scan_est;

  import "DPI-C" function void top_model_defer(input chandle model);
  import "DPI-C" function void top_model_control(
    input chandle model,
    input int unit,
    input int value
  );
  import "DPI-C" function void top_model_scan_est(
    input chandle model,
    input int value
  );
  import "DPI-C" function void top_model_place(
    input chandle model,
    input int bank
  );
  import "DPI-C" function void top_model_defer_timing(
    input chandle model,
    input int kind,
    input int value
  );
  import "DPI-C" function void top_model_defer_beat(
    input chandle model,
    input bit [BEAT_BUS_MAX-1:0] data,
    input int user
  );
  import "DPI-C" function int top_model_deferred_count(
    input chandle model,
    input int which
  );

endpackage
