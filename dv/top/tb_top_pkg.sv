package tb_top_pkg;

  import ldb_tb_pkg::*;

  localparam int B_ING = 0;
  localparam int B_CDB = 1;
  localparam int B_DBP = 2;
  localparam int B_MIMO = 3;
  localparam int B_FOE = 4;
  localparam int B_CPR = 5;
  localparam int Q_TR = 7;

  localparam int DBP_SECTIONS = 6;

  // latency target with every section on, ingress input to LLR output
  localparam int LATENCY_TARGET_CLOCKS = 320;
  // the ADC word is registered once at the top, ahead of the ingress input
  localparam int ADC_REGISTER_CLOCKS = 1;

  // chain model
  import "DPI-C" function chandle top_model_new(input int lanes);
  import "DPI-C" function void top_model_reset(input chandle model);
  import "DPI-C" function void top_model_write(
    input chandle model,
    input int address,
    input int data
  );
  import "DPI-C" function void top_model_commit(input chandle model);
  import "DPI-C" function void top_model_commit_now(input chandle model);
  import "DPI-C" function int top_model_commit_now_blocks(input chandle model, input int blocks);
  import "DPI-C" function int top_model_step(
    input chandle model,
    input bit [ADC_BUS_MAX-1:0] xi,
    input bit [ADC_BUS_MAX-1:0] xq,
    input bit [ADC_BUS_MAX-1:0] yi,
    input bit [ADC_BUS_MAX-1:0] yq
  );
  import "DPI-C" function string top_model_message(input chandle model);
  import "DPI-C" function int top_model_pending(
    input chandle model,
    input int which
  );
  import "DPI-C" function int top_model_check_word(
    input chandle model,
    input int which,
    input bit [WORD_BUS_MAX-1:0] x,
    input bit [WORD_BUS_MAX-1:0] y,
    input int token
  );
  import "DPI-C" function int top_model_check_beat(
    input chandle model,
    input bit [BEAT_BUS_MAX-1:0] data,
    input int user
  );
  import "DPI-C" function int top_model_check_beat_dropping(
    input chandle model,
    input bit [BEAT_BUS_MAX-1:0] data,
    input int user,
    output int dropped
  );
  import "DPI-C" function int top_model_drop_pending_beats(input chandle model);
  import "DPI-C" function int top_model_tr_next(input chandle model);
  import "DPI-C" function int top_model_load_bits(
    input string base,
    input int bits_per_symbol
  );
  import "DPI-C" function int top_model_analyse(
    input chandle model,
    input int which,
    input int first_word,
    input int last_word,
    output real snr_db,
    output int errors,
    output int bits
  );

  import "DPI-C" function int top_model_analyse_any(
    input chandle model,
    input int which,
    input int first_word,
    input int last_word,
    input int format,
    output real snr_db,
    output int symbol_errors,
    output int symbols,
    output int turns,
    output int distinct
  );
  import "DPI-C" function int top_model_pol_figure(
    input chandle model,
    input int which,
    input int pol,
    input int item
  );
  import "DPI-C" function int top_model_freq(
    input chandle model,
    input int word
  );
  import "DPI-C" function int top_model_foe_status(
    input chandle model,
    input int which
  );
  import "DPI-C" function int top_model_count(
    input chandle model,
    input int which
  );
  import "DPI-C" function void top_model_record_beat(
    input chandle model,
    input bit [BEAT_BUS_MAX-1:0] data
  );
  import "DPI-C" function void top_model_record_word(
    input chandle model,
    input bit [WORD_BUS_MAX-1:0] x,
    input bit [WORD_BUS_MAX-1:0] y
  );
  import "DPI-C" function int top_model_record_words(
    input chandle model,
    input int which
  );
  import "DPI-C" function int top_model_llr_ber(
    input chandle model,
    input int base_beat,
    input int first_word,
    input int last_word,
    input int guess,
    input int span,
    output int errors,
    output int bits
  );

  chandle model;
  // low until the first reset, while the design runs from its power-up state
  bit scoreboard_on;
  // low in automatic mode, where the model does not follow the sequencer past the ingress
  bit chain_checks_on = 1'b1;
  // automatic mode with the model fed from the units: the boundaries are compared, tr_phase is not
  bit boundary_checks_on;

  // output fifo compared in every clock, beats dropped before the next head beat, and drops since reset
  bit flow_checks_on;
  int flow_gap;
  int flow_drops;

  // set by the testbench around a TR_PHASE write
  bit tr_write_pending;
  int tr_write_value;

endpackage
