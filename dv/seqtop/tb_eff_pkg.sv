package tb_eff_pkg;

  localparam int EFF_LLR = 0;
  localparam int EFF_TR = 1;
  localparam int EFF_FOE = 2;
  localparam int EFF_CPR = 3;
  localparam int EFF_MIMO = 4;
  localparam int EFF_ACQ = 5;
  localparam int EFF_TRACK = 6;
  localparam int EFF_FREEZE = 7;
  localparam int EFF_FIELDS = 8;

  // expected register block outputs of the present clock, from the host writes and the sequencer
  // model, written at its falling edge
  int eff_value[EFF_FIELDS];
  bit eff_known;
  // access clock and address of the last APB write completed without error
  longint apb_write_clock;
  logic [15:0] apb_write_address;
  // clocks compared at the register block and at the units
  longint eff_regs_checks;
  longint eff_unit_checks[EFF_FIELDS];

endpackage
