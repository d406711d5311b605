// bulk CD and timing sizes; include after ldb_params.vh

localparam integer LOG2_L = $clog2(LANES);
localparam integer LOG2_N = LOG2_L + 2;
localparam integer BANK_SIZE = 2 * LANES + 1;

localparam integer GEN_G = (LANES <= 64) ? 4 : LANES / 16;
localparam integer LOG2_G = $clog2(GEN_G);
localparam integer GEN_M = 2 * LANES / GEN_G + 1;
localparam integer STEP_W = 6;
localparam integer FR = 24 + 2 * LOG2_N;

localparam integer COEF_W = 12;
localparam integer COEF_ONE = 1024;
localparam integer DISP_CONST = 1015068;

localparam integer BULK_MAX = 7500 * LANES / 256;
