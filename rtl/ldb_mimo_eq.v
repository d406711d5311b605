`default_nettype none

module ldb_mimo_eq (
    clk,
    rst_n,
    commit_now,
    sh_mimo_taps,
    sh_format,
    cfg_eff_mimo_mode,
    cfg_mimo_ctrl_mu_shift,
    cfg_mimo_ctrl_init_spike,
    mimo_init,
    cfg_mimo_cma_r2,
    cfg_mimo_sing,
    cfg_mimo_centre_thresh,
    cfg_mimo_centre_en,
    cfg_mimo_tap_sel_filter,
    cfg_mimo_tap_sel_tap,
    cfg_mimo_tap_data,
    mimo_tap_wr,
    st_mimo_tap,
    mimo_x_in,
    mimo_y_in,
    mimo_valid_in,
    mimo_token_in,
    mimo_x_out,
    mimo_y_out,
    mimo_valid_out,
    mimo_token_out,
    mup_dd_err_x,
    mup_dd_err_y,
    mup_dd_valid,
    inc_cma_restart,
    inc_mimo_drop,
    inc_mimo_repeat
);

  parameter integer LANES = 256;
  parameter integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;

  `include "ldb_params.vh"
  `include "ldb_mimo_params.vh"

  localparam integer UPD_WIN_W = 2 * SMP_W * (2 * UPD + 13);
  localparam integer UPD_SYM_W = 2 * SYM_W * UPD;
  localparam integer DD_BUS_W = 2 * MIMO_DD_W * UPD;

  // Reset groups, each cleared by its own leaf of the reset tree. The accumulators and the host
  // image hold over 4,000 reset registers, so each filter has one leaf for its accumulators and
  // one for its image.
  localparam integer RST_FILTER = 0;
  localparam integer RST_UPDATE = 1;
  localparam integer RST_TAPS = 2;
  localparam integer RST_COPIES = RST_TAPS + 2 * MIMO_FILTERS;

  input wire clk;
  input wire [RST_COPIES-1:0] rst_n;
  input wire commit_now;
  input wire [3:0] sh_mimo_taps;
  input wire [1:0] sh_format;
  input wire [1:0] cfg_eff_mimo_mode;
  input wire [3:0] cfg_mimo_ctrl_mu_shift;
  input wire cfg_mimo_ctrl_init_spike;
  input wire mimo_init;
  input wire [19:0] cfg_mimo_cma_r2;
  input wire [15:0] cfg_mimo_sing;
  input wire [7:0] cfg_mimo_centre_thresh;
  input wire cfg_mimo_centre_en;
  input wire [1:0] cfg_mimo_tap_sel_filter;
  input wire [3:0] cfg_mimo_tap_sel_tap;
  input wire [31:0] cfg_mimo_tap_data;
  input wire mimo_tap_wr;
  output wire [31:0] st_mimo_tap;
  input wire [SMP_BUS_W-1:0] mimo_x_in;
  input wire [SMP_BUS_W-1:0] mimo_y_in;
  input wire mimo_valid_in;
  input wire mimo_token_in;
  output wire [SYM_BUS_W-1:0] mimo_x_out;
  output wire [SYM_BUS_W-1:0] mimo_y_out;
  output wire mimo_valid_out;
  output wire mimo_token_out;
  input wire [DD_BUS_W-1:0] mup_dd_err_x;
  input wire [DD_BUS_W-1:0] mup_dd_err_y;
  input wire mup_dd_valid;
  output wire inc_cma_restart;
  output wire inc_mimo_drop;
  output wire inc_mimo_repeat;

  // Port stage. The input valid is registered as six copies, one for the window former, one for
  // the update control, the row registers and the tap checks, and one per 32 gradient slices, so
  // the word that moves every pipeline of the unit reaches it from a register of few loads.
  localparam integer VALID_FILTER = 0;
  localparam integer VALID_UPDATE = 1;
  localparam integer VALID_ROW = 2;
  localparam integer VALID_CHECK = 3;
  localparam integer VALID_GRAD = 4;
  localparam integer GRAD_COPIES = (MIMO_FILTERS * MIMO_NTAPS + 31) / 32;
  localparam integer VALID_COPIES = VALID_GRAD + GRAD_COPIES;

  wire port_rst_n = rst_n[RST_UPDATE];
  wire [VALID_COPIES-1:0] valid_port;
  reg token_port;
  reg [SMP_BUS_W-1:0] x_port;
  reg [SMP_BUS_W-1:0] y_port;
  reg dd_valid_port;
  reg [DD_BUS_W-1:0] dd_err_x_port;
  reg [DD_BUS_W-1:0] dd_err_y_port;

  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(VALID_COPIES),
      .DEPTH (1)
  ) u_valid_port (
      .clk  (clk),
      .rst_n(port_rst_n),
      .din  (mimo_valid_in),
      .dout (valid_port)
  );

  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      token_port <= 1'b0;
      dd_valid_port <= 1'b0;
    end else begin
      token_port <= mimo_token_in;
      dd_valid_port <= mup_dd_valid;
    end
  end

  always @(posedge clk) begin
    x_port <= mimo_x_in;
    y_port <= mimo_y_in;
    dd_err_x_port <= mup_dd_err_x;
    dd_err_y_port <= mup_dd_err_y;
  end

  // The settings that act on input words, the host writes and commit_now wait in the port stage
  // as well, so their order against the words is kept. FORMAT, CMA_R2 and the mode of the error
  // act on the output words and the tap select of the read-back on APB reads, so these are taken
  // as they arrive.
  reg commit_port;
  reg [3:0] taps_port;
  reg [1:0] mode_port;
  reg [3:0] mu_shift_port;
  reg init_spike_port;
  reg init_port;
  reg [15:0] sing_port;
  reg [7:0] centre_thresh_port;
  reg centre_en_port;
  reg [1:0] wr_filter_port;
  reg [3:0] wr_tap_port;
  reg [31:0] tap_data_port;
  reg tap_wr_port;

  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      commit_port <= 1'b0;
      init_port <= 1'b0;
      tap_wr_port <= 1'b0;
    end else begin
      commit_port <= commit_now;
      init_port <= mimo_init;
      tap_wr_port <= mimo_tap_wr;
    end
  end

  always @(posedge clk) begin
    taps_port <= sh_mimo_taps;
    mode_port <= cfg_eff_mimo_mode;
    mu_shift_port <= cfg_mimo_ctrl_mu_shift;
    init_spike_port <= cfg_mimo_ctrl_init_spike;
    sing_port <= cfg_mimo_sing;
    centre_thresh_port <= cfg_mimo_centre_thresh;
    centre_en_port <= cfg_mimo_centre_en;
    wr_filter_port <= cfg_mimo_tap_sel_filter;
    wr_tap_port <= cfg_mimo_tap_sel_tap;
    tap_data_port <= cfg_mimo_tap_data;
  end

  wire [MIMO_TAP_BUS_W-1:0] mimo_taps;
  wire [MIMO_NTAPS-1:0] mimo_tap_mask;
  wire [UPD_WIN_W-1:0] mimo_win_x;
  wire [UPD_WIN_W-1:0] mimo_win_y;

  ldb_mimo_filter #(
      .LANES(LANES),
      .UPD  (UPD)
  ) u_filter (
      .clk           (clk),
      .rst_n         (rst_n[RST_FILTER]),
      .commit_now    (commit_port),
      .sh_mimo_taps  (taps_port),
      .mimo_x_in     (x_port),
      .mimo_y_in     (y_port),
      .mimo_valid_in (valid_port[VALID_FILTER]),
      .mimo_token_in (token_port),
      .mimo_taps     (mimo_taps),
      .mimo_tap_mask (mimo_tap_mask),
      .mimo_x_out    (mimo_x_out),
      .mimo_y_out    (mimo_y_out),
      .mimo_valid_out(mimo_valid_out),
      .mimo_token_out(mimo_token_out),
      .mimo_win_x    (mimo_win_x),
      .mimo_win_y    (mimo_win_y)
  );

  ldb_mimo_update #(
      .LANES(LANES),
      .UPD  (UPD)
  ) u_update (
      .clk                     (clk),
      .rst_n                   (rst_n[RST_UPDATE]),
      .mup_tap_rst_n           (rst_n[RST_TAPS+:2*MIMO_FILTERS]),
      .commit_now              (commit_now),
      .sh_format               (sh_format),
      .cfg_eff_mimo_mode       (mode_port),
      .mup_out_mode            (cfg_eff_mimo_mode),
      .cfg_mimo_ctrl_mu_shift  (mu_shift_port),
      .cfg_mimo_ctrl_init_spike(init_spike_port),
      .mimo_init               (init_port),
      .cfg_mimo_cma_r2         (cfg_mimo_cma_r2),
      .cfg_mimo_sing           (sing_port),
      .cfg_mimo_centre_thresh  (centre_thresh_port),
      .cfg_mimo_centre_en      (centre_en_port),
      .cfg_mimo_tap_sel_filter (cfg_mimo_tap_sel_filter),
      .cfg_mimo_tap_sel_tap    (cfg_mimo_tap_sel_tap),
      .mup_wr_filter           (wr_filter_port),
      .mup_wr_tap              (wr_tap_port),
      .cfg_mimo_tap_data       (tap_data_port),
      .mimo_tap_wr             (tap_wr_port),
      .st_mimo_tap             (st_mimo_tap),
      .mup_in_valid            (valid_port[VALID_UPDATE]),
      .mup_row_valid           (valid_port[VALID_ROW]),
      .mup_check_valid         (valid_port[VALID_CHECK]),
      .mup_grad_valid          (valid_port[VALID_GRAD+:GRAD_COPIES]),
      .mup_tap_mask            (mimo_tap_mask),
      .mup_x_sym               (mimo_x_out[0+:UPD_SYM_W]),
      .mup_y_sym               (mimo_y_out[0+:UPD_SYM_W]),
      .mup_win_x               (mimo_win_x),
      .mup_win_y               (mimo_win_y),
      .mup_out_valid           (mimo_valid_out),
      .mup_out_token           (mimo_token_out),
      .mup_dd_err_x            (dd_err_x_port),
      .mup_dd_err_y            (dd_err_y_port),
      .mup_dd_valid            (dd_valid_port),
      .mup_taps                (mimo_taps),
      .inc_cma_restart         (inc_cma_restart),
      .inc_mimo_drop           (inc_mimo_drop),
      .inc_mimo_repeat         (inc_mimo_repeat)
  );

endmodule

`default_nettype wire
