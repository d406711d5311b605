// capture constants; include inside a module after ldb_params.vh

localparam integer CAP_WORDS = 64;
localparam integer CAP_ROW_ADDR_W = 6;
localparam integer CAP_ENTRY_W = 24;
localparam integer CAP_HALF_W = 12;
localparam integer CAP_ROW_W = CAP_ENTRY_W * LANES;
localparam integer CAP_TRIG_W = 4;

// boundaries in chain order
localparam integer CAP_BOUNDARIES = 13;
localparam integer CAP_B_ADC = 0;
localparam integer CAP_B_ING = 1;
localparam integer CAP_B_CDB = 2;
localparam integer CAP_B_SEC0 = 3;
localparam integer CAP_B_MIMO = 9;
localparam integer CAP_B_FOE = 10;
localparam integer CAP_B_CPR = 11;
localparam integer CAP_B_LLR = 12;

// tap codes of CAP_CTRL.TAP
localparam [3:0] CAP_TAP_LLR = 4'd11;
localparam [3:0] CAP_TAP_ADC = 4'd12;

// trigger bits of CAP_CTRL.TRIG
localparam integer CAP_TRIG_LOS = 0;
localparam integer CAP_TRIG_LOCK = 1;
localparam integer CAP_TRIG_CMA = 2;
localparam integer CAP_TRIG_SLIP = 3;

// control states
localparam [1:0] CAP_IDLE = 2'd0;
localparam [1:0] CAP_PENDING = 2'd1;
localparam [1:0] CAP_ARMED = 2'd2;
localparam [1:0] CAP_RUN = 2'd3;

// tap chain, tap k at cap_tap_en[3*k +: 3] in the order of the boundaries above
localparam integer CAP_EN_W = 3;
localparam integer CAP_TAP_EN_W = CAP_EN_W * CAP_BOUNDARIES;
localparam integer CAP_EN_X = 0;
localparam integer CAP_EN_Y = 1;
localparam integer CAP_EN_VALID = 2;
localparam integer CAP_EN_DEPTH = 2;

// clocks from a word on its boundary to its ram write
localparam integer CAP_DELAY_MAX = 14;
localparam integer CAP_DELAY_LLR = 4;

// clocks from a change of tap or polarization until a capture may start
localparam integer CAP_SETTLE = 18;
