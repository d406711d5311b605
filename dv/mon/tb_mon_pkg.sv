package tb_mon_pkg;

  import ldb_tb_pkg::*;

  localparam int TAP_ING = 0;
  localparam int TAP_CDB = 1;
  localparam int TAP_SEC0 = 2;
  localparam int TAP_MIMO = 8;
  localparam int TAP_FOE = 9;
  localparam int TAP_CPR = 10;
  localparam int TAP_LLR = 11;
  localparam int TAP_ADC = 12;

  localparam int TRIG_LOS = 1;
  localparam int TRIG_LOCK_LOST = 2;
  localparam int TRIG_CMA_RESTART = 4;
  localparam int TRIG_SLIP = 8;

  import "DPI-C" function chandle mon_new(
    input int lanes,
    input chandle top
  );
  import "DPI-C" function void mon_reset(input chandle handle);
  import "DPI-C" function void mon_step(
    input chandle handle,
    input bit [ADC_BUS_MAX-1:0] xi,
    input bit [ADC_BUS_MAX-1:0] xq,
    input bit [ADC_BUS_MAX-1:0] yi,
    input bit [ADC_BUS_MAX-1:0] yq
  );
  import "DPI-C" function string mon_message(input chandle handle);
  import "DPI-C" function void mon_strict_taps(
    input chandle handle,
    input int mask
  );
  import "DPI-C" function int mon_pending(
    input chandle handle,
    input int tap
  );
  import "DPI-C" function void mon_pmon_restart(input chandle handle);
  import "DPI-C" function void mon_pmon_commit_now(input chandle handle);
  import "DPI-C" function int mon_pmon_word(
    input chandle handle,
    input int log2_symbols,
    input int use_design,
    input bit [WORD_BUS_MAX-1:0] x,
    input bit [WORD_BUS_MAX-1:0] y,
    input int token
  );
  import "DPI-C" function int mon_pmon_result(
    input chandle handle,
    input int which
  );
  import "DPI-C" function int mon_pmon_snr_low(
    input int sig_x,
    input int err_x,
    input int sig_y,
    input int err_y,
    input int ratio
  );
  import "DPI-C" function int mon_cap_clock(
    input chandle handle,
    input int clock,
    input int write,
    input int start,
    input int tap,
    input int pol,
    input int trig,
    input int events,
    input int valid
  );
  import "DPI-C" function int mon_cap_view(
    input chandle handle,
    input int clock
  );
  import "DPI-C" function int mon_cap_event(input chandle handle);
  import "DPI-C" function int mon_cap_refused(input chandle handle);
  import "DPI-C" function int mon_cap_ctrl(input chandle handle);
  import "DPI-C" function int mon_cap_done_clock(input chandle handle);
  import "DPI-C" function int mon_cap_read(
    input chandle handle,
    input int word,
    input int lane,
    output int error
  );
  import "DPI-C" function int mon_cap_index(
    input chandle handle,
    input int row
  );
  import "DPI-C" function int mon_cap_levels(input int lanes);
  import "DPI-C" function int mon_readback(
    input chandle handle,
    input int which
  );

  chandle mon;

  // clocks seen by each bound checker, so that a bind that found no target cannot pass
  longint pmon_mon_clocks;
  longint cap_mon_clocks;

  // automatic mode: the chain model runs behind the design, so the monitor takes the design's CPR words
  bit pmon_from_design;

  // sums that the registers show from a clock on
  typedef struct {
    longint clock;
    bit [31:0] sum[4];
  } pmon_load_t;
  pmon_load_t pmon_loads[$];
  longint pmon_window_end;
  longint pmon_windows;
  longint pmon_flag_changes;
  bit pmon_flag;
  longint pmon_ctrl_pulses[$];

  longint cap_starts[$];
  longint cap_done_events;
  longint cap_rows_taken;
  longint cap_fire_clock;
  longint cap_last_clock;

  function automatic void clear();
    pmon_loads.delete();
    pmon_window_end = -1;
    pmon_windows = 0;
    pmon_flag_changes = 0;
    pmon_flag = 0;
    pmon_ctrl_pulses.delete();
    cap_starts.delete();
    cap_done_events = 0;
    cap_rows_taken = 0;
    cap_fire_clock = -1;
    cap_last_clock = -1;
  endfunction

  // the four registers as a read in clock a must see them
  function automatic bit [31:0] pmon_visible(input longint a, input int which);
    bit [31:0] value = 0;
    foreach (pmon_loads[i]) if (pmon_loads[i].clock <= a) value = pmon_loads[i].sum[which];
    return value;
  endfunction

endpackage
