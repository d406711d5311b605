`default_nettype none

module ldb_foe (
    clk,
    rst_n,
    commit_now,
    cfg_eff_foe_en,
    cfg_foe_ctrl_log2_avg,
    cfg_foe_ctrl_gain_shift,
    cfg_foe_ctrl_acq,
    cfg_foe_ctrl_track,
    cfg_foe_ctrl_freeze,
    cfg_foe_track_gain,
    cfg_foe_freq,
    foe_freq_wr,
    st_foe_est,
    st_foe_freq,
    st_foe_track_sum,
    foe_ft_inc,
    foe_ft_valid,
    foe_x_in,
    foe_y_in,
    foe_valid_in,
    foe_token_in,
    foe_x_out,
    foe_y_out,
    foe_valid_out,
    foe_token_out,
    foe_rot_out
);

  parameter integer LANES = 256;
  parameter integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;

  `include "ldb_params.vh"
  `include "ldb_foe_tables.vh"

  localparam integer FREQ_W = 24;
  localparam integer DIFF_W = FREQ_W + 1;
  localparam integer ROT_W = 13;
  localparam integer ROT_BUS_W = 2 * ROT_W * UPD;
  localparam integer PIPE_DEPTH = 5;
  localparam integer WORD_SHIFT = $clog2(SYMS);
  localparam signed [DIFF_W:0] STEP_MAX = (1 << (FREQ_W - 1)) - 1;
  localparam signed [DIFF_W:0] STEP_MIN = -STEP_MAX;
  localparam integer TRACK_W = FREQ_W + FOE_TRACK_FRAC_W;
  localparam integer PRODUCT_W = FOE_TRACK_GAIN_W + FOE_TRACK_INC_W;
  localparam integer TRACK_SHIFT = 7 - WORD_SHIFT;
  localparam integer QUEUE_DEPTH = 64;
  localparam integer START_W = 6;
  localparam [31:0] START_COUNT = FOE_D_FT - 1;
  localparam [31:0] HOLD_COUNT = FOE_D_FT;
  localparam [START_W-1:0] START_WORDS = START_COUNT[START_W-1:0];
  localparam [START_W-1:0] HOLD_WORDS = HOLD_COUNT[START_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire commit_now;
  input wire cfg_eff_foe_en;
  input wire [3:0] cfg_foe_ctrl_log2_avg;
  input wire [3:0] cfg_foe_ctrl_gain_shift;
  input wire cfg_foe_ctrl_acq;
  input wire cfg_foe_ctrl_track;
  input wire cfg_foe_ctrl_freeze;
  input wire [FOE_TRACK_GAIN_W-1:0] cfg_foe_track_gain;
  input wire [FREQ_W-1:0] cfg_foe_freq;
  input wire foe_freq_wr;
  output wire [FREQ_W-1:0] st_foe_est;
  output wire [FREQ_W-1:0] st_foe_freq;
  output wire [TRACK_W-1:0] st_foe_track_sum;
  input wire [FOE_TRACK_INC_W-1:0] foe_ft_inc;
  input wire foe_ft_valid;
  input wire [SYM_BUS_W-1:0] foe_x_in;
  input wire [SYM_BUS_W-1:0] foe_y_in;
  input wire foe_valid_in;
  input wire foe_token_in;
  output wire [SYM_BUS_W-1:0] foe_x_out;
  output wire [SYM_BUS_W-1:0] foe_y_out;
  output wire foe_valid_out;
  output wire foe_token_out;
  output wire [ROT_BUS_W-1:0] foe_rot_out;

  // port stage
  localparam integer EST_COPIES = (2 * SYMS + 31) / 32 + 2;
  localparam integer VALID_COPIES = EST_COPIES + 1;

  reg [SYM_BUS_W-1:0] port_x;
  reg [SYM_BUS_W-1:0] port_y;
  reg port_token;
  reg port_commit;
  reg port_foe_en;
  reg [3:0] port_log2_avg;
  reg [3:0] port_gain_shift;
  reg port_acq;
  reg port_track;
  reg port_freeze;
  reg [FOE_TRACK_GAIN_W-1:0] port_track_gain;
  reg [FREQ_W-1:0] port_freq;
  reg port_freq_wr;
  wire [VALID_COPIES-1:0] port_valid;
  wire foe_valid = port_valid[EST_COPIES];

  always @(posedge clk) begin
    port_x <= foe_x_in;
    port_y <= foe_y_in;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_token      <= 1'b0;
      port_commit     <= 1'b0;
      port_foe_en     <= 1'b0;
      port_log2_avg   <= 4'd0;
      port_gain_shift <= 4'd0;
      port_acq        <= 1'b0;
      port_track      <= 1'b0;
      port_freeze     <= 1'b0;
      port_track_gain <= {FOE_TRACK_GAIN_W{1'b0}};
      port_freq       <= {FREQ_W{1'b0}};
      port_freq_wr    <= 1'b0;
    end else begin
      port_token      <= foe_token_in;
      port_commit     <= commit_now;
      port_foe_en     <= cfg_eff_foe_en;
      port_log2_avg   <= cfg_foe_ctrl_log2_avg;
      port_gain_shift <= cfg_foe_ctrl_gain_shift;
      port_acq        <= cfg_foe_ctrl_acq;
      port_track      <= cfg_foe_ctrl_track;
      port_freeze     <= cfg_foe_ctrl_freeze;
      port_track_gain <= cfg_foe_track_gain;
      port_freq       <= cfg_foe_freq;
      port_freq_wr    <= foe_freq_wr;
    end
  end

  // The valid copies are loaded straight from the port, so the tree has one stage. The
  // estimator slices take the first copies and the loop and derotator the last one.
  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(VALID_COPIES),
      .DEPTH (1)
  ) u_valid_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (foe_valid_in),
      .dout (port_valid)
  );

  // estimator
  wire foe_est_valid;
  wire [FOE_ANGLE_W-1:0] foe_est_angle;

  ldb_foe_est #(
      .LANES(LANES)
  ) u_est (
      .clk                  (clk),
      .rst_n                (rst_n),
      .advance              (port_valid[EST_COPIES-1:0]),
      .cfg_foe_ctrl_log2_avg(port_log2_avg),
      .foe_x_in             (port_x),
      .foe_y_in             (port_y),
      .est_valid            (foe_est_valid),
      .est_angle            (foe_est_angle)
  );

  // decision-aided increments, registered, scaled by the gain and queued for their word
  reg [FOE_TRACK_INC_W-1:0] track_inc;
  reg [FOE_TRACK_INC_W-1:0] track_inc_late;
  reg track_inc_valid;
  reg track_late_valid;
  reg signed [PRODUCT_W-1:0] track_product;
  reg track_product_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_inc_valid <= 1'b0;
      track_late_valid <= 1'b0;
      track_product_valid <= 1'b0;
    end else begin
      track_inc_valid <= foe_ft_valid;
      track_late_valid <= track_inc_valid;
      track_product_valid <= track_late_valid;
    end
  end

  // The increment waits one more clock, so it meets the gain of the clock after its arrival
  // as the gain comes out of the port stage.
  always @(posedge clk) begin
    if (foe_ft_valid) track_inc <= foe_ft_inc;
    track_inc_late <= track_inc;
    track_product <= $signed({1'b0, port_track_gain}) * $signed(track_inc_late);
  end

  reg [START_W-1:0] track_words;
  wire track_pop = foe_valid && (track_words == START_WORDS);
  wire [PRODUCT_W-1:0] track_head;
  wire [PRODUCT_W-1:0] track_second;
  reg track_popped;
  /* verilator lint_off UNUSEDSIGNAL */
  wire track_empty;
  wire track_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // The queue moves one clock after the word that reads it, so the input valid does not reach
  // every entry. Until then the word after it reads the second entry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_words  <= {START_W{1'b0}};
      track_popped <= 1'b0;
    end else begin
      if (foe_valid && (track_words != START_WORDS)) track_words <= track_words + 1'b1;
      track_popped <= track_pop;
    end
  end

  ldb_foe_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(PRODUCT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (track_product_valid),
      .push_data(track_product),
      .pop      (track_popped),
      .head     (track_head),
      .second   (track_second),
      .empty    (track_empty),
      .full     (track_full)
  );

  wire [PRODUCT_W-1:0] track_next = track_popped ? track_second : track_head;
  wire signed [TRACK_W-1:0] track_head_wide = {
    {(TRACK_W - PRODUCT_W) {track_next[PRODUCT_W-1]}}, track_next
  };
  wire [TRACK_W-1:0] track_correction = track_head_wide <<< TRACK_SHIFT;

  // frequency loop, one stage per valid word
  reg [FREQ_W-1:0] foe_phase;
  reg [FREQ_W-1:0] foe_freq;
  reg [FREQ_W-1:0] foe_est;
  reg signed [DIFF_W:0] foe_diff;
  reg [3:0] foe_gain;
  reg foe_diff_valid;
  reg foe_write_req;
  reg [FREQ_W-1:0] foe_write_value;
  reg [FOE_TRACK_FRAC_W-1:0] foe_frac;
  reg [TRACK_W-1:0] foe_track_sum;
  reg [START_W-1:0] foe_hold;

  wire foe_write_now = foe_valid & foe_write_req;
  wire [FREQ_W-1:0] foe_est_next = {
    {(FREQ_W - FOE_ANGLE_W) {foe_est_angle[FOE_ANGLE_W-1]}}, foe_est_angle
  };

  // the rounding half joins the difference a word ahead of the shift
  wire [DIFF_W:0] foe_diff_half = (port_gain_shift == 4'd0) ? {(DIFF_W + 1) {1'b0}} :
      ({{DIFF_W{1'b0}}, 1'b1} << (port_gain_shift - 4'd1));
  wire [DIFF_W:0] foe_diff_next = {{2{foe_est_next[FREQ_W-1]}}, foe_est_next} -
      {{2{foe_freq[FREQ_W-1]}}, foe_freq} + foe_diff_half;
  wire signed [DIFF_W:0] foe_step_wide = foe_diff >>> foe_gain;
  wire [FREQ_W-1:0] foe_step = limit(foe_step_wide);
  wire [FREQ_W-1:0] foe_tracked = foe_freq + foe_step;

  // the estimator is frozen while the decision-aided loop tracks
  wire foe_est_apply = foe_diff_valid && port_foe_en && !port_track &&
      !port_freeze;
  wire foe_track_apply = track_pop && port_foe_en && port_track &&
      !port_freeze && (foe_hold == {START_W{1'b0}});
  wire [TRACK_W-1:0] foe_track_next = {foe_freq, foe_frac} + track_correction;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_phase <= {FREQ_W{1'b0}};
      foe_freq <= {FREQ_W{1'b0}};
      foe_est <= {FREQ_W{1'b0}};
      foe_diff <= {(DIFF_W + 1) {1'b0}};
      foe_gain <= 4'd0;
      foe_diff_valid <= 1'b0;
      foe_write_req <= 1'b0;
      foe_write_value <= {FREQ_W{1'b0}};
      foe_frac <= {FOE_TRACK_FRAC_W{1'b0}};
      foe_track_sum <= {TRACK_W{1'b0}};
      foe_hold <= {START_W{1'b0}};
    end else begin
      if (port_freq_wr) begin
        foe_write_req   <= 1'b1;
        foe_write_value <= port_freq;
      end else if (foe_write_now) begin
        foe_write_req <= 1'b0;
      end

      if (foe_valid) begin
        foe_phase <= port_foe_en ? foe_phase + (foe_freq << WORD_SHIFT) : {FREQ_W{1'b0}};

        if (foe_est_valid) begin
          foe_est  <= foe_est_next;
          foe_diff <= foe_diff_next;
          foe_gain <= port_gain_shift;
        end
        foe_diff_valid <= foe_est_valid & ~foe_write_req;

        if (foe_write_req) begin
          foe_freq <= foe_write_value;
          foe_frac <= {FOE_TRACK_FRAC_W{1'b0}};
          foe_track_sum <= {TRACK_W{1'b0}};
        end else if (foe_track_apply) begin
          {foe_freq, foe_frac} <= foe_track_next;
          foe_track_sum <= foe_track_sum + track_correction;
        end else if (foe_est_apply) begin
          foe_freq <= port_acq ? foe_est : foe_tracked;
          foe_frac <= {FOE_TRACK_FRAC_W{1'b0}};
          foe_track_sum <= {TRACK_W{1'b0}};
        end

        if (foe_write_req || !port_foe_en || foe_est_apply) foe_hold <= HOLD_WORDS;
        else if (foe_hold != {START_W{1'b0}}) foe_hold <= foe_hold - 1'b1;
      end
    end
  end

  assign st_foe_est  = foe_est;
  assign st_foe_freq = foe_freq;
  assign st_foe_track_sum = foe_track_sum;

  // derotator, stage 0 takes the word with its phase and frequency
  reg [PIPE_DEPTH:0] foe_valid_pipe;
  reg [PIPE_DEPTH:0] foe_token_pipe;
  localparam integer WORD_W = 2 * FREQ_W + 1;
  localparam integer WORD_COPIES = (SYMS + 31) / 32;

  reg [SYM_BUS_W-1:0] foe_x_word, foe_y_word;
  wire [WORD_W*WORD_COPIES-1:0] foe_word_copies;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_valid_pipe <= {(PIPE_DEPTH + 1) {1'b0}};
      foe_token_pipe <= {(PIPE_DEPTH + 1) {1'b0}};
    end else begin
      foe_valid_pipe <= {foe_valid_pipe[PIPE_DEPTH-1:0], foe_valid};
      if (port_commit) foe_token_pipe <= {(PIPE_DEPTH + 1) {1'b0}};
      else foe_token_pipe <= {foe_token_pipe[PIPE_DEPTH-1:0], foe_valid & port_token};
    end
  end

  always @(posedge clk) begin
    foe_x_word <= port_x;
    foe_y_word <= port_y;
  end

  // phase, frequency and enable of the word, one copy for every 32 lanes
  // A single copy is a plain register. Built from the tree, whose kept copies change the
  // synthesis of the whole unit, the estimator products missed the clock by 52 ps at 16 lanes.
  generate
    if (WORD_COPIES > 1) begin : g_word_tree
      ldb_fanout #(
          .WIDTH (WORD_W),
          .LEAVES(WORD_COPIES),
          .DEPTH (1)
      ) u_word_tree (
          .clk  (clk),
          .rst_n(rst_n),
          .din  ({port_foe_en, foe_freq, foe_phase}),
          .dout (foe_word_copies)
      );
    end else begin : g_word_register
      reg [WORD_W-1:0] word_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) word_q <= {WORD_W{1'b0}};
        else word_q <= {port_foe_en, foe_freq, foe_phase};
      end

      assign foe_word_copies = word_q;
    end
  endgenerate

  assign foe_valid_out = foe_valid_pipe[PIPE_DEPTH];
  assign foe_token_out = foe_token_pipe[PIPE_DEPTH];

  genvar lane;

  generate
    for (lane = 0; lane < SYMS; lane = lane + 1) begin : g_lane
      // only the update symbols pass their rotation on
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*ROT_W-1:0] rot_value;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WORD_W-1:0] word = foe_word_copies[WORD_W*(lane/32)+:WORD_W];

      ldb_foe_rotate #(
          .LANE(lane)
      ) u_rotate (
          .clk      (clk),
          .phase    (word[0+:FREQ_W]),
          .freq     (word[FREQ_W+:FREQ_W]),
          .enable   (word[2*FREQ_W]),
          .sym_x    (foe_x_word[2*SYM_W*lane+:2*SYM_W]),
          .sym_y    (foe_y_word[2*SYM_W*lane+:2*SYM_W]),
          .rot_x    (foe_x_out[2*SYM_W*lane+:2*SYM_W]),
          .rot_y    (foe_y_out[2*SYM_W*lane+:2*SYM_W]),
          .rot_value(rot_value)
      );

      if (lane < UPD) begin : g_upd
        assign foe_rot_out[2*ROT_W*lane+:2*ROT_W] = rot_value;
      end
    end
  endgenerate

  function [FREQ_W-1:0] limit;
    input signed [DIFF_W:0] value;
    begin
      if (value > STEP_MAX) limit = STEP_MAX[FREQ_W-1:0];
      else if (value < STEP_MIN) limit = STEP_MIN[FREQ_W-1:0];
      else limit = value[FREQ_W-1:0];
    end
  endfunction

endmodule

`default_nettype wire
