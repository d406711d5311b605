`default_nettype none

module ldb_mimo_update (
    clk,
    rst_n,
    mup_tap_rst_n,
    commit_now,
    sh_format,
    cfg_eff_mimo_mode,
    mup_out_mode,
    cfg_mimo_ctrl_mu_shift,
    cfg_mimo_ctrl_init_spike,
    mimo_init,
    cfg_mimo_cma_r2,
    cfg_mimo_sing,
    cfg_mimo_centre_thresh,
    cfg_mimo_centre_en,
    cfg_mimo_tap_sel_filter,
    cfg_mimo_tap_sel_tap,
    mup_wr_filter,
    mup_wr_tap,
    cfg_mimo_tap_data,
    mimo_tap_wr,
    st_mimo_tap,
    mup_in_valid,
    mup_row_valid,
    mup_check_valid,
    mup_grad_valid,
    mup_tap_mask,
    mup_x_sym,
    mup_y_sym,
    mup_win_x,
    mup_win_y,
    mup_out_valid,
    mup_out_token,
    mup_dd_err_x,
    mup_dd_err_y,
    mup_dd_valid,
    mup_taps,
    inc_cma_restart,
    inc_mimo_drop,
    inc_mimo_repeat
);

  parameter integer LANES = 256;
  parameter integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;

  `include "ldb_params.vh"
  `include "ldb_mimo_params.vh"

  localparam integer WIN_SAMPLES = 2 * UPD + 13;
  localparam integer WIN_W = 2 * SMP_W * WIN_SAMPLES;
  localparam integer UPD_SYM_W = 2 * SYM_W * UPD;
  localparam integer ERR_BUS_W = 2 * MIMO_ERR_W * UPD;
  localparam integer DD_BUS_W = 2 * MIMO_DD_W * UPD;
  localparam integer ROW_W = 2 * WIN_W + 2 * ERR_BUS_W + 1;
  localparam integer ERR_STAGES = 6;
  localparam integer ADDR_W = $clog2(MIMO_DEPTH);
  localparam integer GRAD_STAGES = 7;
  localparam integer MODE_STAGES = GRAD_STAGES + 1;
  localparam integer SKIP_W = 7;
  localparam integer SKIP_RESET_N = MIMO_D_UPD + 1;
  localparam integer SKIP_INIT_N = MIMO_D_UPD;
  localparam integer READ_OFFSET_N = MIMO_DEPTH - MIMO_READ_DELAY;
  localparam integer GRAD_COPIES = (MIMO_FILTERS * MIMO_NTAPS + 31) / 32;
  localparam [SKIP_W-1:0] SKIP_RESET = SKIP_RESET_N[SKIP_W-1:0];
  localparam [SKIP_W-1:0] SKIP_INIT = SKIP_INIT_N[SKIP_W-1:0];
  localparam [ADDR_W-1:0] READ_OFFSET = READ_OFFSET_N[ADDR_W-1:0];
  localparam integer R2_W = 20;
  localparam integer SPIKE = 1 << (MIMO_TAP_W - 3 + MIMO_ACC_FRAC);
  localparam signed [MIMO_ACC_W:0] ACC_MAX = (1 << (MIMO_ACC_W - 1)) - 1;
  localparam signed [MIMO_ACC_W:0] ACC_MIN = -ACC_MAX;

  input wire clk;
  input wire rst_n;
  input wire [2*MIMO_FILTERS-1:0] mup_tap_rst_n;
  input wire commit_now;
  input wire [1:0] sh_format;
  input wire [1:0] cfg_eff_mimo_mode;
  input wire [1:0] mup_out_mode;
  input wire [3:0] cfg_mimo_ctrl_mu_shift;
  input wire cfg_mimo_ctrl_init_spike;
  input wire mimo_init;
  input wire [R2_W-1:0] cfg_mimo_cma_r2;
  input wire [15:0] cfg_mimo_sing;
  input wire [7:0] cfg_mimo_centre_thresh;
  input wire cfg_mimo_centre_en;
  input wire [1:0] cfg_mimo_tap_sel_filter;
  input wire [3:0] cfg_mimo_tap_sel_tap;
  input wire [1:0] mup_wr_filter;
  input wire [3:0] mup_wr_tap;
  input wire [31:0] cfg_mimo_tap_data;
  input wire mimo_tap_wr;
  output reg [31:0] st_mimo_tap;
  input wire mup_in_valid;
  input wire mup_row_valid;
  input wire mup_check_valid;
  input wire [GRAD_COPIES-1:0] mup_grad_valid;
  input wire [MIMO_NTAPS-1:0] mup_tap_mask;
  input wire [UPD_SYM_W-1:0] mup_x_sym;
  input wire [UPD_SYM_W-1:0] mup_y_sym;
  input wire [WIN_W-1:0] mup_win_x;
  input wire [WIN_W-1:0] mup_win_y;
  input wire mup_out_valid;
  input wire mup_out_token;
  input wire [DD_BUS_W-1:0] mup_dd_err_x;
  input wire [DD_BUS_W-1:0] mup_dd_err_y;
  input wire mup_dd_valid;
  output wire [MIMO_TAP_BUS_W-1:0] mup_taps;
  output reg inc_cma_restart;
  output reg inc_mimo_drop;
  output reg inc_mimo_repeat;

  // format of the output words, loaded with the token
  // commit_now picks in the last level, so it meets one gate from the port. The keep stops
  // synthesis from merging the token select back into the commit.
  reg [1:0] mup_format;
  (* keep *) wire [1:0] mup_format_token = (mup_out_valid && mup_out_token) ? sh_format : mup_format;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mup_format <= FMT_QPSK;
    else mup_format <= commit_now ? sh_format : mup_format_token;
  end

  // cma or radius-directed error, with the window and the kind alongside
  reg [ERR_STAGES:1] mup_cma_valid;
  reg [ERR_STAGES:2] mup_ring_pipe;
  reg [WIN_W-1:0] mup_x_win_pipe[1:ERR_STAGES];
  reg [WIN_W-1:0] mup_y_win_pipe[1:ERR_STAGES];
  wire [ERR_BUS_W-1:0] mup_x_cma;
  wire [ERR_BUS_W-1:0] mup_y_cma;
  wire mup_ring = (mup_out_mode == MIMO_MODE_RDE);
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mup_cma_valid <= {ERR_STAGES{1'b0}};
    else mup_cma_valid <= {mup_cma_valid[ERR_STAGES-1:1], mup_out_valid};
  end

  always @(posedge clk) begin
    mup_x_win_pipe[1] <= mup_win_x;
    mup_y_win_pipe[1] <= mup_win_y;
    mup_ring_pipe[2]  <= mup_ring;
    for (stage = 2; stage <= ERR_STAGES; stage = stage + 1) begin
      mup_x_win_pipe[stage] <= mup_x_win_pipe[stage-1];
      mup_y_win_pipe[stage] <= mup_y_win_pipe[stage-1];
    end
    for (stage = 3; stage <= ERR_STAGES; stage = stage + 1)
    mup_ring_pipe[stage] <= mup_ring_pipe[stage-1];
  end

  ldb_mimo_err #(
      .LANES(LANES),
      .UPD  (UPD)
  ) u_err_x (
      .clk   (clk),
      .sym   (mup_x_sym),
      .r2    (cfg_mimo_cma_r2),
      .ring  (mup_ring),
      .format(mup_format),
      .err   (mup_x_cma)
  );

  ldb_mimo_err #(
      .LANES(LANES),
      .UPD  (UPD)
  ) u_err_y (
      .clk   (clk),
      .sym   (mup_y_sym),
      .r2    (cfg_mimo_cma_r2),
      .ring  (mup_ring),
      .format(mup_format),
      .err   (mup_y_cma)
  );

  // delay line and error queue, both at address word mod depth
  reg [ADDR_W-1:0] mup_row_addr;
  reg [ADDR_W-1:0] mup_dd_addr;
  (* keep *) reg [ADDR_W-1:0] mup_read_addr;
  wire [ADDR_W-1:0] mup_read_next = mup_read_addr + {{(ADDR_W - 1) {1'b0}}, mup_in_valid};
  wire [ROW_W-1:0] mup_row_read;
  wire [DD_BUS_W*2-1:0] mup_dd_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mup_row_addr  <= {ADDR_W{1'b0}};
      mup_dd_addr   <= {ADDR_W{1'b0}};
      mup_read_addr <= READ_OFFSET;
    end else begin
      if (mup_cma_valid[ERR_STAGES]) mup_row_addr <= mup_row_addr + 1'b1;
      if (mup_dd_valid) mup_dd_addr <= mup_dd_addr + 1'b1;
      mup_read_addr <= mup_read_next;
    end
  end

  // read address copies, one for each memory
  // Each copy is loaded from the next value of the counter, so it holds the same address in the
  // same clock. The counter alone drove every macro of both memories and missed the clock
  // through its own increment at 256 lanes.
  wire [2*ADDR_W-1:0] mup_read_copies;

  ldb_fanout #(
      .WIDTH      (ADDR_W),
      .LEAVES     (2),
      .DEPTH      (1),
      .RESET_VALUE(READ_OFFSET)
  ) u_read_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (mup_read_next),
      .dout (mup_read_copies)
  );

  ldb_ram_1r1w #(
      .DEPTH(MIMO_DEPTH),
      .WIDTH(ROW_W)
  ) u_delay_line (
      .clk(clk),
      .we(mup_cma_valid[ERR_STAGES]),
      .waddr(mup_row_addr),
      .wdata({
        mup_ring_pipe[ERR_STAGES],
        mup_y_cma,
        mup_x_cma,
        mup_y_win_pipe[ERR_STAGES],
        mup_x_win_pipe[ERR_STAGES]
      }),
      .re(mup_in_valid),
      .raddr(mup_read_copies[0+:ADDR_W]),
      .rdata(mup_row_read)
  );

  ldb_ram_1r1w #(
      .DEPTH(MIMO_DEPTH),
      .WIDTH(2 * DD_BUS_W)
  ) u_error_queue (
      .clk  (clk),
      .we   (mup_dd_valid),
      .waddr(mup_dd_addr),
      .wdata({mup_dd_err_y, mup_dd_err_x}),
      .re   (mup_in_valid),
      .raddr(mup_read_copies[ADDR_W+:ADDR_W]),
      .rdata(mup_dd_read)
  );

  // error of the mode
  genvar part;
  reg [1:0] mup_mode_pipe[1:MODE_STAGES];
  reg [MODE_STAGES:1] mup_kind_pipe;
  reg [3:0] mup_mu_pipe[1:GRAD_STAGES-1];
  wire mup_use_dd = (cfg_eff_mimo_mode == MIMO_MODE_DD);
  wire [ERR_BUS_W-1:0] mup_x_err_next;
  wire [ERR_BUS_W-1:0] mup_y_err_next;
  reg [2*WIN_W-1:0] mup_row;
  reg [ERR_BUS_W-1:0] mup_x_err;
  reg [ERR_BUS_W-1:0] mup_y_err;

  generate
    for (part = 0; part < 2 * UPD; part = part + 1) begin : g_err
      wire [ MIMO_DD_W-1:0] dd_x = mup_dd_read[MIMO_DD_W*part+:MIMO_DD_W];
      wire [ MIMO_DD_W-1:0] dd_y = mup_dd_read[DD_BUS_W+MIMO_DD_W*part+:MIMO_DD_W];
      wire [MIMO_ERR_W-1:0] cma_x = mup_row_read[2*WIN_W+MIMO_ERR_W*part+:MIMO_ERR_W];
      wire [MIMO_ERR_W-1:0] cma_y = mup_row_read[2*WIN_W+ERR_BUS_W+MIMO_ERR_W*part+:MIMO_ERR_W];

      assign mup_x_err_next[MIMO_ERR_W*part+:MIMO_ERR_W] =
          mup_use_dd ? {{(MIMO_ERR_W - MIMO_DD_W) {dd_x[MIMO_DD_W-1]}}, dd_x} : cma_x;
      assign mup_y_err_next[MIMO_ERR_W*part+:MIMO_ERR_W] =
          mup_use_dd ? {{(MIMO_ERR_W - MIMO_DD_W) {dd_y[MIMO_DD_W-1]}}, dd_y} : cma_y;
    end
  endgenerate

  // The error is selected on its way into the row register, by the mode of the same valid
  // word, so the multipliers read it straight from a register. A select in front of them
  // missed the clock.
  always @(posedge clk) begin
    if (mup_row_valid) begin
      mup_row   <= mup_row_read[2*WIN_W-1:0];
      mup_x_err <= mup_x_err_next;
      mup_y_err <= mup_y_err_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= MODE_STAGES; stage = stage + 1)
      mup_mode_pipe[stage] <= MIMO_MODE_HOLD;
      for (stage = 1; stage < GRAD_STAGES; stage = stage + 1) mup_mu_pipe[stage] <= 4'd0;
      mup_kind_pipe <= {MODE_STAGES{1'b0}};
    end else if (mup_in_valid) begin
      mup_mode_pipe[1] <= cfg_eff_mimo_mode;
      mup_mu_pipe[1]   <= cfg_mimo_ctrl_mu_shift;
      mup_kind_pipe    <= {mup_kind_pipe[MODE_STAGES-1:1], mup_row_read[ROW_W-1]};
      for (stage = 2; stage <= MODE_STAGES; stage = stage + 1)
      mup_mode_pipe[stage] <= mup_mode_pipe[stage-1];
      for (stage = 2; stage < GRAD_STAGES; stage = stage + 1)
      mup_mu_pipe[stage] <= mup_mu_pipe[stage-1];
    end
  end

  // init request, tap checks and the words left before updates apply
  reg mup_init_req;
  reg [SKIP_W-1:0] mup_skip;
  wire chk_late, chk_early, chk_singular;
  wire [1:0] mup_apply_mode = mup_mode_pipe[MODE_STAGES];
  wire mup_apply_ring = mup_kind_pipe[MODE_STAGES];
  wire mup_init_now = mup_in_valid & mup_init_req;
  wire mup_free = mup_in_valid & ~mup_init_req & (mup_skip == {SKIP_W{1'b0}});
  wire mup_mode_adapts = ((mup_apply_mode == MIMO_MODE_CMA) && !mup_apply_ring) ||
      ((mup_apply_mode == MIMO_MODE_RDE) && mup_apply_ring) || (mup_apply_mode == MIMO_MODE_DD);
  wire mup_restart = mup_free & chk_singular & (mup_apply_mode == MIMO_MODE_CMA);
  wire mup_centre_on = mup_free & ~mup_restart & cfg_mimo_centre_en &
      ((mup_apply_mode == MIMO_MODE_CMA) || (mup_apply_mode == MIMO_MODE_RDE));
  wire mup_drop = mup_centre_on & chk_late;
  wire mup_repeat = mup_centre_on & chk_early;
  wire mup_apply = mup_free & mup_mode_adapts & ~mup_restart & ~mup_drop & ~mup_repeat;
  wire mup_discard = mup_init_now | mup_restart | mup_drop | mup_repeat;

  // event pulses leave from flops because they cross to the register block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_cma_restart <= 1'b0;
      inc_mimo_drop   <= 1'b0;
      inc_mimo_repeat <= 1'b0;
    end else begin
      inc_cma_restart <= mup_restart;
      inc_mimo_drop   <= mup_drop;
      inc_mimo_repeat <= mup_repeat;
    end
  end

  ldb_mimo_check #(
      .LANES(LANES)
  ) u_check (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .advance               (mup_check_valid),
      .taps                  (mup_taps),
      .cfg_mimo_sing         (cfg_mimo_sing),
      .cfg_mimo_centre_thresh(cfg_mimo_centre_thresh),
      .chk_late              (chk_late),
      .chk_early             (chk_early),
      .chk_singular          (chk_singular)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mup_init_req <= 1'b0;
      mup_skip <= SKIP_RESET;
    end else begin
      if (mimo_init) mup_init_req <= 1'b1;
      else if (mup_init_now) mup_init_req <= 1'b0;

      if (mup_discard) mup_skip <= SKIP_INIT;
      else if (mup_in_valid && mup_skip != {SKIP_W{1'b0}}) mup_skip <= mup_skip - 1'b1;
    end
  end

  // host tap selection, for the read-back in the clock of the select and for image writes with
  // the words of the unit
  wire [5:0] mup_sel_slot = 6'd15 * {4'd0, cfg_mimo_tap_sel_filter} + {2'd0, cfg_mimo_tap_sel_tap};
  wire mup_sel_ok = (cfg_mimo_tap_sel_tap != 4'd15);
  wire mup_wr_ok = (mup_wr_tap != 4'd15);

  // gradient and accumulators, one per complex tap
  genvar filter, tap, sym;
  wire [MIMO_FILTERS*MIMO_NTAPS*MIMO_ACC_W-1:0] mup_acc_re_bus;
  wire [MIMO_FILTERS*MIMO_NTAPS*MIMO_ACC_W-1:0] mup_acc_im_bus;

  generate
    for (filter = 0; filter < MIMO_FILTERS; filter = filter + 1) begin : g_filter
      localparam integer OUT_POL = filter / 2;
      localparam integer IN_POL = filter % 2;
      localparam [1:0] FILTER_SEL = filter;
      wire acc_rst_n = mup_tap_rst_n[filter];
      wire image_rst_n = mup_tap_rst_n[MIMO_FILTERS+filter];

      // host tap image of the filter
      reg [32*MIMO_NTAPS-1:0] image_taps;

      always @(posedge clk or negedge image_rst_n) begin
        if (!image_rst_n) image_taps <= {(32 * MIMO_NTAPS) {1'b0}};
        else if (mimo_tap_wr && mup_wr_ok && mup_wr_filter == FILTER_SEL)
          image_taps[32*mup_wr_tap+:32] <= cfg_mimo_tap_data;
      end

      for (tap = 0; tap < MIMO_NTAPS; tap = tap + 1) begin : g_tap
        localparam integer SLOT = filter * MIMO_NTAPS + tap;
        localparam integer ACC_RESET_N =
            (tap == MIMO_CENTRE && (filter == 0 || filter == 3)) ? SPIKE : 0;
        localparam [MIMO_ACC_W-1:0] ACC_RESET = ACC_RESET_N[MIMO_ACC_W-1:0];

        wire [2*SMP_W*UPD-1:0] smp;
        wire signed [MIMO_ACC_W-1:0] delta_re, delta_im;
        reg signed [MIMO_ACC_W-1:0] acc_re, acc_im;
        wire signed [MIMO_ACC_W:0] sum_re =
            {acc_re[MIMO_ACC_W-1], acc_re} + {delta_re[MIMO_ACC_W-1], delta_re};
        wire signed [MIMO_ACC_W:0] sum_im =
            {acc_im[MIMO_ACC_W-1], acc_im} + {delta_im[MIMO_ACC_W-1], delta_im};
        localparam integer MIRROR_SLOT =
            (filter < 2) ? SLOT : (3 - filter) * MIMO_NTAPS + MIMO_NTAPS - 1 - tap;
        localparam integer LATE_OK = (tap + 2 < MIMO_NTAPS) ? 1 : 0;
        localparam integer EARLY_OK = (tap >= 2) ? 1 : 0;
        localparam integer LATE_SLOT = (LATE_OK != 0) ? SLOT + 2 : SLOT;
        localparam integer EARLY_SLOT = (EARLY_OK != 0) ? SLOT - 2 : SLOT;

        wire signed [MIMO_ACC_W-1:0] mirror_re = mup_acc_re_bus[MIMO_ACC_W*MIRROR_SLOT+:MIMO_ACC_W];
        wire signed [MIMO_ACC_W-1:0] mirror_im = mup_acc_im_bus[MIMO_ACC_W*MIRROR_SLOT+:MIMO_ACC_W];
        wire signed [MIMO_ACC_W-1:0] restart_re = (filter == 2) ? -mirror_re : mirror_re;
        wire signed [MIMO_ACC_W-1:0] restart_im = (filter == 2) ? mirror_im : -mirror_im;
        wire [MIMO_ACC_W-1:0] late_re =
            (LATE_OK != 0) ? mup_acc_re_bus[MIMO_ACC_W*LATE_SLOT+:MIMO_ACC_W] : {MIMO_ACC_W{1'b0}};
        wire [MIMO_ACC_W-1:0] late_im =
            (LATE_OK != 0) ? mup_acc_im_bus[MIMO_ACC_W*LATE_SLOT+:MIMO_ACC_W] : {MIMO_ACC_W{1'b0}};
        wire [MIMO_ACC_W-1:0] early_re =
            (EARLY_OK != 0) ? mup_acc_re_bus[MIMO_ACC_W*EARLY_SLOT+:MIMO_ACC_W] : {MIMO_ACC_W{1'b0}};
        wire [MIMO_ACC_W-1:0] early_im =
            (EARLY_OK != 0) ? mup_acc_im_bus[MIMO_ACC_W*EARLY_SLOT+:MIMO_ACC_W] : {MIMO_ACC_W{1'b0}};
        wire [31:0] image = image_taps[32*tap+:32];
        wire [MIMO_TAP_W-1:0] image_re = image[15:0];
        wire [MIMO_TAP_W-1:0] image_im = image[31:16];

        for (sym = 0; sym < UPD; sym = sym + 1) begin : g_smp
          localparam integer INDEX = 2 * sym + 2 * MIMO_CENTRE - tap;
          localparam integer BASE = IN_POL * WIN_W + 2 * SMP_W * INDEX;
          assign smp[2*SMP_W*sym+:2*SMP_W] = mup_row[BASE+:2*SMP_W];
        end

        ldb_mimo_grad #(
            .UPD(UPD)
        ) u_grad (
            .clk     (clk),
            .advance (mup_grad_valid[SLOT/32]),
            .err     ((OUT_POL == 0) ? mup_x_err : mup_y_err),
            .smp     (smp),
            .mu_half (mup_mu_pipe[GRAD_STAGES-2]),
            .mu_shift(mup_mu_pipe[GRAD_STAGES-1]),
            .delta_re(delta_re),
            .delta_im(delta_im)
        );

        always @(posedge clk or negedge acc_rst_n) begin
          if (!acc_rst_n) begin
            acc_re <= ACC_RESET;
            acc_im <= {MIMO_ACC_W{1'b0}};
          end else if (mup_init_now) begin
            if (cfg_mimo_ctrl_init_spike) begin
              acc_re <= ACC_RESET;
              acc_im <= {MIMO_ACC_W{1'b0}};
            end else begin
              acc_re <= {image_re, {MIMO_ACC_FRAC{1'b0}}};
              acc_im <= {image_im, {MIMO_ACC_FRAC{1'b0}}};
            end
          end else if (mup_restart) begin
            if (filter >= 2) begin
              acc_re <= restart_re;
              acc_im <= restart_im;
            end
          end else if (mup_drop) begin
            acc_re <= late_re;
            acc_im <= late_im;
          end else if (mup_repeat) begin
            acc_re <= early_re;
            acc_im <= early_im;
          end else if (mup_apply) begin
            acc_re <= mup_tap_mask[tap] ? limit(sum_re) : {MIMO_ACC_W{1'b0}};
            acc_im <= mup_tap_mask[tap] ? limit(sum_im) : {MIMO_ACC_W{1'b0}};
          end
        end

        assign mup_acc_re_bus[MIMO_ACC_W*SLOT+:MIMO_ACC_W] = acc_re;
        assign mup_acc_im_bus[MIMO_ACC_W*SLOT+:MIMO_ACC_W] = acc_im;

        assign mup_taps[2*MIMO_TAP_W*SLOT+:2*MIMO_TAP_W] = {
          acc_im[MIMO_ACC_W-1-:MIMO_TAP_W], acc_re[MIMO_ACC_W-1-:MIMO_TAP_W]
        };
      end
    end
  endgenerate

  // read-back of the selected tap
  wire [64*32-1:0] mup_taps_padded = {{(64 * 32 - MIMO_TAP_BUS_W) {1'b0}}, mup_taps};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_mimo_tap <= 32'd0;
    else if (mup_sel_ok) st_mimo_tap <= mup_taps_padded[32*mup_sel_slot+:32];
    else st_mimo_tap <= 32'd0;
  end

  function [MIMO_ACC_W-1:0] limit;
    input signed [MIMO_ACC_W:0] value;
    begin
      if (value > ACC_MAX) limit = ACC_MAX[MIMO_ACC_W-1:0];
      else if (value < ACC_MIN) limit = ACC_MIN[MIMO_ACC_W-1:0];
      else limit = value[MIMO_ACC_W-1:0];
    end
  endfunction

endmodule

`default_nettype wire
