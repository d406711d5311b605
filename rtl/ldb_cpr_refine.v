`default_nettype none

module ldb_cpr_refine #(
    parameter integer LANES = 256
) (
    input  wire                     clk,
    input  wire [16*(LANES/16)-1:0] theta_s19,
    input  wire [ 24*(LANES/2)-1:0] z_s20,
    input  wire [ 24*(LANES/2)-1:0] y_s23,
    input  wire                     valid_s28,
    input  wire [              7:0] term_en_s28,
    input  wire                     prev_en_s28,
    input  wire                     next_en_s28,
    input  wire                     refine_s43,
    output wire [16*(LANES/16)-1:0] phase_s44
);

  localparam integer SYMS = LANES / 2;
  localparam integer GROUPS = SYMS / 8;
  localparam integer SYM_BUS_W = 24 * SYMS;
  localparam integer LEVEL_PROD_W = 16;
  localparam integer P_W = 17;
  localparam integer PAIR_W = 18;
  localparam integer GROUP_W = 19;
  localparam integer WINDOW_PAIR_W = 20;
  localparam integer SUM_W = 22;
  localparam integer THETA_FIRST = 20;
  localparam integer THETA_HELD = 28;
  localparam integer THETA_LAST = 43;

  // input symbols wait for the first-pass decisions
  reg [SYM_BUS_W-1:0] z_s21;
  reg [SYM_BUS_W-1:0] z_s22;
  reg [SYM_BUS_W-1:0] z_s23;
  reg [SYM_BUS_W-1:0] z_s24;

  always @(posedge clk) begin
    z_s21 <= z_s20;
    z_s22 <= z_s21;
    z_s23 <= z_s22;
    z_s24 <= z_s23;
  end

  // products with the conjugate decisions, stages 24 to 26
  wire signed [P_W-1:0] p_i_s26[0:SYMS-1];
  wire signed [P_W-1:0] p_q_s26[0:SYMS-1];

  genvar s, k, t, n;
  generate
    for (s = 0; s < SYMS; s = s + 1) begin : g_sym
      wire signed [3:0] floor_i = y_s23[24*s+8+:4];
      wire signed [3:0] floor_q = y_s23[24*s+20+:4];
      wire [15:0] unused_fraction = {y_s23[24*s+12+:8], y_s23[24*s+:8]};

      // 64QAM level 2*clamp(y >>> 8, -4, 3) + 1
      reg signed [3:0] level_i_s24;
      reg signed [3:0] level_q_s24;

      always @(posedge clk) begin
        if (floor_i < -4) level_i_s24 <= -4'sd7;
        else if (floor_i > 3) level_i_s24 <= 4'sd7;
        else level_i_s24 <= {floor_i[2:0], 1'b1};

        if (floor_q < -4) level_q_s24 <= -4'sd7;
        else if (floor_q > 3) level_q_s24 <= 4'sd7;
        else level_q_s24 <= {floor_q[2:0], 1'b1};
      end

      wire signed [11:0] z_i = z_s24[24*s+:12];
      wire signed [11:0] z_q = z_s24[24*s+12+:12];

      reg signed [LEVEL_PROD_W-1:0] ii_s25;
      reg signed [LEVEL_PROD_W-1:0] qq_s25;
      reg signed [LEVEL_PROD_W-1:0] qi_s25;
      reg signed [LEVEL_PROD_W-1:0] iq_s25;

      always @(posedge clk) begin
        ii_s25 <= z_i * level_i_s24;
        qq_s25 <= z_q * level_q_s24;
        qi_s25 <= z_q * level_i_s24;
        iq_s25 <= z_i * level_q_s24;
      end

      reg signed [P_W-1:0] p_i;
      reg signed [P_W-1:0] p_q;

      always @(posedge clk) begin
        p_i <= {ii_s25[LEVEL_PROD_W-1], ii_s25} + {qq_s25[LEVEL_PROD_W-1], qq_s25};
        p_q <= {qi_s25[LEVEL_PROD_W-1], qi_s25} - {iq_s25[LEVEL_PROD_W-1], iq_s25};
      end

      assign p_i_s26[s] = p_i;
      assign p_q_s26[s] = p_q;
    end
  endgenerate

  // group sums, stages 27 and 28, of the arriving word, the held word and the word before it
  reg signed [GROUP_W-1:0] group_i_s28[0:GROUPS-1];
  reg signed [GROUP_W-1:0] group_q_s28[0:GROUPS-1];
  reg signed [GROUP_W-1:0] held_i[0:GROUPS-1];
  reg signed [GROUP_W-1:0] held_q[0:GROUPS-1];
  reg signed [GROUP_W-1:0] hist_i[0:GROUPS-1];
  reg signed [GROUP_W-1:0] hist_q[0:GROUPS-1];

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_group
      reg signed [PAIR_W-1:0] pair_i_s27[0:3];
      reg signed [PAIR_W-1:0] pair_q_s27[0:3];
      integer p;

      always @(posedge clk) begin
        for (p = 0; p < 4; p = p + 1) begin
          pair_i_s27[p] <= {p_i_s26[8*k+2*p][P_W-1], p_i_s26[8*k+2*p]} +
              {p_i_s26[8*k+2*p+1][P_W-1], p_i_s26[8*k+2*p+1]};
          pair_q_s27[p] <= {p_q_s26[8*k+2*p][P_W-1], p_q_s26[8*k+2*p]} +
              {p_q_s26[8*k+2*p+1][P_W-1], p_q_s26[8*k+2*p+1]};
        end
      end

      always @(posedge clk) begin
        group_i_s28[k] <= {{1{pair_i_s27[0][PAIR_W-1]}}, pair_i_s27[0]} +
            {{1{pair_i_s27[1][PAIR_W-1]}}, pair_i_s27[1]} +
            {{1{pair_i_s27[2][PAIR_W-1]}}, pair_i_s27[2]} +
            {{1{pair_i_s27[3][PAIR_W-1]}}, pair_i_s27[3]};
        group_q_s28[k] <= {{1{pair_q_s27[0][PAIR_W-1]}}, pair_q_s27[0]} +
            {{1{pair_q_s27[1][PAIR_W-1]}}, pair_q_s27[1]} +
            {{1{pair_q_s27[2][PAIR_W-1]}}, pair_q_s27[2]} +
            {{1{pair_q_s27[3][PAIR_W-1]}}, pair_q_s27[3]};
      end

      always @(posedge clk) begin
        if (valid_s28) begin
          held_i[k] <= group_i_s28[k];
          held_q[k] <= group_q_s28[k];
          hist_i[k] <= held_i[k];
          hist_q[k] <= held_q[k];
        end
      end
    end
  endgenerate

  // first-pass phases wait for the angles, with the held word in between
  reg [16*GROUPS-1:0] theta[THETA_FIRST:THETA_LAST];
  reg [16*GROUPS-1:0] theta_held;

  always @(posedge clk) begin
    theta[THETA_FIRST] <= theta_s19;
    if (valid_s28) theta_held <= theta[THETA_HELD];
    theta[THETA_HELD+1] <= theta_held;
  end

  generate
    for (n = THETA_FIRST + 1; n <= THETA_LAST; n = n + 1) begin : g_theta
      if (n != THETA_HELD + 1) begin : g_step
        always @(posedge clk) begin
          theta[n] <= theta[n-1];
        end
      end
    end
  endgenerate

  // refinement sums of the held word, stages 29 and 30
  // the last offset lies beyond the next word at LANES = 32 and below
  wire unused_last_term = term_en_s28[7];

  wire [15:0] difference_s43[0:GROUPS-1];

  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_window
      wire signed [GROUP_W-1:0] term_i[0:7];
      wire signed [GROUP_W-1:0] term_q[0:7];

      for (t = 0; t < 8; t = t + 1) begin : g_term
        localparam integer J = k + t - 3;
        if (J < 0 && J + GROUPS >= 0) begin : g_prev
          assign term_i[t] = (term_en_s28[t] && prev_en_s28) ? hist_i[J+GROUPS] : {GROUP_W{1'b0}};
          assign term_q[t] = (term_en_s28[t] && prev_en_s28) ? hist_q[J+GROUPS] : {GROUP_W{1'b0}};
        end else if (J >= 0 && J < GROUPS) begin : g_this
          assign term_i[t] = term_en_s28[t] ? held_i[J] : {GROUP_W{1'b0}};
          assign term_q[t] = term_en_s28[t] ? held_q[J] : {GROUP_W{1'b0}};
        end else if (J >= GROUPS && J < 2 * GROUPS) begin : g_next
          assign term_i[t] = (term_en_s28[t] && next_en_s28) ? group_i_s28[J-GROUPS] : {GROUP_W{1'b0}};
          assign term_q[t] = (term_en_s28[t] && next_en_s28) ? group_q_s28[J-GROUPS] : {GROUP_W{1'b0}};
        end else begin : g_none
          assign term_i[t] = {GROUP_W{1'b0}};
          assign term_q[t] = {GROUP_W{1'b0}};
        end
      end

      reg signed [WINDOW_PAIR_W-1:0] pair_i_s29[0:3];
      reg signed [WINDOW_PAIR_W-1:0] pair_q_s29[0:3];
      reg signed [SUM_W-1:0] sum_i_s30;
      reg signed [SUM_W-1:0] sum_q_s30;
      integer p;

      always @(posedge clk) begin
        for (p = 0; p < 4; p = p + 1) begin
          pair_i_s29[p] <= {term_i[2*p][GROUP_W-1], term_i[2*p]} +
              {term_i[2*p+1][GROUP_W-1], term_i[2*p+1]};
          pair_q_s29[p] <= {term_q[2*p][GROUP_W-1], term_q[2*p]} +
              {term_q[2*p+1][GROUP_W-1], term_q[2*p+1]};
        end
        sum_i_s30 <= {{2{pair_i_s29[0][WINDOW_PAIR_W-1]}}, pair_i_s29[0]} +
            {{2{pair_i_s29[1][WINDOW_PAIR_W-1]}}, pair_i_s29[1]} +
            {{2{pair_i_s29[2][WINDOW_PAIR_W-1]}}, pair_i_s29[2]} +
            {{2{pair_i_s29[3][WINDOW_PAIR_W-1]}}, pair_i_s29[3]};
        sum_q_s30 <= {{2{pair_q_s29[0][WINDOW_PAIR_W-1]}}, pair_q_s29[0]} +
            {{2{pair_q_s29[1][WINDOW_PAIR_W-1]}}, pair_q_s29[1]} +
            {{2{pair_q_s29[2][WINDOW_PAIR_W-1]}}, pair_q_s29[2]} +
            {{2{pair_q_s29[3][WINDOW_PAIR_W-1]}}, pair_q_s29[3]};
      end

      // angle of the sum less theta, stages 31 to 43
      ldb_cpr_cordic #(
          .IN_W(SUM_W)
      ) u_cordic (
          .clk      (clk),
          .re_s0    (sum_i_s30),
          .im_s0    (sum_q_s30),
          .start_s0 (16'd0 - theta[30][16*k+:16]),
          .angle_s13(difference_s43[k])
      );
    end
  endgenerate

  // refined phase in the eighth of a turn around theta, stage 44
  generate
    for (k = 0; k < GROUPS; k = k + 1) begin : g_phase
      wire [15:0] theta_s43 = theta[THETA_LAST][16*k+:16];
      wire [15:0] difference = difference_s43[k];
      wire [ 1:0] unused_turns = difference[15:14];
      reg  [15:0] phase_r;

      always @(posedge clk) begin
        if (refine_s43) phase_r <= theta_s43 + {{2{difference[13]}}, difference[13:0]};
        else phase_r <= theta_s43;
      end

      assign phase_s44[16*k+:16] = phase_r;
    end
  endgenerate

endmodule

`default_nettype wire
