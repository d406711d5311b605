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
  localparam integer RESP_W = MIMO_TAP_W + 5;
  localparam integer FILTER_W = 2 * MIMO_TAP_W * MIMO_NTAPS;
  localparam integer BINS = 3;

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire [MIMO_TAP_BUS_W-1:0] taps;
  input wire [15:0] cfg_mimo_sing;
  input wire [7:0] cfg_mimo_centre_thresh;
  output reg chk_late;
  output reg chk_early;
  output wire chk_singular;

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

  // response at DC at full width
  reg [8*RESP_W-1:0] chk_dc;
  genvar index;

  generate
    for (index = 0; index < 8; index = index + 1) begin : g_dc
      wire signed [SUM_W-1:0] sum = chk_sum_bus[SUM_W*index+:SUM_W];

      always @(posedge clk) begin
        if (advance) chk_dc[RESP_W*index+:RESP_W] <= {{(RESP_W - SUM_W) {sum[SUM_W-1]}}, sum};
      end
    end
  endgenerate

  // response at +1/8 and -1/8 of the sample rate, two valid words behind the DC bin
  wire [8*RESP_W-1:0] chk_plus, chk_minus;

  generate
    for (filter = 0; filter < MIMO_FILTERS; filter = filter + 1) begin : g_bin
      ldb_mimo_bin #(
          .LANES(LANES),
          .CONJ (0)
      ) u_plus (
          .clk     (clk),
          .advance (advance),
          .taps    (chk_snap[FILTER_W*filter+:FILTER_W]),
          .bin_resp(chk_plus[2*RESP_W*filter+:2*RESP_W])
      );

      ldb_mimo_bin #(
          .LANES(LANES),
          .CONJ (1)
      ) u_minus (
          .clk     (clk),
          .advance (advance),
          .taps    (chk_snap[FILTER_W*filter+:FILTER_W]),
          .bin_resp(chk_minus[2*RESP_W*filter+:2*RESP_W])
      );
    end
  endgenerate

  // one determinant test per bin, singular when any bin is, each on its own snapshot
  wire [8*RESP_W*BINS-1:0] chk_resp = {chk_minus, chk_plus, chk_dc};
  wire [BINS-1:0] chk_bin_singular;
  genvar bin;

  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_det
      ldb_mimo_det u_det (
          .clk          (clk),
          .rst_n        (rst_n),
          .advance      (advance),
          .resp         (chk_resp[8*RESP_W*bin+:8*RESP_W]),
          .cfg_mimo_sing(cfg_mimo_sing),
          .det_singular (chk_bin_singular[bin])
      );
    end
  endgenerate

  assign chk_singular = |chk_bin_singular;

  // decisions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_late  <= 1'b0;
      chk_early <= 1'b0;
    end else if (advance) begin
      chk_late  <= chk_moment_pos_c13 && chk_off_centre;
      chk_early <= chk_moment_neg_c13 && chk_off_centre;
    end
  end

endmodule

`default_nettype wire
