// register map; include inside a module

// control and status
localparam [15:0] ADDR_ID = 16'h0000;
localparam [15:0] ADDR_PARAMS = 16'h0004;
localparam [15:0] ADDR_CTRL = 16'h0008;
localparam [15:0] ADDR_COMMIT = 16'h000C;
localparam [15:0] ADDR_STATUS = 16'h0010;
localparam [15:0] ADDR_IRQ_STATUS = 16'h0014;
localparam [15:0] ADDR_IRQ_ENABLE = 16'h0018;
localparam [15:0] ADDR_STALL_CLOCKS = 16'h001C;
localparam [15:0] ADDR_CTRL_EFF = 16'h0020;

// counters
localparam [15:0] ADDR_CNT_CLIP_XI = 16'h0080;
localparam [15:0] ADDR_CNT_CLIP_XQ = 16'h0084;
localparam [15:0] ADDR_CNT_CLIP_YI = 16'h0088;
localparam [15:0] ADDR_CNT_CLIP_YQ = 16'h008C;
localparam [15:0] ADDR_CNT_OVERFLOW = 16'h0090;
localparam [15:0] ADDR_CNT_PARTIAL = 16'h0094;
localparam [15:0] ADDR_CNT_REACQ = 16'h0098;
localparam [15:0] ADDR_CNT_CMA_RESTART = 16'h009C;
localparam [15:0] ADDR_CNT_SLIP_X = 16'h00A0;
localparam [15:0] ADDR_CNT_SLIP_Y = 16'h00A4;
localparam [15:0] ADDR_CNT_MIMO_DROP = 16'h00A8;
localparam [15:0] ADDR_CNT_MIMO_REPEAT = 16'h00AC;

// sample ingress
localparam [15:0] ADDR_ING_CTRL = 16'h0100;
localparam [15:0] ADDR_ING_PWR_WIN = 16'h0104;
localparam [15:0] ADDR_ING_LOS = 16'h0108;
localparam [15:0] ADDR_ING_IQ_HOST_X = 16'h0110;
localparam [15:0] ADDR_ING_IQ_HOST_Y = 16'h0114;
localparam [15:0] ADDR_ING_IQ_X = 16'h0118;
localparam [15:0] ADDR_ING_IQ_Y = 16'h011C;
localparam [15:0] ADDR_ING_POWER = 16'h0120;
localparam [15:0] ADDR_ING_DC = 16'h0130;
localparam [15:0] ADDR_ING_SKEW_INT = 16'h0140;
localparam [15:0] ADDR_ING_SKEW_COEF = 16'h0180;

// bulk cd and timing
localparam [15:0] ADDR_CD_DISP = 16'h0200;
localparam [15:0] ADDR_CD_TRIM = 16'h0204;
localparam [15:0] ADDR_CD_EDGE = 16'h0208;
localparam [15:0] ADDR_CD_ACTIVE = 16'h0210;
localparam [15:0] ADDR_CD_SECSUM = 16'h0214;
localparam [15:0] ADDR_TR_GAIN = 16'h0220;
localparam [15:0] ADDR_TR_PHASE = 16'h0224;
localparam [15:0] ADDR_TR_ERR = 16'h0228;
localparam [15:0] ADDR_SCAN_CTRL = 16'h0240;
localparam [15:0] ADDR_SCAN_STEP = 16'h0244;
localparam [15:0] ADDR_SCAN_EST = 16'h0248;
localparam [15:0] ADDR_SCAN_COST = 16'h024C;

// back-propagation sections, section s at ADDR_SEC_BASE + SEC_STRIDE * s
localparam [15:0] ADDR_SEC_BASE = 16'h0400;
localparam [15:0] SEC_STRIDE = 16'h0080;
localparam [6:0] SEC_OFS_CTRL = 7'h00;
localparam [6:0] SEC_OFS_DISP = 7'h04;
localparam [6:0] SEC_OFS_GAMMA = 7'h08;
localparam [6:0] SEC_OFS_SMOOTH = 7'h0C;
localparam [6:0] SEC_OFS_COEF = 7'h40;
localparam integer SEC_COEF_TAPS = 13;

// mimo
localparam [15:0] ADDR_MIMO_CTRL = 16'h0800;
localparam [15:0] ADDR_MIMO_TAPS = 16'h0804;
localparam [15:0] ADDR_MIMO_CMA_R2 = 16'h0808;
localparam [15:0] ADDR_MIMO_SING = 16'h080C;
localparam [15:0] ADDR_MIMO_TAP_SEL = 16'h0810;
localparam [15:0] ADDR_MIMO_TAP_DATA = 16'h0814;
localparam [15:0] ADDR_MIMO_CENTRE = 16'h0818;

// frequency offset and carrier phase
localparam [15:0] ADDR_FOE_CTRL = 16'h0900;
localparam [15:0] ADDR_FOE_FREQ = 16'h0904;
localparam [15:0] ADDR_FOE_EST = 16'h0908;
localparam [15:0] ADDR_FOE_TRACK = 16'h090C;
localparam [15:0] ADDR_FOE_TRACK_SUM = 16'h0910;
localparam [15:0] ADDR_CPR_WIN = 16'h0A00;
localparam [15:0] ADDR_CPR_SLIP = 16'h0A04;
localparam [15:0] ADDR_CPR_PHASE_X = 16'h0A08;
localparam [15:0] ADDR_CPR_PHASE_Y = 16'h0A0C;

// demapper
localparam [15:0] ADDR_FORMAT = 16'h0B00;
localparam [15:0] ADDR_LLR_SCALE = 16'h0B04;

// performance monitor
localparam [15:0] ADDR_PMON_CTRL = 16'h0C00;
localparam [15:0] ADDR_PMON_SIG_X = 16'h0C04;
localparam [15:0] ADDR_PMON_ERR_X = 16'h0C08;
localparam [15:0] ADDR_PMON_SIG_Y = 16'h0C0C;
localparam [15:0] ADDR_PMON_ERR_Y = 16'h0C10;
localparam [15:0] ADDR_PMON_SNR_MIN = 16'h0C14;
localparam [15:0] ADDR_PMON_SCAN_EST = 16'h0C18;

// sequencer
localparam [15:0] ADDR_SEQ_TO_SIGNAL = 16'h0D00;
localparam [15:0] ADDR_SEQ_TO_SCAN = 16'h0D04;
localparam [15:0] ADDR_SEQ_TO_TIMING = 16'h0D08;
localparam [15:0] ADDR_SEQ_TO_CMA = 16'h0D0C;
localparam [15:0] ADDR_SEQ_TO_FREQ = 16'h0D10;
localparam [15:0] ADDR_SEQ_TO_RADIUS = 16'h0D14;
localparam [15:0] ADDR_SEQ_TO_DD = 16'h0D18;
localparam [15:0] ADDR_SEQ_SLIP_MAX = 16'h0D1C;
localparam [15:0] ADDR_SEQ_TR_ERR_MAX = 16'h0D20;

// capture
localparam [15:0] ADDR_CAP_CTRL = 16'h0E00;
localparam [15:0] ADDR_CAP_STATUS = 16'h0E04;
localparam [15:0] ADDR_CAP_ADDR = 16'h0E08;
localparam [15:0] ADDR_CAP_DATA = 16'h0E0C;

// field positions
localparam integer PARAMS_LANES_LSB = 0;
localparam integer PARAMS_VERSION_LSB = 16;
localparam integer CTRL_AUTO_BIT = 0;
localparam integer CTRL_LLR_EN_BIT = 1;
localparam integer CTRL_TR_EN_BIT = 2;
localparam integer CTRL_FOE_EN_BIT = 3;
localparam integer CTRL_CPR_EN_BIT = 4;
localparam integer CTRL_MIMO_MODE_LSB = 5;
localparam integer COMMIT_BIT = 0;
localparam integer STATUS_COMMIT_BUSY_BIT = 0;
localparam integer STATUS_CD_GEN_BUSY_BIT = 1;
localparam integer STATUS_CD_BANK_SEL_BIT = 2;
localparam integer STATUS_LOS_BIT = 3;
localparam integer STATUS_LOCKED_BIT = 4;
localparam integer STATUS_STALL_BIT = 5;
localparam integer STATUS_SEQ_STATE_LSB = 8;
localparam integer STATUS_CAP_BUSY_BIT = 12;
localparam integer STATUS_CAP_DONE_BIT = 13;
localparam integer IRQ_OVERFLOW_BIT = 0;
localparam integer IRQ_LOCK_LOST_BIT = 1;
localparam integer IRQ_LOS_BIT = 2;
localparam integer IRQ_CMA_RESTART_BIT = 3;
localparam integer IRQ_CAP_DONE_BIT = 4;
localparam integer IRQ_SLIP_BIT = 5;
localparam integer IRQ_LOCKED_BIT = 6;
localparam integer IRQ_PARTIAL_BIT = 7;
localparam integer IRQ_COMMIT_DONE_BIT = 8;
localparam integer IRQ_BULK_SAT_BIT = 9;
localparam integer IRQ_BITS = 10;
localparam integer ING_CTRL_DC_EN_BIT = 0;
localparam integer ING_CTRL_IQ_EN_BIT = 1;
localparam integer ING_CTRL_IQ_ADAPT_BIT = 2;
localparam integer ING_CTRL_DC_SHIFT_LSB = 4;
localparam integer ING_CTRL_IQ_SHIFT_LSB = 8;
localparam integer ING_CTRL_CLIP_FREEZE_LSB = 16;
localparam integer ING_LOS_WORDS_LSB = 16;
localparam integer ING_IQ_GAIN_LSB = 0;
localparam integer ING_IQ_PHASE_LSB = 16;
localparam integer TR_GAIN_KI_SHIFT_LSB = 8;
localparam integer SCAN_CTRL_START_BIT = 0;
localparam integer SCAN_CTRL_LOG2_BLOCKS_LSB = 8;
localparam integer SCAN_STEP_FINE_LSB = 16;
localparam integer SEC_CTRL_BYPASS_BIT = 0;
localparam integer SEC_CTRL_TAYLOR2_BIT = 1;
localparam integer SEC_CTRL_SMOOTH_EN_BIT = 2;
localparam integer SEC_CTRL_TAPS_LSB = 8;
localparam integer SEC_SMOOTH_C1_LSB = 10;
localparam integer SEC_SMOOTH_C2_LSB = 20;
localparam integer SEC_COEF_IM_LSB = 16;
localparam integer MIMO_CTRL_INIT_BIT = 8;
localparam integer MIMO_CTRL_INIT_SPIKE_BIT = 9;
localparam integer MIMO_TAP_SEL_TAP_LSB = 8;
localparam integer MIMO_TAP_DATA_IM_LSB = 16;
localparam integer MIMO_CENTRE_EN_BIT = 8;
localparam integer FOE_CTRL_GAIN_SHIFT_LSB = 8;
localparam integer FOE_CTRL_ACQ_BIT = 16;
localparam integer FOE_CTRL_TRACK_BIT = 17;
localparam integer FOE_CTRL_FREEZE_BIT = 18;
localparam integer CAP_CTRL_START_BIT = 0;
localparam integer CAP_CTRL_TAP_LSB = 1;
localparam integer CAP_CTRL_POL_BIT = 5;
localparam integer CAP_CTRL_TRIG_LSB = 8;
localparam integer CAP_STATUS_BUSY_BIT = 0;
localparam integer CAP_STATUS_DONE_BIT = 1;
localparam integer CAP_ADDR_LANE_LSB = 8;

// reset values
localparam [31:0] RST_ID = 32'h4C44_4250;
localparam [15:0] RST_VERSION = 16'h0001;
localparam [15:0] RST_STALL_CLOCKS = 16'd1024;
localparam RST_ING_DC_EN = 1'b1;
localparam RST_ING_IQ_EN = 1'b1;
localparam [3:0] RST_ING_DC_SHIFT = 4'd10;
localparam [3:0] RST_ING_IQ_SHIFT = 4'd12;
localparam [7:0] RST_ING_CLIP_FREEZE = 8'd4;
localparam [3:0] RST_ING_PWR_WIN = 4'd6;
localparam [15:0] RST_ING_LOS_THRESH = 16'h0100;
localparam [15:0] RST_ING_LOS_WORDS = 16'd64;
localparam [11:0] RST_ING_IQ_GAIN = 12'd2048;
localparam [11:0] RST_ING_SKEW_COEF_CENTRE = 12'd1024;
localparam integer RST_ING_SKEW_CENTRE_TAP = 3;
localparam [4:0] RST_TR_KP_SHIFT = 5'd6;
localparam [4:0] RST_TR_KI_SHIFT = 5'd14;
localparam [3:0] RST_SCAN_LOG2_BLOCKS = 4'd7;
localparam [15:0] RST_SCAN_COARSE = 16'd150;
localparam [15:0] RST_SCAN_FINE = 16'd25;
localparam RST_SEC_BYPASS = 1'b1;
localparam [4:0] RST_SEC_TAPS = 5'd25;
localparam [9:0] RST_SEC_SMOOTH_C0 = 10'd512;
localparam [9:0] RST_SEC_COEF_CENTRE = 10'd256;
localparam [3:0] RST_MIMO_MU_SHIFT = 4'd10;
localparam RST_MIMO_INIT_SPIKE = 1'b1;
localparam [3:0] RST_MIMO_TAPS = 4'd15;
localparam [19:0] RST_MIMO_CMA_R2 = 20'd524288;
localparam [15:0] RST_MIMO_SING = 16'd4096;
localparam [7:0] RST_MIMO_CENTRE_THRESH = 8'd16;
localparam RST_MIMO_CENTRE_EN = 1'b1;
localparam [3:0] RST_FOE_LOG2_AVG = 4'd4;
localparam [3:0] RST_FOE_GAIN_SHIFT = 4'd4;
localparam RST_FOE_ACQ = 1'b1;
localparam RST_FOE_TRACK = 1'b0;
localparam RST_FOE_FREEZE = 1'b0;
localparam [7:0] RST_FOE_TRACK_GAIN = 8'd32;
localparam [2:0] RST_CPR_WIN = 3'd7;
localparam [15:0] RST_CPR_SLIP = 16'h1C00;
localparam [11:0] RST_LLR_SCALE = 12'd256;
localparam [4:0] RST_PMON_LOG2_SYMBOLS = 5'd12;
localparam [15:0] RST_PMON_SNR_MIN = 16'd1024;
localparam [15:0] RST_SEQ_TO_SIGNAL = 16'd512;
localparam [15:0] RST_SEQ_TO_SCAN = 16'd9000;
localparam [15:0] RST_SEQ_TO_TIMING = 16'd6000;
localparam [15:0] RST_SEQ_TO_CMA = 16'd10000;
localparam [15:0] RST_SEQ_TO_FREQ = 16'd2000;
localparam [15:0] RST_SEQ_TO_RADIUS = 16'd5000;
localparam [15:0] RST_SEQ_TO_DD = 16'd5000;
localparam [15:0] RST_SEQ_SLIP_MAX = 16'd16;
localparam [15:0] RST_SEQ_TR_ERR_MAX = 16'h2000;
