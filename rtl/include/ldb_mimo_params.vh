// equalizer constants; include inside a module after ldb_params.vh

localparam integer MIMO_NTAPS = 15;
localparam integer MIMO_CENTRE = 7;
localparam integer MIMO_FILTERS = 4;
localparam integer MIMO_TAP_W = 16;
localparam integer MIMO_ACC_W = 24;
localparam integer MIMO_ACC_FRAC = 8;
localparam integer MIMO_ERR_W = 16;
localparam integer MIMO_DD_W = 12;
localparam integer MIMO_READ_DELAY = 95;
localparam integer MIMO_D_UPD = MIMO_READ_DELAY + 8;
localparam integer MIMO_DEPTH = 128;
localparam integer MIMO_DD_DEADLINE = 81;
localparam integer MIMO_CHECK_DELAY = 14;
localparam integer MIMO_COPY_SYMS = 16;
localparam integer MIMO_TAP_BUS_W = 2 * MIMO_TAP_W * MIMO_NTAPS * MIMO_FILTERS;
