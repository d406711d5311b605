`default_nettype none

module ldb_pmon #(
    parameter integer LANES = 256
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    commit_now,
    input  wire [             1:0] sh_format,
    input  wire [             4:0] cfg_pmon_ctrl_log2_symbols,
    input  wire                    pmon_ctrl_wr,
    input  wire [            15:0] cfg_pmon_snr_min,
    input  wire [24*(LANES/2)-1:0] pmon_x_in,
    input  wire [24*(LANES/2)-1:0] pmon_y_in,
    input  wire                    pmon_valid_in,
    input  wire                    pmon_token_in,
    output reg  [            31:0] st_pmon_sig_x,
    output reg  [            31:0] st_pmon_err_x,
    output reg  [            31:0] st_pmon_sig_y,
    output reg  [            31:0] st_pmon_err_y,
    output reg                     pmon_snr_low
);

  `include "ldb_params.vh"
  `include "ldb_pmon_params.vh"

  localparam integer TREE_LEVELS = $clog2(SYMS);
  localparam integer SUM_STAGE = 4 + TREE_LEVELS;
  localparam integer COUNT_W = PMON_LOG2_MAX - TREE_LEVELS;
  localparam integer WORD_LEVEL_W = PMON_LEVEL_POWER_W + TREE_LEVELS;
  localparam integer WORD_ERROR_W = PMON_ERROR_POWER_W + TREE_LEVELS;
  localparam integer LEVEL_ACC_W = PMON_LEVEL_POWER_W + PMON_LOG2_MAX;
  localparam integer ERROR_ACC_W = PMON_ERROR_POWER_W + PMON_LOG2_MAX;
  localparam integer SIGNAL_W = LEVEL_ACC_W + 18;
  localparam integer PRODUCT_W = PMON_SUM_W + PMON_RATIO_W;
  localparam [4:0] LOG2_MIN = TREE_LEVELS[4:0];
  localparam [4:0] LOG2_MAX = PMON_LOG2_MAX[4:0];

  // Port stage. Every input but PMON_SNR_MIN is registered before any logic, so the monitor works
  // one clock behind its ports with the words, commits and window restarts in their order there.
  // PMON_SNR_MIN is taken as it arrives because it is registered before use already.
  reg [24*(LANES/2)-1:0] x_port;
  reg [24*(LANES/2)-1:0] y_port;
  reg valid_port;
  reg token_port;
  reg commit_port;
  reg ctrl_wr_port;
  reg [1:0] format_port;
  reg [4:0] log2_port;

  always @(posedge clk) begin
    x_port <= pmon_x_in;
    y_port <= pmon_y_in;
    format_port <= sh_format;
    log2_port <= cfg_pmon_ctrl_log2_symbols;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_port <= 1'b0;
      token_port <= 1'b0;
      commit_port <= 1'b0;
      ctrl_wr_port <= 1'b0;
    end else begin
      valid_port <= pmon_valid_in;
      token_port <= pmon_token_in;
      commit_port <= commit_now;
      ctrl_wr_port <= pmon_ctrl_wr;
    end
  end

  // active format, taken with the token
  reg  [1:0] format_active;
  wire [1:0] format_s0 = token_port ? format_port : format_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) format_active <= FMT_QPSK;
    else if (commit_port || (valid_port && token_port)) format_active <= format_port;
  end

  // window length of a window that starts now
  reg [4:0] log2_new;

  always @(*) begin
    if (log2_port < LOG2_MIN) log2_new = LOG2_MIN;
    else if (log2_port > LOG2_MAX) log2_new = LOG2_MAX;
    else log2_new = log2_port;
  end

  wire [COUNT_W-1:0] words_full = {COUNT_W{1'b1}} >> (LOG2_MAX - log2_new);

  // window position of the input word
  reg                window_open;
  reg                restart_pending;
  reg  [        4:0] window_log2;
  reg  [COUNT_W-1:0] words_left;

  wire               first_s0 = restart_pending || token_port || !window_open;
  wire [        4:0] log2_s0 = first_s0 ? log2_new : window_log2;
  wire [COUNT_W-1:0] left_s0 = first_s0 ? words_full : words_left;
  wire               last_s0 = (left_s0 == {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open     <= 1'b0;
      restart_pending <= 1'b0;
      window_log2     <= LOG2_MIN;
      words_left      <= {COUNT_W{1'b0}};
    end else begin
      // a word in the clock of a restart still belongs to the old window
      if (ctrl_wr_port || commit_port) restart_pending <= 1'b1;
      else if (valid_port) restart_pending <= 1'b0;

      if (valid_port) begin
        window_open <= !last_s0;
        window_log2 <= log2_s0;
        words_left  <= left_s0 - {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // word tags down to the window sums
  reg [  SUM_STAGE:1] valid_tag;
  reg [SUM_STAGE-1:1] first_tag;
  reg [  SUM_STAGE:1] last_tag;
  reg [2*SUM_STAGE:1] format_tag;
  reg [5*SUM_STAGE:1] log2_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_tag  <= {SUM_STAGE{1'b0}};
      first_tag  <= {(SUM_STAGE - 1) {1'b0}};
      last_tag   <= {SUM_STAGE{1'b0}};
      format_tag <= {(2 * SUM_STAGE) {1'b0}};
      log2_tag   <= {(5 * SUM_STAGE) {1'b0}};
    end else begin
      valid_tag  <= {valid_tag[SUM_STAGE-1:1], valid_port};
      first_tag  <= {first_tag[SUM_STAGE-2:1], first_s0};
      last_tag   <= {last_tag[SUM_STAGE-1:1], last_s0};
      format_tag <= {format_tag[2*SUM_STAGE-2:1], format_s0};
      log2_tag   <= {log2_tag[5*SUM_STAGE-5:1], log2_s0};
    end
  end

  wire       valid_sum = valid_tag[SUM_STAGE];
  wire       last_sum = last_tag[SUM_STAGE];
  wire [1:0] format_sum = format_tag[2*SUM_STAGE:2*SUM_STAGE-1];
  wire [4:0] log2_sum = log2_tag[5*SUM_STAGE:5*SUM_STAGE-4];

  // one copy of the window start per accumulator keeps its fan-out off the adders
  reg  [3:0] first_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_copy <= 4'd0;
    else first_copy <= {4{first_tag[SUM_STAGE-1]}};
  end

  // symbol powers of both polarizations
  wire [SYMS*PMON_LEVEL_POWER_W-1:0] level_power_x;
  wire [SYMS*PMON_LEVEL_POWER_W-1:0] level_power_y;
  wire [SYMS*PMON_ERROR_POWER_W-1:0] error_power_x;
  wire [SYMS*PMON_ERROR_POWER_W-1:0] error_power_y;

  genvar s;
  generate
    for (s = 0; s < SYMS; s = s + 1) begin : g_sym
      ldb_pmon_sym u_sym_x (
          .clk           (clk),
          .format_s0     (format_s0),
          .symbol_s0     (x_port[24*s+:24]),
          .level_power_s4(level_power_x[PMON_LEVEL_POWER_W*s+:PMON_LEVEL_POWER_W]),
          .error_power_s4(error_power_x[PMON_ERROR_POWER_W*s+:PMON_ERROR_POWER_W])
      );

      ldb_pmon_sym u_sym_y (
          .clk           (clk),
          .format_s0     (format_s0),
          .symbol_s0     (y_port[24*s+:24]),
          .level_power_s4(level_power_y[PMON_LEVEL_POWER_W*s+:PMON_LEVEL_POWER_W]),
          .error_power_s4(error_power_y[PMON_ERROR_POWER_W*s+:PMON_ERROR_POWER_W])
      );
    end
  endgenerate

  // word sums
  wire [WORD_LEVEL_W-1:0] word_level_x;
  wire [WORD_LEVEL_W-1:0] word_level_y;
  wire [WORD_ERROR_W-1:0] word_error_x;
  wire [WORD_ERROR_W-1:0] word_error_y;

  ldb_ing_tree #(
      .COUNT    (SYMS),
      .IN_W     (PMON_LEVEL_POWER_W),
      .IS_SIGNED(0)
  ) u_level_tree_x (
      .clk (clk),
      .din (level_power_x),
      .dout(word_level_x)
  );

  ldb_ing_tree #(
      .COUNT    (SYMS),
      .IN_W     (PMON_LEVEL_POWER_W),
      .IS_SIGNED(0)
  ) u_level_tree_y (
      .clk (clk),
      .din (level_power_y),
      .dout(word_level_y)
  );

  ldb_ing_tree #(
      .COUNT    (SYMS),
      .IN_W     (PMON_ERROR_POWER_W),
      .IS_SIGNED(0)
  ) u_error_tree_x (
      .clk (clk),
      .din (error_power_x),
      .dout(word_error_x)
  );

  ldb_ing_tree #(
      .COUNT    (SYMS),
      .IN_W     (PMON_ERROR_POWER_W),
      .IS_SIGNED(0)
  ) u_error_tree_y (
      .clk (clk),
      .din (error_power_y),
      .dout(word_error_y)
  );

  // window sums
  reg [LEVEL_ACC_W-1:0] level_sum_x;
  reg [LEVEL_ACC_W-1:0] level_sum_y;
  reg [ERROR_ACC_W-1:0] error_sum_x;
  reg [ERROR_ACC_W-1:0] error_sum_y;
  reg                   window_done;
  reg [            1:0] done_format;
  reg [            4:0] done_log2;

  always @(posedge clk) begin
    if (valid_sum) begin
      level_sum_x <= (first_copy[0] ? {LEVEL_ACC_W{1'b0}} : level_sum_x) +
          {{(LEVEL_ACC_W - WORD_LEVEL_W) {1'b0}}, word_level_x};
      level_sum_y <= (first_copy[1] ? {LEVEL_ACC_W{1'b0}} : level_sum_y) +
          {{(LEVEL_ACC_W - WORD_LEVEL_W) {1'b0}}, word_level_y};
      error_sum_x <= (first_copy[2] ? {ERROR_ACC_W{1'b0}} : error_sum_x) +
          {{(ERROR_ACC_W - WORD_ERROR_W) {1'b0}}, word_error_x};
      error_sum_y <= (first_copy[3] ? {ERROR_ACC_W{1'b0}} : error_sum_y) +
          {{(ERROR_ACC_W - WORD_ERROR_W) {1'b0}}, word_error_y};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done <= 1'b0;
      done_format <= FMT_QPSK;
      done_log2   <= LOG2_MIN;
    end else begin
      window_done <= valid_sum && last_sum;
      done_format <= format_sum;
      done_log2   <= log2_sum;
    end
  end

  // scale to the mean with 8 fraction bits
  reg [SIGNAL_W-1:0] signal_x;
  reg [SIGNAL_W-1:0] signal_y;

  always @(*) begin
    case (done_format)
      FMT_16QAM: begin
        signal_x = {{2{1'b0}}, level_sum_x, 16'd0};
        signal_y = {{2{1'b0}}, level_sum_y, 16'd0};
      end
      FMT_64QAM: begin
        signal_x = {{4{1'b0}}, level_sum_x, 14'd0};
        signal_y = {{4{1'b0}}, level_sum_y, 14'd0};
      end
      default: begin
        signal_x = {level_sum_x, 18'd0};
        signal_y = {level_sum_y, 18'd0};
      end
    endcase
  end

  // every mean fits 32 bits, so the bits above are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIGNAL_W+PMON_SCALE_BITS-1:0] signal_x_mean = {signal_x, 8'd0} >> done_log2;
  wire [SIGNAL_W+PMON_SCALE_BITS-1:0] signal_y_mean = {signal_y, 8'd0} >> done_log2;
  wire [ERROR_ACC_W+PMON_SCALE_BITS-1:0] error_x_mean = {error_sum_x, 8'd0} >> done_log2;
  wire [ERROR_ACC_W+PMON_SCALE_BITS-1:0] error_y_mean = {error_sum_y, 8'd0} >> done_log2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg sums_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_pmon_sig_x <= 32'd0;
      st_pmon_err_x <= 32'd0;
      st_pmon_sig_y <= 32'd0;
      st_pmon_err_y <= 32'd0;
      sums_loaded   <= 1'b0;
    end else begin
      sums_loaded <= window_done;
      if (window_done) begin
        st_pmon_sig_x <= signal_x_mean[PMON_SUM_W-1:0];
        st_pmon_err_x <= error_x_mean[PMON_SUM_W-1:0];
        st_pmon_sig_y <= signal_y_mean[PMON_SUM_W-1:0];
        st_pmon_err_y <= error_y_mean[PMON_SUM_W-1:0];
      end
    end
  end

  // RATIO is registered in the clock the sums load, to keep the port off the multipliers
  reg [PMON_RATIO_W-1:0] ratio_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ratio_held <= {PMON_RATIO_W{1'b0}};
    else ratio_held <= cfg_pmon_snr_min;
  end

  // error sums times RATIO, in 16-bit halves
  reg [PMON_SUM_W-1:0] error_x_low;
  reg [PMON_SUM_W-1:0] error_x_high;
  reg [PMON_SUM_W-1:0] error_y_low;
  reg [PMON_SUM_W-1:0] error_y_high;
  reg [PMON_SUM_W-1:0] signal_x_s1;
  reg [PMON_SUM_W-1:0] signal_y_s1;
  reg                  compare_s1;

  always @(posedge clk) begin
    error_x_low  <= st_pmon_err_x[15:0] * ratio_held;
    error_x_high <= st_pmon_err_x[31:16] * ratio_held;
    error_y_low  <= st_pmon_err_y[15:0] * ratio_held;
    error_y_high <= st_pmon_err_y[31:16] * ratio_held;
    signal_x_s1  <= st_pmon_sig_x;
    signal_y_s1  <= st_pmon_sig_y;
  end

  reg [PRODUCT_W-1:0] error_x_ratio;
  reg [PRODUCT_W-1:0] error_y_ratio;
  reg [PMON_SUM_W-1:0] signal_x_s2;
  reg [PMON_SUM_W-1:0] signal_y_s2;
  reg compare_s2;

  always @(posedge clk) begin
    error_x_ratio <= {error_x_high, 16'd0} + {16'd0, error_x_low};
    error_y_ratio <= {error_y_high, 16'd0} + {16'd0, error_y_low};
    signal_x_s2   <= signal_x_s1;
    signal_y_s2   <= signal_y_s1;
  end

  // compare at each window end
  wire [PRODUCT_W-1:0] signal_x_scaled = {8'd0, signal_x_s2, 8'd0};
  wire [PRODUCT_W-1:0] signal_y_scaled = {8'd0, signal_y_s2, 8'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_s1   <= 1'b0;
      compare_s2   <= 1'b0;
      pmon_snr_low <= 1'b0;
    end else begin
      compare_s1 <= sums_loaded;
      compare_s2 <= compare_s1;
      if (compare_s2)
        pmon_snr_low <= (signal_x_scaled < error_x_ratio) || (signal_y_scaled < error_y_ratio);
    end
  end

endmodule

`default_nettype wire
