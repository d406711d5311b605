// performance monitor widths; include inside a module after LANES is declared where sums are used

localparam integer PMON_ERR_W = 12;
localparam integer PMON_LEVEL_POWER_W = 7;
localparam integer PMON_ERROR_POWER_W = 23;
localparam integer PMON_LOG2_MAX = 24;
localparam integer PMON_SCALE_BITS = 8;
localparam integer PMON_SUM_W = 32;
localparam integer PMON_RATIO_W = 16;
