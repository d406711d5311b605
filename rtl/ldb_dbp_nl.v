`default_nettype none

module ldb_dbp_nl (
    clk,
    rst_n,
    commit_now,
    sh_bypass,
    sh_taylor2,
    sh_smooth_en,
    sh_gamma,
    sh_smooth,
    nl_x_in,
    nl_y_in,
    nl_valid_in,
    nl_token_in,
    nl_x_out,
    nl_y_out,
    nl_valid_out,
    nl_token_out,
    nl_valid_ahead
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"

  localparam integer POWER_W = 16;
  localparam integer SMOOTH_COEF_W = 10;
  localparam integer SMOOTH_ONE = 512;
  localparam integer GAMMA_W = 16;
  localparam integer SMOOTH_REACH = 2;
  localparam integer POWER_BUS_W = POWER_W * LANES;
  localparam integer POWER_EXT_W = POWER_W * (LANES + 2 * SMOOTH_REACH);
  localparam integer LANE_WINDOW_W = POWER_W * (2 * SMOOTH_REACH + 1);
  localparam integer PIPE_DEPTH = 13;
  localparam integer SETTINGS_W = 3 * SMOOTH_COEF_W + GAMMA_W + 1;
  localparam integer SLICE_BRANCH = 32;

  input wire clk;
  input wire rst_n;
  input wire commit_now;
  input wire sh_bypass;
  input wire sh_taylor2;
  input wire sh_smooth_en;
  input wire [GAMMA_W-1:0] sh_gamma;
  input wire [3*SMOOTH_COEF_W-1:0] sh_smooth;
  input wire [SMP_BUS_W-1:0] nl_x_in;
  input wire [SMP_BUS_W-1:0] nl_y_in;
  input wire nl_valid_in;
  input wire nl_token_in;
  output wire [SMP_BUS_W-1:0] nl_x_out;
  output wire [SMP_BUS_W-1:0] nl_y_out;
  output wire nl_valid_out;
  output wire nl_token_out;
  output wire nl_valid_ahead;

  // Port stage. Every input is registered, the shadow fields and commit_now with the words, so
  // the operator works one clock behind its ports with everything in the order it arrived.
  reg [SMP_BUS_W-1:0] nl_x_port;
  reg [SMP_BUS_W-1:0] nl_y_port;
  reg nl_valid_port;
  reg nl_token_port;
  reg nl_commit_port;

  reg nl_bypass_port;
  reg nl_smooth_en_port;
  reg nl_taylor2_port;
  reg [GAMMA_W-1:0] nl_gamma_port;
  reg [3*SMOOTH_COEF_W-1:0] nl_smooth_port;

  always @(posedge clk) begin
    nl_x_port <= nl_x_in;
    nl_y_port <= nl_y_in;
    nl_bypass_port <= sh_bypass;
    nl_smooth_en_port <= sh_smooth_en;
    nl_taylor2_port <= sh_taylor2;
    nl_gamma_port <= sh_gamma;
    nl_smooth_port <= sh_smooth;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nl_valid_port <= 1'b0;
      nl_token_port <= 1'b0;
      nl_commit_port <= 1'b0;
    end else begin
      nl_valid_port <= nl_valid_in;
      nl_token_port <= nl_valid_in & nl_token_in;
      nl_commit_port <= commit_now;
    end
  end

  // pipeline control
  reg [PIPE_DEPTH:1] nl_valid_pipe;
  reg [PIPE_DEPTH:1] nl_token_pipe;
  reg nl_seen_one;
  reg nl_seen_two;
  reg nl_token_store;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nl_valid_pipe <= {PIPE_DEPTH{1'b0}};
      nl_token_pipe <= {PIPE_DEPTH{1'b0}};
      nl_seen_one <= 1'b0;
      nl_seen_two <= 1'b0;
      nl_token_store <= 1'b0;
    end else begin
      nl_valid_pipe[1] <= nl_valid_port;
      nl_valid_pipe[2] <= nl_valid_pipe[1];
      nl_valid_pipe[3] <= nl_valid_pipe[2] & nl_seen_one;
      nl_valid_pipe[PIPE_DEPTH:4] <= nl_valid_pipe[PIPE_DEPTH-1:3];

      if (nl_commit_port) begin
        nl_token_pipe  <= {PIPE_DEPTH{1'b0}};
        nl_token_store <= 1'b0;
      end else begin
        nl_token_pipe[1] <= nl_token_port;
        nl_token_pipe[2] <= nl_token_pipe[1];
        nl_token_pipe[3] <= nl_valid_pipe[2] & nl_seen_one & nl_token_store;
        nl_token_pipe[PIPE_DEPTH:4] <= nl_token_pipe[PIPE_DEPTH-1:3];
        if (nl_valid_pipe[2]) nl_token_store <= nl_token_pipe[2];
      end

      if (nl_valid_pipe[2]) begin
        nl_seen_one <= 1'b1;
        nl_seen_two <= nl_seen_one;
      end
    end
  end

  assign nl_valid_out = nl_valid_pipe[PIPE_DEPTH];
  assign nl_token_out = nl_token_pipe[PIPE_DEPTH];

  // nl_valid_out two clocks early, for the history enables and coefficient load of the FIR
  assign nl_valid_ahead = nl_valid_pipe[PIPE_DEPTH-2];

  // active settings
  reg [SMOOTH_COEF_W-1:0] nl_c0_active;
  reg [SMOOTH_COEF_W-1:0] nl_c1_active;
  reg [SMOOTH_COEF_W-1:0] nl_c2_active;
  reg [GAMMA_W-1:0] nl_gamma_active;
  reg nl_taylor2_active;

  // Every copy is loaded two clocks early, because the slices see it through the two registers
  // of the fan-out tree. The smoothing load anticipates the look-ahead state of the next clock.
  wire nl_seen_one_next = nl_seen_one | nl_valid_pipe[2];
  wire nl_token_store_next = nl_valid_pipe[2] ? nl_token_pipe[2] : nl_token_store;
  wire nl_smooth_load = nl_valid_pipe[1] & nl_seen_one_next & nl_token_store_next;
  wire nl_gamma_load = nl_valid_pipe[3] & nl_token_pipe[3];
  wire nl_taylor2_load = nl_valid_pipe[6] & nl_token_pipe[6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nl_c0_active <= SMOOTH_ONE[SMOOTH_COEF_W-1:0];
      nl_c1_active <= {SMOOTH_COEF_W{1'b0}};
      nl_c2_active <= {SMOOTH_COEF_W{1'b0}};
    end else if (nl_commit_port || nl_smooth_load) begin
      if (nl_smooth_en_port) begin
        nl_c0_active <= nl_smooth_port[0+:SMOOTH_COEF_W];
        nl_c1_active <= nl_smooth_port[SMOOTH_COEF_W+:SMOOTH_COEF_W];
        nl_c2_active <= nl_smooth_port[2*SMOOTH_COEF_W+:SMOOTH_COEF_W];
      end else begin
        nl_c0_active <= SMOOTH_ONE[SMOOTH_COEF_W-1:0];
        nl_c1_active <= {SMOOTH_COEF_W{1'b0}};
        nl_c2_active <= {SMOOTH_COEF_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nl_gamma_active <= {GAMMA_W{1'b0}};
    else if (nl_commit_port || nl_gamma_load) nl_gamma_active <= nl_bypass_port ? {GAMMA_W{1'b0}} : nl_gamma_port;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nl_taylor2_active <= 1'b0;
    else if (nl_commit_port || nl_taylor2_load) nl_taylor2_active <= nl_taylor2_port;
  end

  // settings fan-out to the slices
  wire [SETTINGS_W-1:0] nl_settings_active = {
    nl_taylor2_active, nl_gamma_active, nl_c2_active, nl_c1_active, nl_c0_active
  };
  wire [LANES*SETTINGS_W-1:0] nl_settings_copy;

  ldb_fanout #(
      .WIDTH      (SETTINGS_W),
      .LEAVES     (LANES),
      .DEPTH      (2),
      .BRANCH     (SLICE_BRANCH),
      .RESET      (0)
  ) u_settings_fanout (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (nl_settings_active),
      .dout (nl_settings_copy)
  );

  // history enables per lane
  wire [LANES-1:0] nl_history_enable;

  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(LANES),
      .DEPTH (2),
      .BRANCH(SLICE_BRANCH)
  ) u_history_fanout (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (nl_valid_port),
      .dout (nl_history_enable)
  );

  // sample delay line
  reg [SMP_BUS_W-1:0] nl_x_s1, nl_y_s1;
  reg [SMP_BUS_W-1:0] nl_x_s2, nl_y_s2;
  wire [SMP_BUS_W-1:0] nl_x_store, nl_y_store;
  wire [SMP_BUS_W-1:0] nl_x_center, nl_y_center;

  always @(posedge clk) begin
    nl_x_s1 <= nl_x_port;
    nl_y_s1 <= nl_y_port;
    nl_x_s2 <= nl_x_s1;
    nl_y_s2 <= nl_y_s1;
  end

  // power and sample history
  wire [POWER_BUS_W-1:0] nl_power_s2;
  wire [POWER_BUS_W-1:0] nl_power_store;
  wire [POWER_BUS_W-1:0] nl_power_center;
  reg [SMOOTH_REACH*POWER_W-1:0] nl_power_tail;
  wire [POWER_EXT_W-1:0] nl_power_window;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_history
      reg [2*SMP_W-1:0] x_store, y_store;
      reg [2*SMP_W-1:0] x_center, y_center;
      reg [POWER_W-1:0] power_store, power_center;

      always @(posedge clk) begin
        if (nl_history_enable[lane]) begin
          x_store <= nl_x_s2[2*SMP_W*lane+:2*SMP_W];
          y_store <= nl_y_s2[2*SMP_W*lane+:2*SMP_W];
          x_center <= nl_x_store[2*SMP_W*lane+:2*SMP_W];
          y_center <= nl_y_store[2*SMP_W*lane+:2*SMP_W];
          power_store <= nl_power_s2[POWER_W*lane+:POWER_W];
          power_center <= nl_power_store[POWER_W*lane+:POWER_W];
        end
      end

      assign nl_x_store[2*SMP_W*lane+:2*SMP_W] = x_store;
      assign nl_y_store[2*SMP_W*lane+:2*SMP_W] = y_store;
      assign nl_x_center[2*SMP_W*lane+:2*SMP_W] = x_center;
      assign nl_y_center[2*SMP_W*lane+:2*SMP_W] = y_center;
      assign nl_power_store[POWER_W*lane+:POWER_W] = power_store;
      assign nl_power_center[POWER_W*lane+:POWER_W] = power_center;
    end
  endgenerate

  // the tail is zero until two words have been seen, because before that it holds data from before reset
  always @(posedge clk) begin
    if (nl_history_enable[0]) begin
      nl_power_tail <= nl_seen_two ?
          nl_power_center[POWER_BUS_W-1-:SMOOTH_REACH*POWER_W] : {SMOOTH_REACH * POWER_W{1'b0}};
    end
  end

  assign nl_power_window = {
    nl_power_store[0+:SMOOTH_REACH*POWER_W], nl_power_center, nl_power_tail
  };

  // one slice per lane, each reading the five powers around its own
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SETTINGS_W-1:0] settings = nl_settings_copy[SETTINGS_W*lane+:SETTINGS_W];

      ldb_dbp_nl_lane #(
          .LANES(LANES)
      ) u_lane (
          .clk            (clk),
          .nl_c0          (settings[0+:SMOOTH_COEF_W]),
          .nl_c1          (settings[SMOOTH_COEF_W+:SMOOTH_COEF_W]),
          .nl_c2          (settings[2*SMOOTH_COEF_W+:SMOOTH_COEF_W]),
          .nl_gamma       (settings[3*SMOOTH_COEF_W+:GAMMA_W]),
          .nl_taylor2     (settings[SETTINGS_W-1]),
          .nl_x_lane      (nl_x_port[2*SMP_W*lane+:2*SMP_W]),
          .nl_y_lane      (nl_y_port[2*SMP_W*lane+:2*SMP_W]),
          .nl_power_lane  (nl_power_s2[POWER_W*lane+:POWER_W]),
          .nl_power_window(nl_power_window[POWER_W*lane+:LANE_WINDOW_W]),
          .nl_x_center    (nl_x_center[2*SMP_W*lane+:2*SMP_W]),
          .nl_y_center    (nl_y_center[2*SMP_W*lane+:2*SMP_W]),
          .nl_x_lane_out  (nl_x_out[2*SMP_W*lane+:2*SMP_W]),
          .nl_y_lane_out  (nl_y_out[2*SMP_W*lane+:2*SMP_W])
      );
    end
  endgenerate

endmodule

`default_nettype wire
