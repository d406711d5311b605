// boundary widths and derived sizes; include inside a module after LANES is declared

localparam integer ADC_W = 8;
localparam integer SMP_W = 10;
localparam integer SYM_W = 12;
localparam integer LLR_W = 5;

localparam integer SYMS = LANES / 2;
localparam integer FFT_N = 4 * LANES;

localparam integer ADC_BUS_W = ADC_W * LANES;
localparam integer SMP_BUS_W = 2 * SMP_W * LANES;
localparam integer SYM_BUS_W = 2 * SYM_W * SYMS;
localparam integer LLR_BEAT = 6 * LANES;
localparam integer TDATA_W = LLR_W * LLR_BEAT;
localparam integer TUSER_W = 3;

localparam integer SECTIONS = 6;

localparam [1:0] FMT_QPSK = 2'd0;
localparam [1:0] FMT_16QAM = 2'd1;
localparam [1:0] FMT_64QAM = 2'd2;

localparam [1:0] MIMO_MODE_HOLD = 2'd0;
localparam [1:0] MIMO_MODE_CMA = 2'd1;
localparam [1:0] MIMO_MODE_RDE = 2'd2;
localparam [1:0] MIMO_MODE_DD = 2'd3;

localparam integer FOE_D_FT = 60;
localparam integer FOE_TRACK_GAIN_W = 8;
localparam integer FOE_TRACK_GAIN_MAX = 96;
localparam integer FOE_TRACK_FRAC_W = 4;
localparam integer FOE_TRACK_INC_W = 10;
