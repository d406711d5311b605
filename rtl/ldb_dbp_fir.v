`default_nettype none

module ldb_dbp_fir (
    clk,
    rst_n,
    commit_now,
    sh_bypass,
    sh_taps,
    sh_coef,
    fir_x_in,
    fir_y_in,
    fir_valid_in,
    fir_token_in,
    fir_valid_ahead,
    fir_x_out,
    fir_y_out,
    fir_valid_out,
    fir_token_out
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"

  localparam integer REACH = 12;
  localparam integer TAP_COUNT = REACH + 1;
  localparam integer TAPS_W = 5;
  localparam integer TAPS_MIN = 5;
  localparam integer TAPS_MAX = 2 * REACH + 1;
  localparam integer COEF_W = 10;
  localparam integer COEF_PAIR_W = 2 * COEF_W;
  localparam integer COEF_BUS_W = COEF_PAIR_W * TAP_COUNT;
  localparam integer COEF_ONE = 256;
  localparam integer WINDOW_W = 2 * SMP_W * (LANES + 2 * REACH);
  localparam integer LANE_WINDOW_W = 2 * SMP_W * (2 * REACH + 1);
  localparam integer EDGE_W = 2 * SMP_W * REACH;
  localparam integer PIPE_DEPTH = 6;
  localparam integer SLICE_BRANCH = 32;
  // one coefficient copy per 32 slices, each slice holding the last stage of the tree
  localparam integer COEF_COPIES = (LANES + SLICE_BRANCH - 1) / SLICE_BRANCH;

  localparam [COEF_BUS_W-1:0] COEF_IDENTITY = {
    {(COEF_BUS_W - COEF_W) {1'b0}}, COEF_ONE[COEF_W-1:0]
  };

  input wire clk;
  input wire rst_n;
  input wire commit_now;
  input wire sh_bypass;
  input wire [TAPS_W-1:0] sh_taps;
  input wire [COEF_BUS_W-1:0] sh_coef;
  input wire [SMP_BUS_W-1:0] fir_x_in;
  input wire [SMP_BUS_W-1:0] fir_y_in;
  input wire fir_valid_in;
  input wire fir_token_in;
  input wire fir_valid_ahead;
  output wire [SMP_BUS_W-1:0] fir_x_out;
  output wire [SMP_BUS_W-1:0] fir_y_out;
  output wire fir_valid_out;
  output wire fir_token_out;

  // Port stage. Every input is registered, the shadow fields and commit_now with the words, so
  // the FIR works one clock behind its ports with everything in the order it arrived.
  reg [SMP_BUS_W-1:0] fir_x_port;
  reg [SMP_BUS_W-1:0] fir_y_port;
  reg fir_valid_port;
  reg fir_token_port;
  reg fir_ahead_port;
  reg fir_commit_port;
  reg [TAPS_W-1:0] fir_taps_port;
  reg fir_bypass_port;
  reg [COEF_BUS_W-1:0] fir_coef_port;

  always @(posedge clk) begin
    fir_x_port <= fir_x_in;
    fir_y_port <= fir_y_in;
    fir_taps_port <= sh_taps;
    fir_bypass_port <= sh_bypass;
    fir_coef_port <= sh_coef;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_port <= 1'b0;
      fir_token_port <= 1'b0;
      fir_ahead_port <= 1'b0;
      fir_commit_port <= 1'b0;
    end else begin
      fir_valid_port <= fir_valid_in;
      fir_token_port <= fir_token_in;
      fir_ahead_port <= fir_valid_ahead;
      fir_commit_port <= commit_now;
    end
  end

  // pipeline control
  reg [PIPE_DEPTH:1] fir_valid_pipe;
  reg [PIPE_DEPTH:1] fir_token_pipe;
  reg fir_seen_one;
  reg fir_seen_two;
  reg fir_token_store;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_pipe <= {PIPE_DEPTH{1'b0}};
      fir_token_pipe <= {PIPE_DEPTH{1'b0}};
      fir_seen_one <= 1'b0;
      fir_seen_two <= 1'b0;
      fir_token_store <= 1'b0;
    end else begin
      fir_valid_pipe[1] <= fir_valid_port & fir_seen_one;
      fir_valid_pipe[PIPE_DEPTH:2] <= fir_valid_pipe[PIPE_DEPTH-1:1];

      if (fir_commit_port) begin
        fir_token_pipe  <= {PIPE_DEPTH{1'b0}};
        fir_token_store <= 1'b0;
      end else begin
        fir_token_pipe[1] <= fir_valid_port & fir_seen_one & fir_token_store;
        fir_token_pipe[PIPE_DEPTH:2] <= fir_token_pipe[PIPE_DEPTH-1:1];
        if (fir_valid_port) fir_token_store <= fir_token_port;
      end

      if (fir_valid_port) begin
        fir_seen_one <= 1'b1;
        fir_seen_two <= fir_seen_one;
      end
    end
  end

  assign fir_valid_out = fir_valid_pipe[PIPE_DEPTH];
  assign fir_token_out = fir_token_pipe[PIPE_DEPTH];

  // tap count in effect
  wire [TAPS_W-1:0] taps_odd = fir_taps_port | {{(TAPS_W - 1) {1'b0}}, 1'b1};
  wire [TAPS_W-1:0] taps_used = (taps_odd < TAPS_MIN[TAPS_W-1:0]) ? TAPS_MIN[TAPS_W-1:0] :
      (taps_odd > TAPS_MAX[TAPS_W-1:0]) ? TAPS_MAX[TAPS_W-1:0] : taps_odd;
  wire [TAP_COUNT-1:0] tap_kept;

  genvar lane, tap;
  generate
    for (tap = 0; tap < TAP_COUNT; tap = tap + 1) begin : g_kept
      localparam [TAPS_W-1:0] SPAN = 2 * tap + 1;
      assign tap_kept[tap] = (taps_used >= SPAN);
    end
  endgenerate

  // active coefficients
  reg [COEF_BUS_W-1:0] fir_coef_active;
  wire [COEF_COPIES*COEF_BUS_W-1:0] fir_coef_copy;
  integer tap_index;

  // The copy is loaded two clocks early, because the taps see it through the register of the
  // fan-out tree and the one at the slice pin. The load anticipates the look-ahead state of the
  // next clock.
  reg fir_valid_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fir_valid_next <= 1'b0;
    else fir_valid_next <= fir_ahead_port;
  end

  wire fir_seen_one_next = fir_seen_one | fir_valid_port;
  wire fir_token_store_next = fir_valid_port ? fir_token_port : fir_token_store;
  wire fir_coef_load = fir_valid_next & fir_seen_one_next & fir_token_store_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_coef_active <= COEF_IDENTITY;
    end else if (fir_commit_port || fir_coef_load) begin
      if (fir_bypass_port) fir_coef_active <= COEF_IDENTITY;
      else
        for (tap_index = 0; tap_index < TAP_COUNT; tap_index = tap_index + 1)
        fir_coef_active[COEF_PAIR_W*tap_index+:COEF_PAIR_W] <= tap_kept[tap_index] ?
              fir_coef_port[COEF_PAIR_W*tap_index+:COEF_PAIR_W] : {COEF_PAIR_W{1'b0}};
    end
  end

  ldb_fanout #(
      .WIDTH      (COEF_BUS_W),
      .LEAVES     (COEF_COPIES),
      .DEPTH      (1),
      .BRANCH     (SLICE_BRANCH),
      .RESET      (0)
  ) u_coef_fanout (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (fir_coef_active),
      .dout (fir_coef_copy)
  );

  // history enables per lane
  wire [LANES-1:0] fir_history_enable;

  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(LANES),
      .DEPTH (2),
      .BRANCH(SLICE_BRANCH)
  ) u_history_fanout (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (fir_ahead_port),
      .dout (fir_history_enable)
  );

  // sample history
  wire [SMP_BUS_W-1:0] fir_x_store, fir_y_store;
  wire [SMP_BUS_W-1:0] fir_x_center, fir_y_center;
  wire [EDGE_W-1:0] fir_x_tail, fir_y_tail;
  wire [WINDOW_W-1:0] fir_x_window;
  wire [WINDOW_W-1:0] fir_y_window;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_history
      reg [2*SMP_W-1:0] x_store, y_store;
      reg [2*SMP_W-1:0] x_center, y_center;

      always @(posedge clk) begin
        if (fir_history_enable[lane]) begin
          x_store <= fir_x_port[2*SMP_W*lane+:2*SMP_W];
          y_store <= fir_y_port[2*SMP_W*lane+:2*SMP_W];
          x_center <= fir_x_store[2*SMP_W*lane+:2*SMP_W];
          y_center <= fir_y_store[2*SMP_W*lane+:2*SMP_W];
        end
      end

      assign fir_x_store[2*SMP_W*lane+:2*SMP_W] = x_store;
      assign fir_y_store[2*SMP_W*lane+:2*SMP_W] = y_store;
      assign fir_x_center[2*SMP_W*lane+:2*SMP_W] = x_center;
      assign fir_y_center[2*SMP_W*lane+:2*SMP_W] = y_center;

      // The tail is zero until two words have been seen, because before that it holds data from
      // before reset.
      if (lane < REACH) begin : g_tail
        reg [2*SMP_W-1:0] x_tail, y_tail;

        always @(posedge clk) begin
          if (fir_history_enable[lane]) begin
            x_tail <= fir_seen_two ?
                fir_x_center[2*SMP_W*(LANES-REACH+lane)+:2*SMP_W] : {2 * SMP_W{1'b0}};
            y_tail <= fir_seen_two ?
                fir_y_center[2*SMP_W*(LANES-REACH+lane)+:2*SMP_W] : {2 * SMP_W{1'b0}};
          end
        end

        assign fir_x_tail[2*SMP_W*lane+:2*SMP_W] = x_tail;
        assign fir_y_tail[2*SMP_W*lane+:2*SMP_W] = y_tail;
      end
    end
  endgenerate

  assign fir_x_window = {fir_x_store[0+:EDGE_W], fir_x_center, fir_x_tail};
  assign fir_y_window = {fir_y_store[0+:EDGE_W], fir_y_center, fir_y_tail};

  // one slice per lane, each reading the 25 samples around its own
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      ldb_dbp_fir_lane #(
          .LANES(LANES)
      ) u_lane (
          .clk         (clk),
          .fir_coef    (fir_coef_copy[COEF_BUS_W*(lane/SLICE_BRANCH)+:COEF_BUS_W]),
          .fir_x_window(fir_x_window[2*SMP_W*lane+:LANE_WINDOW_W]),
          .fir_y_window(fir_y_window[2*SMP_W*lane+:LANE_WINDOW_W]),
          .fir_x_lane  (fir_x_out[2*SMP_W*lane+:2*SMP_W]),
          .fir_y_lane  (fir_y_out[2*SMP_W*lane+:2*SMP_W])
      );
    end
  endgenerate

endmodule

`default_nettype wire
