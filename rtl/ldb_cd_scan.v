`default_nettype none

module ldb_cd_scan #(
    parameter integer LANES = 256
) (
    input  wire               clk,
    input  wire [        1:0] rst_n,
    input  wire [8*LANES-1:0] scan_band_x,
    input  wire [8*LANES-1:0] scan_band_y,
    input  wire               scan_bin_valid,
    input  wire               scan_bin_half,
    input  wire               scan_start,
    input  wire               scan_abort,
    input  wire [        3:0] cfg_scan_ctrl_log2_blocks,
    input  wire [       15:0] cfg_scan_step_coarse,
    input  wire [       15:0] cfg_scan_step_fine,
    output reg                scan_busy,
    output reg                scan_done,
    output reg  [       15:0] scan_est,
    output wire [       31:0] st_scan_cost
);

  `include "ldb_cd_params.vh"

  localparam integer CANDS = 8;
  localparam integer CAND_W = 21;
  localparam integer ACC_W = 46;
  localparam integer COST_W = 31;
  localparam integer RANGE_VALUE = 8400 * LANES / 256;
  localparam [CAND_W-1:0] RANGE = RANGE_VALUE[CAND_W-1:0];
  localparam [CAND_W-1:0] RANGE_NEG = ~RANGE + 1'b1;
  localparam integer FLOOR_VALUE = (LOG2_L - 2 > 3) ? LOG2_L - 2 : 3;
  localparam [3:0] FLOOR = FLOOR_VALUE[3:0];
  localparam integer GAP0_VALUE = LANES / 8 + 4;
  localparam integer GAP1_VALUE = LANES / 8 + 24;
  localparam [15:0] GAP0_LAST = GAP0_VALUE[15:0] - 16'd1;
  localparam [15:0] GAP1_LAST = GAP1_VALUE[15:0] - 16'd1;
  localparam [4:0] FINE_EXTRA = 5'd4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SKIP0 = 3'd1;
  localparam [2:0] ST_COARSE = 3'd2;
  localparam [2:0] ST_SKIP1 = 3'd3;
  localparam [2:0] ST_FINE = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  // port samples, the settings then held for the scan
  reg [8*LANES-1:0] scan_band_x_q;
  reg [8*LANES-1:0] scan_band_y_q;
  reg scan_bin_valid_q;
  reg scan_bin_half_q;
  reg scan_start_q;
  reg scan_abort_q;
  reg [3:0] cfg_scan_ctrl_log2_blocks_q;
  reg [15:0] cfg_scan_step_coarse_q;
  reg [15:0] cfg_scan_step_fine_q;

  always @(posedge clk) begin
    scan_band_x_q               <= scan_band_x;
    scan_band_y_q               <= scan_band_y;
    cfg_scan_ctrl_log2_blocks_q <= cfg_scan_ctrl_log2_blocks;
    cfg_scan_step_coarse_q      <= cfg_scan_step_coarse;
    cfg_scan_step_fine_q        <= cfg_scan_step_fine;
  end

  reg [3:0] log2_blocks;
  reg [3:0] log2_fine;
  reg [16:0] coarse_step;
  reg [16:0] fine_step;
  reg [CAND_W-1:0] fine_back;
  reg [CAND_W-1:0] fine_span;
  wire [3:0] log2_blocks_used = (cfg_scan_ctrl_log2_blocks_q < FLOOR) ? FLOOR :
      cfg_scan_ctrl_log2_blocks_q;
  wire [4:0] log2_fine_sum = {1'b0, log2_blocks_used} + FINE_EXTRA;
  wire [3:0] log2_fine_used = log2_fine_sum[4] ? 4'd15 : log2_fine_sum[3:0];
  wire [16:0] coarse_used = (cfg_scan_step_coarse_q == 16'd0) ? 17'd1 : {1'b0, cfg_scan_step_coarse_q};
  wire [16:0] fine_used = (cfg_scan_step_fine_q == 16'd0) ? 17'd1 : {1'b0, cfg_scan_step_fine_q};
  wire restart = scan_start_q || scan_abort_q;

  // block sequencing at the scan input
  reg [2:0] state;
  reg [15:0] gap_count;
  reg [14:0] pass_block;
  reg pass_bank;
  reg [CAND_W-1:0] pass_base;
  reg [CAND_W-1:0] next_base;
  reg [CAND_W-1:0] phase_last;
  reg more;
  reg [1:0] pass_age;
  wire [3:0] pass_log2 = (state == ST_FINE) ? log2_fine : log2_blocks;
  wire [14:0] pass_end = (15'd1 << pass_log2) - 15'd1;
  wire block_start = scan_bin_valid_q && !scan_bin_half_q;
  wire in_pass = (state == ST_COARSE) || (state == ST_FINE);
  wire pass_first = (pass_block == 15'd0);
  wire pass_final = (pass_block == pass_end);
  wire [16:0] phase_step = (state == ST_FINE) ? fine_step : coarse_step;

  reg tag_use;
  reg tag_first;
  reg tag_last;
  reg tag_bank;
  reg tag_fine;
  reg tag_end;
  reg block_use;
  reg block_first;
  reg block_last;
  reg block_fine;
  reg block_end;

  // the clock-1 bins of a block take the tags that its clock 0 was given
  always @(*) begin
    if (block_start) begin
      block_use   = in_pass;
      block_first = in_pass && pass_first;
      block_last  = in_pass && pass_final;
      block_fine  = (state == ST_FINE);
      block_end   = in_pass && pass_final && !more;
    end else begin
      block_use   = tag_use;
      block_first = tag_first;
      block_last  = tag_last;
      block_fine  = tag_fine;
      block_end   = tag_end;
    end
  end

  wire block_bank = block_start ? pass_bank : tag_bank;

  // fine range once the coarse winner is known
  reg fine_arm;
  reg fine_bound;
  reg fine_ready;
  reg [CAND_W-1:0] fine_low;
  reg [CAND_W-1:0] fine_high;
  reg [CAND_W-1:0] coarse_winner;
  wire [CAND_W-1:0] winner_low = coarse_winner - fine_back;
  wire [CAND_W-1:0] low_high = fine_low + fine_span;
  wire [CAND_W-1:0] fine_used_wide = {{(CAND_W - 17) {1'b0}}, fine_used};

  // Reset groups, each cleared by its own leaf of the reset tree. The unit has about 1,400 reset
  // registers at 256 lanes, so the cost compare and the ramp take one leaf and the rest of the
  // control the other.
  localparam integer RST_CONTROL = 0;
  localparam integer RST_COST = 1;

  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) begin
      scan_bin_valid_q <= 1'b0;
      scan_bin_half_q  <= 1'b0;
      scan_start_q     <= 1'b0;
      scan_abort_q     <= 1'b0;
    end else begin
      scan_bin_valid_q <= scan_bin_valid;
      scan_bin_half_q  <= scan_bin_half;
      scan_start_q     <= scan_start;
      scan_abort_q     <= scan_abort;
    end
  end

  // ramp generation requests
  reg gen_start;
  reg gen_bank;
  reg [CAND_W-1:0] gen_base;
  reg [16:0] gen_step;
  reg [CAND_W-1:0] gen_last;

  wire compare_coarse_done;
  wire compare_fine_done;

  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) begin
      state       <= ST_IDLE;
      log2_blocks <= FLOOR;
      log2_fine   <= FLOOR;
      coarse_step <= 17'd1;
      fine_step   <= 17'd1;
      fine_back   <= {CAND_W{1'b0}};
      fine_span   <= {CAND_W{1'b0}};
      gap_count   <= 16'd0;
      pass_block  <= 15'd0;
      pass_bank   <= 1'b0;
      pass_base   <= {CAND_W{1'b0}};
      next_base   <= {CAND_W{1'b0}};
      phase_last  <= {CAND_W{1'b0}};
      more        <= 1'b0;
      pass_age    <= 2'd0;
      tag_use     <= 1'b0;
      tag_first   <= 1'b0;
      tag_last    <= 1'b0;
      tag_bank    <= 1'b0;
      tag_fine    <= 1'b0;
      tag_end     <= 1'b0;
      fine_arm    <= 1'b0;
      fine_bound  <= 1'b0;
      fine_ready  <= 1'b0;
      fine_low    <= {CAND_W{1'b0}};
      fine_high   <= {CAND_W{1'b0}};
      gen_start   <= 1'b0;
      gen_bank    <= 1'b0;
      gen_base    <= {CAND_W{1'b0}};
      gen_step    <= 17'd1;
      gen_last    <= {CAND_W{1'b0}};
    end else begin
      gen_start  <= 1'b0;
      fine_arm   <= 1'b0;
      fine_bound <= 1'b0;

      if (scan_bin_valid_q) begin
        tag_use   <= block_use;
        tag_first <= block_first;
        tag_last  <= block_last;
        tag_bank  <= block_bank;
        tag_fine  <= block_fine;
        tag_end   <= block_end;
      end

      if (restart) begin
        state       <= scan_start_q ? ST_SKIP0 : ST_IDLE;
        log2_blocks <= log2_blocks_used;
        log2_fine   <= log2_fine_used;
        coarse_step <= coarse_used;
        fine_step   <= fine_used;
        fine_back   <= (fine_used_wide << 1) + fine_used_wide;
        fine_span   <= (fine_used_wide << 3) - fine_used_wide;
        gap_count   <= 16'd0;
        pass_block  <= 15'd0;
        pass_bank   <= 1'b0;
        pass_base   <= RANGE_NEG;
        phase_last  <= RANGE;
        pass_age    <= 2'd0;
        tag_use     <= 1'b0;
        fine_bound  <= 1'b0;
        fine_ready  <= 1'b0;
        gen_start   <= scan_start_q;
        gen_bank    <= 1'b0;
        gen_base    <= RANGE_NEG;
        gen_step    <= coarse_used;
        gen_last    <= RANGE;
      end else begin
        // next pass base, its range test, then its ramps into the other bank
        if (in_pass && pass_age != 2'd3) pass_age <= pass_age + 2'd1;
        if (pass_age == 2'd0) next_base <= pass_base + {{(CAND_W - 20) {1'b0}}, phase_step, 3'd0};
        if (pass_age == 2'd1) more <= ($signed(next_base) <= $signed(phase_last));
        if (in_pass && pass_age == 2'd2 && more) begin
          gen_start <= 1'b1;
          gen_bank  <= !pass_bank;
          gen_base  <= next_base;
          gen_step  <= phase_step;
          gen_last  <= phase_last;
        end

        if (block_start) begin
          case (state)
            ST_SKIP0: begin
              gap_count <= gap_count + 16'd1;
              if (gap_count == GAP0_LAST) begin
                state    <= ST_COARSE;
                pass_age <= 2'd0;
              end
            end
            ST_SKIP1: begin
              gap_count <= gap_count + 16'd1;
              if (gap_count == GAP1_LAST) begin
                state      <= ST_FINE;
                pass_block <= 15'd0;
                pass_bank  <= 1'b0;
                pass_base  <= fine_low;
                phase_last <= fine_high;
                pass_age   <= 2'd0;
              end
            end
            ST_COARSE, ST_FINE: begin
              pass_block <= pass_final ? 15'd0 : pass_block + 15'd1;
              if (pass_final) begin
                pass_bank <= !pass_bank;
                pass_base <= next_base;
                pass_age  <= 2'd0;
                if (!more) begin
                  state     <= (state == ST_COARSE) ? ST_SKIP1 : ST_DRAIN;
                  gap_count <= 16'd0;
                end
              end
            end
            default: ;
          endcase
        end

        // fine range, then the fine ramps into bank 0
        if (compare_coarse_done) fine_arm <= 1'b1;
        if (fine_arm) begin
          fine_low   <= ($signed(winner_low) < $signed(RANGE_NEG)) ? RANGE_NEG : winner_low;
          fine_bound <= 1'b1;
        end
        if (fine_bound) begin
          fine_high  <= ($signed(low_high) > $signed(RANGE)) ? RANGE : low_high;
          fine_ready <= 1'b1;
        end
        if (fine_ready) begin
          fine_ready <= 1'b0;
          gen_start  <= 1'b1;
          gen_bank   <= 1'b0;
          gen_base   <= fine_low;
          gen_step   <= fine_step;
          gen_last   <= fine_high;
        end

        if (compare_fine_done) state <= ST_IDLE;
      end
    end
  end

  wire interp_busy;

  // taken from the port start as well, so that busy still rises in the clock after scan_start
  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) scan_busy <= 1'b0;
    else scan_busy <= scan_start || scan_start_q || (state != ST_IDLE) || interp_busy;
  end

  // ramps and correlation
  localparam integer RAMP_W = 24 * CANDS * LANES / 4;

  wire [RAMP_W-1:0] ramp0;
  wire [RAMP_W-1:0] ramp1;
  wire [16*CANDS-1:0] disp0;
  wire [16*CANDS-1:0] disp1;
  wire [CANDS-1:0] used0;
  wire [CANDS-1:0] used1;
  wire unused_gen_busy;

  ldb_cd_scan_ramp #(
      .LANES(LANES),
      .CANDS(CANDS)
  ) u_ramp (
      .clk      (clk),
      .rst_n    (rst_n[RST_COST]),
      .gen_start(gen_start),
      .gen_stop (scan_abort_q),
      .gen_bank (gen_bank),
      .gen_base (gen_base),
      .gen_step (gen_step),
      .gen_last (gen_last),
      .gen_busy (unused_gen_busy),
      .ramp0    (ramp0),
      .ramp1    (ramp1),
      .disp0    (disp0),
      .disp1    (disp1),
      .used0    (used0),
      .used1    (used1)
  );

  wire [ACC_W*CANDS-1:0] acc;
  wire acc_done;
  wire acc_bank;

  ldb_cd_scan_corr #(
      .LANES(LANES),
      .CANDS(CANDS)
  ) u_corr (
      .clk           (clk),
      .rst_n         (rst_n[RST_CONTROL]),
      .flush         (restart),
      .scan_band_x   (scan_band_x_q),
      .scan_band_y   (scan_band_y_q),
      .scan_bin_valid(scan_bin_valid_q),
      .scan_bin_half (scan_bin_half_q),
      .tag_use       (block_use && !restart),
      .tag_first     (block_first),
      .tag_last      (block_last),
      .tag_bank      (block_bank),
      .ramp0         (ramp0),
      .ramp1         (ramp1),
      .acc_out       (acc),
      .acc_done      (acc_done),
      .acc_bank      (acc_bank)
  );

  // the phase and end flags of a pass follow its last block through the datapath
  localparam integer FLAG_DELAY = 12 + LOG2_L - 3;

  reg [FLAG_DELAY-1:0] fine_pipe;
  reg [FLAG_DELAY-1:0] end_pipe;

  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) begin
      fine_pipe <= {FLAG_DELAY{1'b0}};
      end_pipe  <= {FLAG_DELAY{1'b0}};
    end else begin
      fine_pipe <= {fine_pipe[FLAG_DELAY-2:0], scan_bin_valid_q && block_fine};
      end_pipe  <= {end_pipe[FLAG_DELAY-2:0], scan_bin_valid_q && block_end};
    end
  end

  // compare and hold, one slot per clock in slot order
  reg [COST_W-1:0] hold_cost[0:CANDS-1];
  reg [15:0] hold_disp[0:CANDS-1];
  reg [CANDS-1:0] hold_used;
  reg [3:0] compare_left;
  reg compare_fine;
  reg compare_end;
  reg best_valid;
  reg [COST_W-1:0] best_cost;
  reg [15:0] best_disp;
  reg [COST_W-1:0] result_cost;
  reg coarse_done_pulse;
  reg fine_done_pulse;

  // a bank's dispersions are rewritten only at the end of a generation that starts one pass
  // later, so here they are still those of the pass that finished
  wire [16*CANDS-1:0] pass_disp = acc_bank ? disp1 : disp0;
  wire [CANDS-1:0] pass_used = acc_bank ? used1 : used0;
  wire take = hold_used[0] && (!best_valid || (hold_cost[0] > best_cost));
  wire [ACC_W*CANDS-1:0] acc_shifted;
  reg [3:0] cost_shift;

  // the shift is chosen a clock ahead from the flag that arrives with the pass
  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) cost_shift <= FLOOR;
    else cost_shift <= fine_pipe[FLAG_DELAY-2] ? log2_fine : log2_blocks;
  end

  genvar cand;
  generate
    for (cand = 0; cand < CANDS; cand = cand + 1) begin : gen_shift
      assign acc_shifted[ACC_W*cand+:ACC_W] = acc[ACC_W*cand+:ACC_W] >> cost_shift;
    end
  endgenerate

  integer slot;
  always @(posedge clk or negedge rst_n[RST_COST]) begin
    if (!rst_n[RST_COST]) begin
      for (slot = 0; slot < CANDS; slot = slot + 1) begin
        hold_cost[slot] <= {COST_W{1'b0}};
        hold_disp[slot] <= 16'd0;
      end
      hold_used         <= {CANDS{1'b0}};
      compare_left      <= 4'd0;
      compare_fine      <= 1'b0;
      compare_end       <= 1'b0;
      best_valid        <= 1'b0;
      best_cost         <= {COST_W{1'b0}};
      best_disp         <= 16'd0;
      coarse_done_pulse <= 1'b0;
      fine_done_pulse   <= 1'b0;
      coarse_winner     <= {CAND_W{1'b0}};
    end else begin
      coarse_done_pulse <= 1'b0;
      fine_done_pulse   <= 1'b0;

      if (restart) begin
        compare_left <= 4'd0;
        best_valid   <= 1'b0;
      end else if (acc_done) begin
        for (slot = 0; slot < CANDS; slot = slot + 1) begin
          hold_cost[slot] <= acc_shifted[ACC_W*slot+:COST_W];
          hold_disp[slot] <= pass_disp[16*slot+:16];
        end
        hold_used    <= pass_used;
        compare_left <= CANDS[3:0];
        compare_fine <= fine_pipe[FLAG_DELAY-1];
        compare_end  <= end_pipe[FLAG_DELAY-1];
      end else if (compare_left != 4'd0) begin
        if (take) begin
          best_valid <= 1'b1;
          best_cost  <= hold_cost[0];
          best_disp  <= hold_disp[0];
        end
        for (slot = 0; slot < CANDS - 1; slot = slot + 1) begin
          hold_cost[slot] <= hold_cost[slot+1];
          hold_disp[slot] <= hold_disp[slot+1];
        end
        hold_used    <= {1'b0, hold_used[CANDS-1:1]};
        compare_left <= compare_left - 4'd1;
        if (compare_left == 4'd1 && compare_end) begin
          best_valid <= 1'b0;
          if (compare_fine) fine_done_pulse <= 1'b1;
          else begin
            coarse_done_pulse <= 1'b1;
            coarse_winner <= take ? {{(CAND_W - 16) {hold_disp[0][15]}}, hold_disp[0]} :
                {{(CAND_W - 16) {best_disp[15]}}, best_disp};
          end
        end
      end
    end
  end

  assign compare_coarse_done = coarse_done_pulse;
  assign compare_fine_done   = fine_done_pulse;

  // neighbours of the held best, for the interpolation of the fine winner
  reg prev_valid;
  reg [COST_W-1:0] prev_cost;
  reg left_valid;
  reg [COST_W-1:0] left_cost;
  reg right_pending;
  reg right_valid;
  reg [COST_W-1:0] right_cost;

  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) begin
      prev_valid    <= 1'b0;
      prev_cost     <= {COST_W{1'b0}};
      left_valid    <= 1'b0;
      left_cost     <= {COST_W{1'b0}};
      right_pending <= 1'b0;
      right_valid   <= 1'b0;
      right_cost    <= {COST_W{1'b0}};
    end else if (restart) begin
      prev_valid    <= 1'b0;
      left_valid    <= 1'b0;
      right_pending <= 1'b0;
      right_valid   <= 1'b0;
    end else if (acc_done) begin
      prev_valid    <= 1'b0;
      right_pending <= 1'b0;
    end else if (compare_left != 4'd0) begin
      prev_valid <= hold_used[0];
      prev_cost  <= hold_cost[0];
      if (take) begin
        left_valid    <= prev_valid;
        left_cost     <= prev_cost;
        right_pending <= 1'b1;
        right_valid   <= 1'b0;
      end else if (right_pending) begin
        right_pending <= 1'b0;
        right_valid   <= hold_used[0];
        right_cost    <= hold_cost[0];
      end
    end
  end

  // parabola vertex to a quarter fine step, one carry chain per stage
  localparam integer INTERP_STAGES = 6;

  reg [INTERP_STAGES-1:0] interp_valid;
  reg interp_both_s1;
  reg signed [31:0] drop_low_s1;
  reg signed [31:0] drop_high_s1;
  reg [15:0] interp_disp;
  reg [COST_W-1:0] interp_cost;
  reg interp_both_s2;
  reg signed [32:0] curve_s2;
  reg signed [32:0] slope_s2;
  reg interp_both_s3;
  reg signed [35:0] curve_s3;
  reg signed [35:0] curve3_s3;
  reg signed [35:0] slope4_s3;
  reg interp_both_s4;
  reg up2_s4;
  reg up1_s4;
  reg down1_s4;
  reg down2_s4;
  reg signed [19:0] offset_s5;
  reg signed [19:0] estimate_s6;

  wire signed [19:0] fine_signed = {3'b000, fine_step};
  wire signed [19:0] quarter_s5 = offset_s5 >>> 2;
  wire signed [19:0] disp_signed = {{4{interp_disp[15]}}, interp_disp};
  wire signed [35:0] curve_wide = {{3{curve_s2[32]}}, curve_s2};
  wire signed [35:0] slope_wide = {{3{slope_s2[32]}}, slope_s2};
  wire [3:0] unused_estimate_high = estimate_s6[19:16];

  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) interp_valid <= {INTERP_STAGES{1'b0}};
    else if (restart) interp_valid <= {INTERP_STAGES{1'b0}};
    else interp_valid <= {interp_valid[INTERP_STAGES-2:0], fine_done_pulse};
  end

  assign interp_busy = |interp_valid;

  always @(posedge clk) begin
    if (fine_done_pulse) begin
      interp_both_s1 <= left_valid && right_valid;
      drop_low_s1    <= {1'b0, best_cost} - {1'b0, left_cost};
      drop_high_s1   <= {1'b0, best_cost} - {1'b0, right_cost};
      interp_disp    <= best_disp;
      interp_cost    <= best_cost;
    end

    interp_both_s2 <= interp_both_s1;
    curve_s2       <= drop_low_s1 + drop_high_s1;
    slope_s2       <= drop_low_s1 - drop_high_s1;

    interp_both_s3 <= interp_both_s2;
    curve_s3       <= curve_wide;
    curve3_s3      <= curve_wide + (curve_wide <<< 1);
    slope4_s3      <= slope_wide <<< 2;

    interp_both_s4 <= interp_both_s3;
    up2_s4         <= slope4_s3 > curve3_s3;
    up1_s4         <= slope4_s3 > curve_s3;
    down1_s4       <= (slope4_s3 + curve_s3) < 0;
    down2_s4       <= (slope4_s3 + curve3_s3) < 0;

    if (!interp_both_s4) offset_s5 <= 20'sd2;
    else if (up2_s4) offset_s5 <= (fine_signed <<< 1) + 20'sd2;
    else if (up1_s4) offset_s5 <= fine_signed + 20'sd2;
    else if (down2_s4) offset_s5 <= 20'sd2 - (fine_signed <<< 1);
    else if (down1_s4) offset_s5 <= 20'sd2 - fine_signed;
    else offset_s5 <= 20'sd2;

    estimate_s6 <= disp_signed + quarter_s5;
  end

  // results
  always @(posedge clk or negedge rst_n[RST_CONTROL]) begin
    if (!rst_n[RST_CONTROL]) begin
      scan_done   <= 1'b0;
      scan_est    <= 16'd0;
      result_cost <= {COST_W{1'b0}};
    end else begin
      scan_done <= interp_valid[INTERP_STAGES-1] && !restart;
      if (interp_valid[INTERP_STAGES-1] && !restart) begin
        scan_est    <= estimate_s6[15:0];
        result_cost <= interp_cost;
      end
    end
  end

  assign st_scan_cost = {1'b0, result_cost};

endmodule

`default_nettype wire
