`default_nettype none

module ldb_cpr_est #(
    parameter integer LANES = 256
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [ 24*(LANES/2)-1:0] sym_in,
    input  wire [2*((LANES+63)/64)-1:0] format_s1,
    input  wire                     commit_now,
    input  wire [              7:0] term_shadow,
    input  wire                     valid_s5,
    input  wire                     same_s5,
    input  wire [              7:0] term_en_s5,
    input  wire                     valid_s13,
    input  wire                     valid_s18,
    input  wire [             15:0] slip_thresh,
    output wire [16*(LANES/16)-1:0] theta_s19,
    output wire [             15:0] theta_carry,
    output reg  [              4:0] slip_count_s15,
    output reg  [              8:0] increment_s16
);

  `include "ldb_params.vh"

  localparam integer GROUPS = SYMS / 8;
  localparam integer PHASES = 32;
  localparam integer DIST_W = 13;
  localparam integer GROUP_W = 16;
  localparam integer SUM_W = 19;
  localparam integer PAIR_W = 17;
  localparam integer STEP_W = 7;
  localparam integer PREFIX_LEVELS = 4;

  // format select, one copy per symbol
  // A single format register for all slicers missed the clock at 256 lanes on its fan-out
  // alone. The keep stops synthesis from joining the copies again.
  localparam integer FORMAT_SYMS = (SYMS < 32) ? SYMS : 32;

  (* keep *) reg [2*SYMS-1:0] format_s2;
  integer f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_s2 <= {SYMS{FMT_QPSK}};
    end else begin
      for (f = 0; f < SYMS; f = f + 1) format_s2[2*f+:2] <= format_s1[2*(f/FORMAT_SYMS)+:2];
    end
  end

  // distances, stage 4
  // The symbols enter one clock ahead of stage 0, and every slice holds its own copy of the
  // stage 0 register. Taken from a shared register with the port budget, the stage 1 products
  // missed the clock at 256 lanes.
  wire [PHASES*DIST_W-1:0] dist_s4[0:SYMS-1];

  genvar s, k, b, t, l;
  generate
    for (s = 0; s < SYMS; s = s + 1) begin : g_sym
      ldb_cpr_dist u_dist (
          .clk      (clk),
          .z_i      (sym_in[24*s+:12]),
          .z_q      (sym_in[24*s+12+:12]),
          .format_s2(format_s2[2*s+:2]),
          .dist_s4  (dist_s4[s])
      );
    end
  endgenerate

  // window settings, one copy per group
  // Each group keeps its own copy of the tags of the word held for look-ahead, loaded from
  // the stage 6 copies of the arriving word. commit_now reaches the copies one clock after the
  // tags, which is safe because it comes only while the unit holds no other valid word.
  localparam integer SETTING_W = 11;

  wire [SETTING_W*GROUPS-1:0] setting_s6;
  wire [7:0] term_next_s5 = commit_now ? term_shadow : term_en_s5;

  ldb_fanout #(
      .WIDTH (SETTING_W),
      .LEAVES(GROUPS),
      .DEPTH (1)
  ) u_setting_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({commit_now, same_s5, valid_s5, term_next_s5}),
      .dout (setting_s6)
  );

  wire [GROUPS-1:0] valid_s6;
  wire [GROUPS-1:0] next_en_s6;
  wire [GROUPS-1:0] commit_s6;
  wire [7:0] arriving_term_en_s6[0:GROUPS-1];

  // the middle groups reach neither the previous nor the next word
  wire unused_next_en = &next_en_s6;
  reg [7:0] term_en_s6[0:GROUPS-1];

  // only groups 0 to 2 reach back into the previous word
  localparam integer PREV_GROUPS = (GROUPS < 3) ? GROUPS : 3;
  reg [PREV_GROUPS-1:0] prev_en_s6;

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_setting
      assign {commit_s6[k], next_en_s6[k], valid_s6[k], arriving_term_en_s6[k]} =
          setting_s6[SETTING_W*k+:SETTING_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) term_en_s6[k] <= 8'd0;
        else if (valid_s6[k] || commit_s6[k]) term_en_s6[k] <= arriving_term_en_s6[k];
      end

      if (k < PREV_GROUPS) begin : g_prev
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) prev_en_s6[k] <= 1'b0;
          else if (valid_s6[k]) prev_en_s6[k] <= next_en_s6[k];
        end
      end
    end
  endgenerate

  // group sums, stages 5 and 6
  reg [GROUP_W-1:0] group_s6[0:GROUPS-1][0:PHASES-1];
  reg [GROUP_W-1:0] hist0[0:GROUPS-1][0:PHASES-1];
  reg [GROUP_W-1:0] hist1[0:GROUPS-1][0:PHASES-1];

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_group
      for (b = 0; b < PHASES; b = b + 1) begin : g_phase
        reg [DIST_W:0] pair_s5[0:3];
        integer p;

        always @(posedge clk) begin
          for (p = 0; p < 4; p = p + 1) begin
            pair_s5[p] <= {1'b0, dist_s4[8*k+2*p][DIST_W*b+:DIST_W]} +
                {1'b0, dist_s4[8*k+2*p+1][DIST_W*b+:DIST_W]};
          end
        end

        always @(posedge clk) begin
          group_s6[k][b] <= {2'b00, pair_s5[0]} + {2'b00, pair_s5[1]} + {2'b00, pair_s5[2]} +
              {2'b00, pair_s5[3]};
        end

        always @(posedge clk) begin
          if (valid_s6[k]) begin
            hist1[k][b] <= hist0[k][b];
            hist0[k][b] <= group_s6[k][b];
          end
        end
      end
    end
  endgenerate

  // window sums, stages 7 and 8
  wire [PHASES*SUM_W-1:0] window_s8[0:GROUPS-1];

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_window
      for (b = 0; b < PHASES; b = b + 1) begin : g_phase
        wire [GROUP_W-1:0] term[0:7];

        for (t = 0; t < 8; t = t + 1) begin : g_term
          localparam integer J = k + t - 3;
          if (J < 0 && J + GROUPS >= 0) begin : g_prev
            assign term[t] = (term_en_s6[k][t] && prev_en_s6[k]) ? hist1[J+GROUPS][b] : {GROUP_W{1'b0}};
          end else if (J >= 0 && J < GROUPS) begin : g_this
            assign term[t] = term_en_s6[k][t] ? hist0[J][b] : {GROUP_W{1'b0}};
          end else if (J >= GROUPS && J < 2 * GROUPS) begin : g_next
            assign term[t] = (term_en_s6[k][t] && next_en_s6[k]) ? group_s6[J-GROUPS][b] : {GROUP_W{1'b0}};
          end else begin : g_none
            assign term[t] = {GROUP_W{1'b0}};
          end
        end

        reg [PAIR_W-1:0] pair_s7[0:3];
        reg [SUM_W-1:0] sum_s8;
        integer p;

        always @(posedge clk) begin
          for (p = 0; p < 4; p = p + 1) begin
            pair_s7[p] <= {1'b0, term[2*p]} + {1'b0, term[2*p+1]};
          end
          sum_s8 <= {2'b00, pair_s7[0]} + {2'b00, pair_s7[1]} + {2'b00, pair_s7[2]} +
              {2'b00, pair_s7[3]};
        end

        assign window_s8[k][SUM_W*b+:SUM_W] = sum_s8;
      end
    end
  endgenerate

  // first phase index, stage 13
  wire [4:0] index_s13[0:GROUPS-1];

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_argmin
      ldb_cpr_argmin #(
          .SUM_W(SUM_W)
      ) u_argmin (
          .clk  (clk),
          .sums (window_s8[k]),
          .index(index_s13[k])
      );
    end
  endgenerate

  // wrapped steps, stage 14
  reg [4:0] index_last;
  reg [STEP_W-1:0] prefix[0:PREFIX_LEVELS][0:GROUPS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) index_last <= 5'd16;
    else if (valid_s13) index_last <= index_s13[GROUPS-1];
  end

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_step
      wire [4:0] index_before = (k == 0) ? index_last : index_s13[(k+GROUPS-1)%GROUPS];
      wire [4:0] step = index_s13[k] - index_before;

      // a step of 16 counts as -16
      always @(posedge clk) begin
        prefix[0][k] <= {{(STEP_W - 5) {step[4]}}, step};
      end
    end

    // prefix, stages 15 to 18
    for (l = 0; l < PREFIX_LEVELS; l = l + 1) begin : g_prefix
      for (k = 0; k < GROUPS; k = k + 1) begin : g_node
        always @(posedge clk) begin
          if (k >= (1 << l)) prefix[l+1][k] <= prefix[l][k] + prefix[l][k-(1<<l)];
          else prefix[l+1][k] <= prefix[l][k];
        end
      end
    end
  endgenerate

  // slip test at stage 14, count at stage 15
  reg index_seen;
  reg [GROUPS-1:0] slip_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) index_seen <= 1'b0;
    else if (valid_s13) index_seen <= 1'b1;
  end

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_slip
      wire [4:0] index_before = (k == 0) ? index_last : index_s13[(k+GROUPS-1)%GROUPS];
      wire [4:0] step = index_s13[k] - index_before;
      wire [4:0] magnitude = step[4] ? 5'd0 - step : step;

      // group 0 of the first word after reset steps from the reset index, which is no slip
      wire tested = (k != 0) || index_seen;

      always @(posedge clk) begin
        slip_s14[k] <= tested && ({2'b00, magnitude, 9'd0} >= slip_thresh);
      end
    end
  endgenerate

  // steps for the frequency increment, slips and the first step after reset left out
  localparam integer KEPT = 16;
  localparam integer QUAD_W = 7;

  reg [4:0] kept_s14[0:KEPT-1];

  generate
    for (k = 0; k < KEPT; k = k + 1) begin : g_kept
      if (k < GROUPS) begin : g_group
        wire [4:0] index_before = (k == 0) ? index_last : index_s13[(k+GROUPS-1)%GROUPS];
        wire [4:0] step = index_s13[k] - index_before;
        wire [4:0] magnitude = step[4] ? 5'd0 - step : step;
        wire tested = (k != 0) || index_seen;

        always @(posedge clk) begin
          kept_s14[k] <= (tested && ({2'b00, magnitude, 9'd0} < slip_thresh)) ? step : 5'd0;
        end
      end else begin : g_pad
        always @(posedge clk) begin
          kept_s14[k] <= 5'd0;
        end
      end
    end
  endgenerate

  // increment sums, four groups at stage 15, the polarization at stage 16
  reg [QUAD_W-1:0] quad_s15[0:3];
  integer q;

  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      quad_s15[q] <= extend_step(kept_s14[4*q]) + extend_step(kept_s14[4*q+1]) +
          extend_step(kept_s14[4*q+2]) + extend_step(kept_s14[4*q+3]);
    end
  end

  always @(posedge clk) begin
    increment_s16 <= extend_quad(quad_s15[0]) + extend_quad(quad_s15[1]) +
        extend_quad(quad_s15[2]) + extend_quad(quad_s15[3]);
  end

  function [QUAD_W-1:0] extend_step;
    input [4:0] value;
    begin
      extend_step = {{(QUAD_W - 5) {value[4]}}, value};
    end
  endfunction

  function [8:0] extend_quad;
    input [QUAD_W-1:0] value;
    begin
      extend_quad = {{(9 - QUAD_W) {value[QUAD_W-1]}}, value};
    end
  endfunction

  integer g;
  reg [4:0] slip_sum;

  always @(*) begin
    slip_sum = 5'd0;
    for (g = 0; g < GROUPS; g = g + 1) slip_sum = slip_sum + {4'd0, slip_s14[g]};
  end

  always @(posedge clk) begin
    slip_count_s15 <= slip_sum;
  end

  // group phases and carried phase, stage 19
  reg [15:0] carry;
  reg [15:0] theta [0:GROUPS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) carry <= 16'd0;
    else if (valid_s18) carry <= carry + {prefix[PREFIX_LEVELS][GROUPS-1], 9'd0};
  end

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_theta
      always @(posedge clk) begin
        theta[k] <= carry + {prefix[PREFIX_LEVELS][k], 9'd0};
      end
      assign theta_s19[16*k+:16] = theta[k];
    end
  endgenerate

  assign theta_carry = carry;

endmodule

`default_nettype wire
