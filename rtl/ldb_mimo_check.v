`default_nettype none

module ldb_mimo_check (
    clk,
    rst_n,
    advance,
    taps,
    cfg_mimo_sing,
    cfg_mimo_centre_thresh,
    chk_late,
    chk_early,
    chk_singular
);

  parameter integer LANES = 256;

  `include "ldb_params.vh"
  `include "ldb_mimo_params.vh"

  localparam integer SQUARE_W = 2 * MIMO_TAP_W - 1;
  localparam integer ENERGY_W = 17;
  localparam integer WEIGHT_W = ENERGY_W + 4;
  localparam integer TREE_LEVELS = 4;
  localparam integer TOTAL_W = ENERGY_W + 1 + TREE_LEVELS;
  localparam integer MOMENT_W = WEIGHT_W + TREE_LEVELS;
  localparam integer SUM_W = MIMO_TAP_W + TREE_LEVELS;
  localparam integer PROD_W = 2 * MIMO_TAP_W;
  localparam integer DET_W = PROD_W + 2;
  localparam integer POWER_W = PROD_W + 1;
  localparam integer NORM_W = 16;

  localparam signed [SUM_W-2:0] S_MAX = (1 << (NORM_W - 1)) - 1;
  localparam signed [SUM_W-2:0] S_MIN = -S_MAX;
  localparam signed [DET_W-13:0] D_MAX = (1 << (NORM_W - 1)) - 1;
  localparam signed [DET_W-13:0] D_MIN = -D_MAX;
  localparam [POWER_W-12:0] Q_MAX = (1 << NORM_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire [MIMO_TAP_BUS_W-1:0] taps;
  input wire [15:0] cfg_mimo_sing;
  input wire [7:0] cfg_mimo_centre_thresh;
  output reg chk_late;
  output reg chk_early;
  output reg chk_singular;

  // snapshot
  reg [MIMO_TAP_BUS_W-1:0] chk_snap;

  always @(posedge clk) begin
    if (advance) chk_snap <= taps;
  end

  // energy per tap position of xx and yy
  wire [MIMO_NTAPS*ENERGY_W-1:0] chk_energy_bus;
  wire [MIMO_NTAPS*WEIGHT_W-1:0] chk_weight_bus;
  genvar tap;

  generate
    for (tap = 0; tap < MIMO_NTAPS; tap = tap + 1) begin : g_energy
      localparam integer XX = tap;
      localparam integer YY = 3 * MIMO_NTAPS + tap;
      localparam integer OFFSET = tap - MIMO_CENTRE;

      wire signed [MIMO_TAP_W-1:0] xx_re = chk_snap[2*MIMO_TAP_W*XX+:MIMO_TAP_W];
      wire signed [MIMO_TAP_W-1:0] xx_im = chk_snap[2*MIMO_TAP_W*XX+MIMO_TAP_W+:MIMO_TAP_W];
      wire signed [MIMO_TAP_W-1:0] yy_re = chk_snap[2*MIMO_TAP_W*YY+:MIMO_TAP_W];
      wire signed [MIMO_TAP_W-1:0] yy_im = chk_snap[2*MIMO_TAP_W*YY+MIMO_TAP_W+:MIMO_TAP_W];
      reg [SQUARE_W-1:0] xx_re_sq, xx_im_sq, yy_re_sq, yy_im_sq;
      reg [SQUARE_W:0] xx_energy, yy_energy;
      reg [ENERGY_W-1:0] energy, energy_c5;
      reg signed [WEIGHT_W-1:0] weight;
      // the low half of the sum is dropped by design
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SQUARE_W+1:0] both = {1'b0, xx_energy} + {1'b0, yy_energy};
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [4:0] offset = OFFSET[4:0];

      always @(posedge clk) begin
        if (advance) begin
          xx_re_sq  <= xx_re * xx_re;
          xx_im_sq  <= xx_im * xx_im;
          yy_re_sq  <= yy_re * yy_re;
          yy_im_sq  <= yy_im * yy_im;

          xx_energy <= {1'b0, xx_re_sq} + {1'b0, xx_im_sq};
          yy_energy <= {1'b0, yy_re_sq} + {1'b0, yy_im_sq};

          energy    <= both[SQUARE_W+1-:ENERGY_W];

          weight    <= $signed({1'b0, energy}) * offset;
          energy_c5 <= energy;
        end
      end

      assign chk_energy_bus[ENERGY_W*tap+:ENERGY_W] = energy_c5;
      assign chk_weight_bus[WEIGHT_W*tap+:WEIGHT_W] = weight;
    end
  endgenerate

  // total energy and first moment
  wire [MIMO_NTAPS*(ENERGY_W+1)-1:0] chk_energy_signed;
  wire [TOTAL_W-1:0] chk_total;
  wire [MOMENT_W-1:0] chk_moment;

  generate
    for (tap = 0; tap < MIMO_NTAPS; tap = tap + 1) begin : g_extend
      assign chk_energy_signed[(ENERGY_W+1)*tap+:ENERGY_W+1] = {
        1'b0, chk_energy_bus[ENERGY_W*tap+:ENERGY_W]
      };
    end
  endgenerate

  ldb_mimo_tree #(
      .N     (MIMO_NTAPS),
      .IN_W  (ENERGY_W + 1),
      .LEVELS(TREE_LEVELS)
  ) u_total (
      .clk    (clk),
      .advance(advance),
      .terms  (chk_energy_signed),
      .half   ({TOTAL_W{1'b0}}),
      .sum    (chk_total)
  );

  ldb_mimo_tree #(
      .N     (MIMO_NTAPS),
      .IN_W  (WEIGHT_W),
      .LEVELS(TREE_LEVELS)
  ) u_moment (
      .clk    (clk),
      .advance(advance),
      .terms  (chk_weight_bus),
      .half   ({MOMENT_W{1'b0}}),
      .sum    (chk_moment)
  );

  // centering compare, timed to meet the singularity result
  reg [TOTAL_W-1:0] chk_total_c10, chk_total_c11, chk_total_c12;
  reg signed [MOMENT_W-1:0] chk_moment_c10, chk_moment_c11;
  reg [MOMENT_W-1:0] chk_moment_abs;
  reg chk_moment_pos_c12, chk_moment_neg_c12, chk_moment_pos_c13, chk_moment_neg_c13;
  reg [MOMENT_W+2:0] chk_moment_scaled;
  reg [TOTAL_W+7:0] chk_centre_limit;
  reg [7:0] chk_centre_thresh;

  always @(posedge clk) begin
    if (advance) begin
      chk_total_c10 <= chk_total;
      chk_moment_c10 <= chk_moment;
      chk_total_c11 <= chk_total_c10;
      chk_moment_c11 <= chk_moment_c10;

      // thresholds are registered a stage ahead of their multiplies, which missed the clock
      // behind the input delay
      chk_centre_thresh <= cfg_mimo_centre_thresh;
      chk_total_c12 <= chk_total_c11;
      chk_moment_abs <= chk_moment_c11[MOMENT_W-1] ? -chk_moment_c11 : chk_moment_c11;
      chk_moment_pos_c12 <= !chk_moment_c11[MOMENT_W-1] && (chk_moment_c11 != 0);
      chk_moment_neg_c12 <= chk_moment_c11[MOMENT_W-1];

      chk_centre_limit <= chk_total_c12 * chk_centre_thresh;
      chk_moment_scaled <= {chk_moment_abs, 3'b000};
      chk_moment_pos_c13 <= chk_moment_pos_c12;
      chk_moment_neg_c13 <= chk_moment_neg_c12;
    end
  end

  wire chk_off_centre = {{(TOTAL_W + 5 - MOMENT_W) {1'b0}}, chk_moment_scaled} > chk_centre_limit;

  // tap sums per filter and part
  wire [8*SUM_W-1:0] chk_sum_bus;
  genvar filter, part;

  generate
    for (filter = 0; filter < MIMO_FILTERS; filter = filter + 1) begin : g_sum_filter
      for (part = 0; part < 2; part = part + 1) begin : g_sum_part
        wire [MIMO_NTAPS*MIMO_TAP_W-1:0] terms;

        for (tap = 0; tap < MIMO_NTAPS; tap = tap + 1) begin : g_term
          localparam integer SLOT = filter * MIMO_NTAPS + tap;
          assign terms[MIMO_TAP_W*tap+:MIMO_TAP_W] =
              chk_snap[2*MIMO_TAP_W*SLOT+MIMO_TAP_W*part+:MIMO_TAP_W];
        end

        ldb_mimo_tree #(
            .N     (MIMO_NTAPS),
            .IN_W  (MIMO_TAP_W),
            .LEVELS(TREE_LEVELS)
        ) u_sum (
            .clk    (clk),
            .advance(advance),
            .terms  (terms),
            .half   ({SUM_W{1'b0}}),
            .sum    (chk_sum_bus[SUM_W*(2*filter+part)+:SUM_W])
        );
      end
    end
  endgenerate

  // response at DC, halved and limited to 16 bits
  reg signed [NORM_W-1:0] chk_dc[0:7];
  integer index;

  always @(posedge clk) begin
    if (advance) begin
      for (index = 0; index < 8; index = index + 1)
      chk_dc[index] <= limit_sum(chk_sum_bus[SUM_W*index+:SUM_W]);
    end
  end

  wire signed [NORM_W-1:0] dc_xx_re = chk_dc[0];
  wire signed [NORM_W-1:0] dc_xx_im = chk_dc[1];
  wire signed [NORM_W-1:0] dc_xy_re = chk_dc[2];
  wire signed [NORM_W-1:0] dc_xy_im = chk_dc[3];
  wire signed [NORM_W-1:0] dc_yx_re = chk_dc[4];
  wire signed [NORM_W-1:0] dc_yx_im = chk_dc[5];
  wire signed [NORM_W-1:0] dc_yy_re = chk_dc[6];
  wire signed [NORM_W-1:0] dc_yy_im = chk_dc[7];

  // determinant and row energies
  reg signed [PROD_W-1:0] chk_a_rr, chk_a_ii, chk_a_ri, chk_a_ir;
  reg signed [PROD_W-1:0] chk_b_rr, chk_b_ii, chk_b_ri, chk_b_ir;
  reg [PROD_W-1:0] chk_sq[0:7];
  reg signed [PROD_W:0] chk_a_re, chk_a_im, chk_b_re, chk_b_im;
  reg [PROD_W:0] chk_p_xx, chk_p_xy, chk_p_yx, chk_p_yy;
  reg signed [DET_W-1:0] chk_det_re, chk_det_im;
  reg [POWER_W:0] chk_p_x, chk_p_y;

  always @(posedge clk) begin
    if (advance) begin
      chk_a_rr <= dc_xx_re * dc_yy_re;
      chk_a_ii <= dc_xx_im * dc_yy_im;
      chk_a_ri <= dc_xx_re * dc_yy_im;
      chk_a_ir <= dc_xx_im * dc_yy_re;
      chk_b_rr <= dc_xy_re * dc_yx_re;
      chk_b_ii <= dc_xy_im * dc_yx_im;
      chk_b_ri <= dc_xy_re * dc_yx_im;
      chk_b_ir <= dc_xy_im * dc_yx_re;
      for (index = 0; index < 8; index = index + 1) chk_sq[index] <= chk_dc[index] * chk_dc[index];

      chk_a_re <= {chk_a_rr[PROD_W-1], chk_a_rr} - {chk_a_ii[PROD_W-1], chk_a_ii};
      chk_a_im <= {chk_a_ri[PROD_W-1], chk_a_ri} + {chk_a_ir[PROD_W-1], chk_a_ir};
      chk_b_re <= {chk_b_rr[PROD_W-1], chk_b_rr} - {chk_b_ii[PROD_W-1], chk_b_ii};
      chk_b_im <= {chk_b_ri[PROD_W-1], chk_b_ri} + {chk_b_ir[PROD_W-1], chk_b_ir};
      chk_p_xx <= {1'b0, chk_sq[0]} + {1'b0, chk_sq[1]};
      chk_p_xy <= {1'b0, chk_sq[2]} + {1'b0, chk_sq[3]};
      chk_p_yx <= {1'b0, chk_sq[4]} + {1'b0, chk_sq[5]};
      chk_p_yy <= {1'b0, chk_sq[6]} + {1'b0, chk_sq[7]};

      chk_det_re <= {chk_a_re[PROD_W], chk_a_re} - {chk_b_re[PROD_W], chk_b_re};
      chk_det_im <= {chk_a_im[PROD_W], chk_a_im} - {chk_b_im[PROD_W], chk_b_im};
      chk_p_x <= {1'b0, chk_p_xx} + {1'b0, chk_p_xy};
      chk_p_y <= {1'b0, chk_p_yx} + {1'b0, chk_p_yy};
    end
  end

  // scaled to 16 bits, then |det|^2 against the threshold times the energy product
  reg signed [NORM_W-1:0] chk_d_re, chk_d_im;
  reg [NORM_W-1:0] chk_q_x, chk_q_y;
  reg [2*NORM_W-1:0] chk_n_re, chk_n_im;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*NORM_W-1:0] chk_q_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2*NORM_W-1:0] chk_n, chk_n_c13, chk_sing_limit;
  reg [NORM_W-1:0] chk_q;
  reg [15:0] chk_sing_thresh;

  always @(posedge clk) begin
    if (advance) begin
      chk_d_re <= limit_det(chk_det_re);
      chk_d_im <= limit_det(chk_det_im);
      chk_q_x <= limit_power(chk_p_x);
      chk_q_y <= limit_power(chk_p_y);

      chk_n_re <= chk_d_re * chk_d_re;
      chk_n_im <= chk_d_im * chk_d_im;
      chk_q_prod <= chk_q_x * chk_q_y;

      chk_sing_thresh <= cfg_mimo_sing;
      chk_n <= chk_n_re + chk_n_im;
      chk_q <= chk_q_prod[2*NORM_W-1-:NORM_W];

      chk_n_c13 <= chk_n;
      chk_sing_limit <= chk_q * chk_sing_thresh;
    end
  end

  // decisions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_late <= 1'b0;
      chk_early <= 1'b0;
      chk_singular <= 1'b0;
    end else if (advance) begin
      chk_late <= chk_moment_pos_c13 && chk_off_centre;
      chk_early <= chk_moment_neg_c13 && chk_off_centre;
      chk_singular <= chk_n_c13 < chk_sing_limit;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function [NORM_W-1:0] limit_sum;
    input [SUM_W-1:0] value;
    reg signed [SUM_W-2:0] half;
    begin
      half = value[SUM_W-1:1];
      if (half > S_MAX) limit_sum = S_MAX[NORM_W-1:0];
      else if (half < S_MIN) limit_sum = S_MIN[NORM_W-1:0];
      else limit_sum = half[NORM_W-1:0];
    end
  endfunction

  function [NORM_W-1:0] limit_det;
    input [DET_W-1:0] value;
    reg signed [DET_W-13:0] scaled;
    begin
      scaled = value[DET_W-1:12];
      if (scaled > D_MAX) limit_det = D_MAX[NORM_W-1:0];
      else if (scaled < D_MIN) limit_det = D_MIN[NORM_W-1:0];
      else limit_det = scaled[NORM_W-1:0];
    end
  endfunction

  function [NORM_W-1:0] limit_power;
    input [POWER_W:0] value;
    begin
      if (value[POWER_W:12] > Q_MAX) limit_power = Q_MAX[NORM_W-1:0];
      else limit_power = value[NORM_W+11:12];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

`default_nettype wire
