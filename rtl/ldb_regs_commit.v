`default_nettype none

module ldb_regs_commit #(
    parameter integer LANES = 256
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        commit_req,
    input  wire        commit_coming,
    input  wire [15:0] stall_clocks,
    input  wire        auto_mode,
    input  wire [15:0] scan_est,
    input  wire [15:0] sh_cd_disp,
    input  wire [ 5:0] sh_sec_bypass,
    input  wire [95:0] sh_sec_disp,
    input  wire [ 1:0] sh_format,
    input  wire        adc_valid,
    input  wire        pk_token_out,
    input  wire        cdc_done,
    input  wire        bank_req,
    input  wire        bin_valid_early,
    input  wire        bin_half_early,
    output reg         ing_token_in,
    output reg         commit_now,
    output wire        commit_done,
    output reg         format_done,
    output reg         bank_done,
    output reg         bank_swap,
    output reg         cdc_start,
    output wire [15:0] cdc_disp,
    output reg         busy,
    output reg         bank_busy,
    output wire        gen_wait,
    output reg         stall,
    output reg  [15:0] cd_active,
    output reg  [15:0] cd_secsum,
    output reg  [ 1:0] format_active,
    output reg         format_changing,
    output wire        bulk_sat
);

  // only SECTIONS and the bulk range are used from the size includes
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_params.vh"
  `include "ldb_cd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DISP_W = 16;
  localparam integer PAIR_W = DISP_W + 1;
  localparam integer SUM_W = DISP_W + 3;
  localparam integer DIFF_W = SUM_W + 1;

  localparam integer BULK_ABOVE_VALUE = BULK_MAX + 1;
  localparam integer BULK_NEG_VALUE = -BULK_MAX;
  localparam [DIFF_W-1:0] BULK_HIGH = BULK_MAX[DIFF_W-1:0];
  localparam [DIFF_W-1:0] BULK_ABOVE = BULK_ABOVE_VALUE[DIFF_W-1:0];
  localparam [DISP_W-1:0] BULK_POS = BULK_MAX[DISP_W-1:0];
  localparam [DISP_W-1:0] BULK_NEG = BULK_NEG_VALUE[DISP_W-1:0];

  // The correction of the timing unit follows cdc_disp seven clocks late, and cdc_disp settles in
  // clock 2, so commit_now must not come before clock 9. It is armed in clock 8 because it leaves a
  // register.
  localparam [3:0] ARM_CLOCK = 4'd8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETTLE = 3'd1;
  localparam [2:0] ST_GEN = 3'd2;
  localparam [2:0] ST_PLACE = 3'd3;
  localparam [2:0] ST_FLIGHT = 3'd4;
  localparam [2:0] ST_BANK_SETTLE = 3'd5;
  localparam [2:0] ST_BANK_GEN = 3'd6;
  localparam [2:0] ST_BANK_SWAP = 3'd7;

  reg  [       2:0] state;
  reg  [       2:0] state_next;
  reg  [       1:0] start_q;
  reg  [       1:0] bank_done_q;
  reg               valid_q;
  reg               bank_same_next;
  reg               settle_wait;
  reg  [DISP_W-1:0] commit_bulk;
  reg               word_odd;
  reg  [      15:0] idle_clocks;
  reg  [       3:0] commit_clock;
  reg               commit_over;

  reg  [PAIR_W-1:0] pair_sum        [         0:2];
  reg  [ SUM_W-1:0] section_sum;
  reg  [DISP_W-1:0] bulk_target;
  reg               bulk_target_over;
  reg  [DISP_W-1:0] bank_target;
  reg               bank_target_over;
  reg               bank_same;
  wire [DISP_W-1:0] section_sum_sat;
  wire [DISP_W-1:0] counted_disp    [0:SECTIONS-1];

  wire [ SUM_W-1:0] pair_wide       [         0:2];

  genvar section, pair;

  // section sum and bulk dispersion to commit
  generate
    for (section = 0; section < SECTIONS; section = section + 1) begin : g_counted
      assign counted_disp[section] = sh_sec_bypass[section] ? {DISP_W{1'b0}} :
          sh_sec_disp[DISP_W*section+:DISP_W];
    end

    for (pair = 0; pair < 3; pair = pair + 1) begin : g_pair
      assign pair_wide[pair] = {{(SUM_W - PAIR_W) {pair_sum[pair][PAIR_W-1]}}, pair_sum[pair]};
    end
  endgenerate

  always @(posedge clk) begin
    pair_sum[0] <= $signed(counted_disp[0]) + $signed(counted_disp[1]);
    pair_sum[1] <= $signed(counted_disp[2]) + $signed(counted_disp[3]);
    pair_sum[2] <= $signed(counted_disp[4]) + $signed(counted_disp[5]);
    section_sum <= pair_wide[0] + pair_wide[1] + pair_wide[2];
  end

  // bulk range tests, formed beside the difference so that saturation adds no clock
  wire [DIFF_W-1:0] scan_wide = {{(DIFF_W - DISP_W) {scan_est[DISP_W-1]}}, scan_est};
  wire [DIFF_W-1:0] sum_wide = {section_sum[SUM_W-1], section_sum};
  wire [DIFF_W-1:0] active_wide = {{(DIFF_W - DISP_W) {cd_secsum[DISP_W-1]}}, cd_secsum};

  wire [DISP_W-1:0] bulk_auto = scan_est - section_sum[DISP_W-1:0];
  wire [DIFF_W-1:0] bulk_auto_above = scan_wide - sum_wide - BULK_ABOVE;
  wire [DIFF_W-1:0] bulk_auto_below = scan_wide - sum_wide + BULK_HIGH;
  wire              auto_high = !bulk_auto_above[DIFF_W-1];
  wire              auto_low = bulk_auto_below[DIFF_W-1];

  // a bank update takes the active section sum, because the shadow may hold host edits
  wire [DISP_W-1:0] bank_auto = scan_est - cd_secsum;
  wire [DIFF_W-1:0] bank_auto_above = scan_wide - active_wide - BULK_ABOVE;
  wire [DIFF_W-1:0] bank_auto_below = scan_wide - active_wide + BULK_HIGH;
  wire              bank_high = !bank_auto_above[DIFF_W-1];
  wire              bank_low = bank_auto_below[DIFF_W-1];

  wire              manual_high = $signed(sh_cd_disp) > $signed(BULK_POS);
  wire              manual_low = $signed(sh_cd_disp) < $signed(BULK_NEG);

  always @(posedge clk) begin
    if (auto_mode) begin
      bulk_target      <= auto_high ? BULK_POS : auto_low ? BULK_NEG : bulk_auto;
      bulk_target_over <= auto_high || auto_low;
    end else begin
      bulk_target      <= manual_high ? BULK_POS : manual_low ? BULK_NEG : sh_cd_disp;
      bulk_target_over <= manual_high || manual_low;
    end
    bank_target      <= bank_high ? BULK_POS : bank_low ? BULK_NEG : bank_auto;
    bank_target_over <= bank_high || bank_low;
  end

  ldb_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(0),
      .OUT_W(DISP_W)
  ) u_secsum_sat (
      .din (section_sum),
      .dout(section_sum_sat)
  );

  // Input stall. adc_valid is the port valid, which the ingress sees one clock later, so its
  // register valid_q is the valid of the ingress input and the stall is counted on it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_odd    <= 1'b0;
      valid_q     <= 1'b0;
      idle_clocks <= 16'd0;
    end else begin
      word_odd <= word_odd ^ adc_valid;
      valid_q  <= adc_valid;
      if (valid_q) idle_clocks <= 16'd0;
      else if (idle_clocks != 16'hFFFF) idle_clocks <= idle_clocks + 16'd1;
    end
  end

  wire [15:0] idle_next = valid_q ? 16'd0 : (idle_clocks != 16'hFFFF) ? idle_clocks + 16'd1 :
      idle_clocks;
  wire stall_next = (idle_next >= stall_clocks);

  // Token and commit_now decisions, one level from adc_valid to their registers. Neither is
  // armed in the clock that ends the commit, because it would leave after the end.
  wire in_chain = (state == ST_PLACE) || (state == ST_FLIGHT);
  wire token_ready = (state == ST_PLACE) && !word_odd && !commit_done;
  wire now_ready = in_chain && stall_next && (commit_clock == ARM_CLOCK) && !commit_done;

  // The generator sees cdc_start one clock late, and cdc_done reaches this block one clock late,
  // so a done up to two clocks after a start belongs to the run being restarted.
  wire done_taken = cdc_done && !cdc_start && (start_q == 2'b00);

  // The request sample still shows the finished update in the two clocks after bank_done, because
  // the sequencer samples bank_done before it drops the request. An accepted COMMIT reaches the
  // state machine one clock after its decode, so no update starts in between.
  wire bank_request = bank_req && (bank_done_q == 2'b00) && !commit_coming;

  assign commit_done = commit_now || ((state == ST_FLIGHT) && pk_token_out);
  assign cdc_disp = commit_bulk;
  assign gen_wait = (state == ST_GEN) || (state == ST_BANK_GEN);
  assign bulk_sat = (commit_done || bank_done) && commit_over;

  // next state
  always @(*) begin
    state_next = state;
    case (state)
      ST_IDLE: begin
        if (commit_req) state_next = ST_SETTLE;
        else if (bank_request) state_next = ST_BANK_SETTLE;
      end
      ST_BANK_SETTLE: begin
        if (bank_same) state_next = ST_IDLE;
        else if (bank_target != cd_active) state_next = ST_BANK_GEN;
      end
      ST_BANK_GEN: begin
        if (done_taken) state_next = ST_BANK_SWAP;
      end
      ST_BANK_SWAP: begin
        if (bank_swap) state_next = ST_IDLE;
      end
      ST_SETTLE: begin
        if (!settle_wait) state_next = (bulk_target != cd_active) ? ST_GEN : ST_PLACE;
      end
      ST_GEN: begin
        if (!cdc_start && (bulk_target == commit_bulk) && done_taken) state_next = ST_PLACE;
      end
      ST_PLACE: begin
        if (ing_token_in) state_next = ST_FLIGHT;
      end
      default: ;
    endcase
    if (commit_done) state_next = ST_IDLE;
  end

  always @(*) begin
    bank_same_next = bank_same;
    if ((state == ST_IDLE) && !commit_req && bank_request) bank_same_next = 1'b0;
    else if ((state == ST_BANK_SETTLE) && !bank_same && (bank_target == cd_active))
      bank_same_next = 1'b1;
  end

  // The swap is decided a clock ahead from the early bin flags, so that it leaves a register with
  // the first bins of a block. In a stall no bins are in flight, and the swap is taken at once.
  wire swap_next = (state_next == ST_BANK_SWAP) &&
      ((bin_valid_early && !bin_half_early) || stall_next);
  wire same_next = (state_next == ST_BANK_SETTLE) && bank_same_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      busy            <= 1'b0;
      bank_busy       <= 1'b0;
      stall           <= 1'b0;
      ing_token_in    <= 1'b0;
      commit_now      <= 1'b0;
      format_done     <= 1'b0;
      settle_wait     <= 1'b0;
      bank_same       <= 1'b0;
      commit_bulk     <= {DISP_W{1'b0}};
      commit_over     <= 1'b0;
      commit_clock    <= 4'd0;
      cdc_start       <= 1'b0;
      start_q         <= 2'b00;
      bank_done_q     <= 2'b00;
      bank_swap       <= 1'b0;
      bank_done       <= 1'b0;
      cd_active       <= {DISP_W{1'b0}};
      cd_secsum       <= {DISP_W{1'b0}};
      format_active   <= 2'd0;
      format_changing <= 1'b0;
    end else begin
      state        <= state_next;
      busy         <= (state_next != ST_IDLE);
      bank_busy    <= (state_next == ST_BANK_SETTLE) || (state_next == ST_BANK_GEN) ||
          (state_next == ST_BANK_SWAP);
      stall        <= stall_next;
      ing_token_in <= token_ready && adc_valid;
      commit_now   <= now_ready && !adc_valid;
      format_done  <= commit_done && format_changing;
      cdc_start    <= 1'b0;
      start_q      <= {start_q[0], cdc_start};
      bank_done_q  <= {bank_done_q[0], bank_done};
      bank_swap    <= swap_next;
      bank_done    <= swap_next || same_next;
      bank_same    <= bank_same_next;
      if (commit_clock != ARM_CLOCK) commit_clock <= commit_clock + 4'd1;

      case (state)
        ST_IDLE: begin
          if (commit_req) begin
            settle_wait     <= 1'b1;
            commit_clock    <= 4'd0;
            format_changing <= (sh_format != format_active);
          end
        end

        // sequencer bank update: generate, then swap at the next block
        ST_BANK_SETTLE: begin
          if (!bank_same && (bank_target == cd_active)) begin
            commit_over <= bank_target_over;
          end else if (!bank_same) begin
            commit_bulk <= bank_target;
            commit_over <= bank_target_over;
            cdc_start   <= 1'b1;
          end
        end

        ST_BANK_SWAP: begin
          if (bank_swap) cd_active <= commit_bulk;
        end

        ST_SETTLE: begin
          settle_wait <= 1'b0;
          if (!settle_wait) begin
            commit_bulk <= bulk_target;
            commit_over <= bulk_target_over;
            if (bulk_target != cd_active) cdc_start <= 1'b1;
          end
        end

        ST_GEN: begin
          if (!cdc_start) begin
            commit_over <= bulk_target_over;
            if (bulk_target != commit_bulk) begin
              commit_bulk <= bulk_target;
              cdc_start   <= 1'b1;
            end
          end
        end

        default: ;
      endcase

      if (commit_done) begin
        cd_active       <= commit_bulk;
        cd_secsum       <= section_sum_sat;
        format_active   <= sh_format;
        format_changing <= 1'b0;
      end
    end
  end

endmodule

`default_nettype wire
