`default_nettype none

module ldb_mimo_filter (
    clk,
    rst_n,
    commit_now,
    sh_mimo_taps,
    mimo_x_in,
    mimo_y_in,
    mimo_valid_in,
    mimo_token_in,
    mimo_taps,
    mimo_tap_mask,
    mimo_x_out,
    mimo_y_out,
    mimo_valid_out,
    mimo_token_out,
    mimo_win_x,
    mimo_win_y
);

  parameter integer LANES = 256;
  parameter integer UPD = (LANES / 4 < 16) ? LANES / 4 : 16;

  `include "ldb_params.vh"
  `include "ldb_mimo_params.vh"

  localparam integer REACH = MIMO_CENTRE;
  localparam integer AHEAD = REACH - 1;
  localparam integer WINDOW_SAMPLES = LANES + REACH + AHEAD;
  localparam integer WINDOW_W = 2 * SMP_W * WINDOW_SAMPLES;
  localparam integer TAIL_W = 2 * SMP_W * REACH;
  localparam integer AHEAD_W = 2 * SMP_W * AHEAD;
  localparam integer SYM_WIN_W = 2 * SMP_W * MIMO_NTAPS;
  localparam integer UPD_WIN_W = 2 * SMP_W * (2 * UPD + 13);
  localparam integer PIPE_DEPTH = 9;

  input wire clk;
  input wire rst_n;
  input wire commit_now;
  input wire [3:0] sh_mimo_taps;
  input wire [SMP_BUS_W-1:0] mimo_x_in;
  input wire [SMP_BUS_W-1:0] mimo_y_in;
  input wire mimo_valid_in;
  input wire mimo_token_in;
  input wire [MIMO_TAP_BUS_W-1:0] mimo_taps;
  output wire [MIMO_NTAPS-1:0] mimo_tap_mask;
  output wire [SYM_BUS_W-1:0] mimo_x_out;
  output wire [SYM_BUS_W-1:0] mimo_y_out;
  output wire mimo_valid_out;
  output wire mimo_token_out;
  output wire [UPD_WIN_W-1:0] mimo_win_x;
  output wire [UPD_WIN_W-1:0] mimo_win_y;

  // word history control
  reg mimo_seen_one;
  reg mimo_tail_live;
  reg mimo_hist_token;
  reg [3:0] mimo_taps_active;
  reg [PIPE_DEPTH:0] mimo_valid_pipe;
  reg [PIPE_DEPTH:0] mimo_token_pipe;

  wire mimo_form = mimo_valid_in & mimo_seen_one;
  wire mimo_take_count = mimo_form & mimo_hist_token;
  wire [3:0] mimo_taps_shadow = (sh_mimo_taps < 4'd7) ? 4'd7 : (sh_mimo_taps | 4'd1);
  wire [3:0] mimo_taps_next = mimo_take_count ? mimo_taps_shadow : mimo_taps_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mimo_seen_one <= 1'b0;
      mimo_tail_live <= 1'b0;
      mimo_hist_token <= 1'b0;
      mimo_taps_active <= 4'd15;
      mimo_valid_pipe <= {(PIPE_DEPTH + 1) {1'b0}};
      mimo_token_pipe <= {(PIPE_DEPTH + 1) {1'b0}};
    end else begin
      mimo_valid_pipe <= {mimo_valid_pipe[PIPE_DEPTH-1:0], mimo_form};

      if (commit_now) begin
        mimo_taps_active <= mimo_taps_shadow;
        mimo_hist_token  <= 1'b0;
        mimo_token_pipe  <= {(PIPE_DEPTH + 1) {1'b0}};
      end else begin
        mimo_taps_active <= mimo_taps_next;
        mimo_token_pipe  <= {mimo_token_pipe[PIPE_DEPTH-1:0], mimo_take_count};
        if (mimo_valid_in) mimo_hist_token <= mimo_token_in;
      end

      if (mimo_valid_in) begin
        mimo_seen_one  <= 1'b1;
        mimo_tail_live <= mimo_seen_one;
      end
    end
  end

  assign mimo_valid_out = mimo_valid_pipe[PIPE_DEPTH];
  assign mimo_token_out = mimo_token_pipe[PIPE_DEPTH];

  // tap mask of the window formed in this clock
  genvar tap;

  generate
    for (tap = 0; tap < MIMO_NTAPS; tap = tap + 1) begin : g_mask
      localparam integer OFFSET = (tap > REACH) ? tap - REACH : REACH - tap;
      localparam integer SPAN_N = 2 * OFFSET + 1;
      localparam [3:0] SPAN = SPAN_N[3:0];
      assign mimo_tap_mask[tap] = (mimo_taps_next >= SPAN);
    end
  endgenerate

  // The window and the mask are loaded in every clock, because only the clocks of mimo_form
  // reach the output valid.
  reg [MIMO_NTAPS-1:0] mimo_mask_form;

  always @(posedge clk) begin
    mimo_mask_form <= mimo_tap_mask;
  end

  // word history, one clock behind the input
  // The input word is registered, and the history loads from that register with a copy of the
  // valid for every 32 symbols. The window takes the registered word itself when it was valid,
  // so the history is the same as if it had loaded in the clock of the word.
  localparam integer PART_SYMS = (SYMS < 32) ? SYMS : 32;
  localparam integer PARTS = SYMS / PART_SYMS;
  localparam integer PART_W = 4 * SMP_W * PART_SYMS;

  reg [SMP_BUS_W-1:0] mimo_x_last, mimo_y_last;
  reg [SMP_BUS_W-1:0] mimo_x_hist, mimo_y_hist;
  reg [TAIL_W-1:0] mimo_x_tail, mimo_y_tail;
  reg [WINDOW_W-1:0] mimo_x_window, mimo_y_window;
  wire [PARTS-1:0] mimo_last_valid;
  wire [SMP_BUS_W-1:0] mimo_x_prev, mimo_y_prev;

  always @(posedge clk) begin
    mimo_x_last <= mimo_x_in;
    mimo_y_last <= mimo_y_in;
  end

  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(PARTS),
      .DEPTH (1)
  ) u_valid_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (mimo_valid_in),
      .dout (mimo_last_valid)
  );

  genvar part;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_hist
      always @(posedge clk) begin
        if (mimo_last_valid[part]) begin
          mimo_x_hist[PART_W*part+:PART_W] <= mimo_x_last[PART_W*part+:PART_W];
          mimo_y_hist[PART_W*part+:PART_W] <= mimo_y_last[PART_W*part+:PART_W];
        end
      end

      assign mimo_x_prev[PART_W*part+:PART_W] = mimo_last_valid[part] ?
          mimo_x_last[PART_W*part+:PART_W] : mimo_x_hist[PART_W*part+:PART_W];
      assign mimo_y_prev[PART_W*part+:PART_W] = mimo_last_valid[part] ?
          mimo_y_last[PART_W*part+:PART_W] : mimo_y_hist[PART_W*part+:PART_W];
    end
  endgenerate

  // the tail comes from the top samples, which lie in the last part
  wire mimo_tail_valid = mimo_last_valid[PARTS-1];
  wire [TAIL_W-1:0] mimo_x_tail_prev =
      mimo_tail_valid ? mimo_x_hist[SMP_BUS_W-1-:TAIL_W] : mimo_x_tail;
  wire [TAIL_W-1:0] mimo_y_tail_prev =
      mimo_tail_valid ? mimo_y_hist[SMP_BUS_W-1-:TAIL_W] : mimo_y_tail;

  always @(posedge clk) begin
    if (mimo_tail_valid) begin
      mimo_x_tail <= mimo_x_hist[SMP_BUS_W-1-:TAIL_W];
      mimo_y_tail <= mimo_y_hist[SMP_BUS_W-1-:TAIL_W];
    end
  end

  // samples before the first valid word are zero
  always @(posedge clk) begin
    mimo_x_window <= {
      mimo_x_in[0+:AHEAD_W], mimo_x_prev, mimo_tail_live ? mimo_x_tail_prev : {TAIL_W{1'b0}}
    };
    mimo_y_window <= {
      mimo_y_in[0+:AHEAD_W], mimo_y_prev, mimo_tail_live ? mimo_y_tail_prev : {TAIL_W{1'b0}}
    };
  end

  // taps are copied one clock after the window is formed, when the update of that clock has landed
  localparam integer COPIES = (SYMS + MIMO_COPY_SYMS - 1) / MIMO_COPY_SYMS;

  reg [WINDOW_W-1:0] mimo_x_used, mimo_y_used;
  reg [MIMO_TAP_BUS_W-1:0] mimo_taps_used[0:COPIES-1];
  wire [MIMO_TAP_BUS_W-1:0] mimo_taps_masked;
  integer copy;

  // the mask is applied ahead of the copy, because behind it the masked taps were late for the
  // products
  genvar slot;

  generate
    for (slot = 0; slot < MIMO_FILTERS * MIMO_NTAPS; slot = slot + 1) begin : g_masked
      assign mimo_taps_masked[2*MIMO_TAP_W*slot+:2*MIMO_TAP_W] =
          mimo_mask_form[slot%MIMO_NTAPS] ? mimo_taps[2*MIMO_TAP_W*slot+:2*MIMO_TAP_W] :
          {2 * MIMO_TAP_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    mimo_x_used <= mimo_x_window;
    mimo_y_used <= mimo_y_window;
  end

  // One tap copy for all 128 butterflies of the full width is too large a fan-out for the
  // clock. The keep stops synthesis from joining the copies again.
  (* keep *)
  always @(posedge clk) begin
    for (copy = 0; copy < COPIES; copy = copy + 1) mimo_taps_used[copy] <= mimo_taps_masked;
  end

  // one butterfly per output symbol
  genvar sym;

  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_sym
      ldb_mimo_sym #(
          .LANES(LANES)
      ) u_sym (
          .clk  (clk),
          .win_x(mimo_x_used[2*SMP_W*2*sym+:SYM_WIN_W]),
          .win_y(mimo_y_used[2*SMP_W*2*sym+:SYM_WIN_W]),
          .taps (mimo_taps_used[sym/MIMO_COPY_SYMS]),
          .sym_x(mimo_x_out[2*SYM_W*sym+:2*SYM_W]),
          .sym_y(mimo_y_out[2*SYM_W*sym+:2*SYM_W])
      );
    end
  endgenerate

  // update windows travel with their output word
  reg [UPD_WIN_W-1:0] mimo_x_win_pipe[1:PIPE_DEPTH];
  reg [UPD_WIN_W-1:0] mimo_y_win_pipe[1:PIPE_DEPTH];
  integer stage;

  always @(posedge clk) begin
    mimo_x_win_pipe[1] <= mimo_x_window[0+:UPD_WIN_W];
    mimo_y_win_pipe[1] <= mimo_y_window[0+:UPD_WIN_W];
    for (stage = 2; stage <= PIPE_DEPTH; stage = stage + 1) begin
      mimo_x_win_pipe[stage] <= mimo_x_win_pipe[stage-1];
      mimo_y_win_pipe[stage] <= mimo_y_win_pipe[stage-1];
    end
  end

  assign mimo_win_x = mimo_x_win_pipe[PIPE_DEPTH];
  assign mimo_win_y = mimo_y_win_pipe[PIPE_DEPTH];

endmodule

`default_nettype wire
