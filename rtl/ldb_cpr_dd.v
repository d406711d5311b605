`default_nettype none

module ldb_cpr_dd #(
    parameter integer UPD       = 16,
    parameter integer ROT_W     = 13,
    parameter integer ROT_SHIFT = 11
) (
    input  wire                      clk,
    input  wire [               1:0] format_s0,
    input  wire [        24*UPD-1:0] sym_s0,
    input  wire [28*((UPD+7)/8)-1:0] angle_s0,
    input  wire [   2*ROT_W*UPD-1:0] rot_s0,
    output wire [        24*UPD-1:0] err_s6
);

  localparam integer TAB_W = 13;
  localparam integer EPS_W = 13;
  localparam integer ANGLE_W = 2 + 2 * TAB_W;
  localparam integer PROD_W = EPS_W + TAB_W;
  localparam integer ROT_PROD_W = EPS_W + ROT_W;
  localparam integer LOW_W = ROT_W / 2;
  localparam integer HALF_PROD_W = EPS_W + ROT_W - LOW_W + 1;
  localparam integer FINE_HALF_W = EPS_W + TAB_W - LOW_W + 1;

  function automatic signed [PROD_W:0] join_fine(input signed [FINE_HALF_W-1:0] high,
                                                 input signed [FINE_HALF_W-1:0] low);
    join_fine = {high, {LOW_W{1'b0}}} + {{LOW_W{low[FINE_HALF_W-1]}}, low};
  endfunction

  function automatic signed [ROT_PROD_W:0] join_halves(input signed [HALF_PROD_W-1:0] high,
                                                       input signed [HALF_PROD_W-1:0] low);
    join_halves = {high, {LOW_W{1'b0}}} + {{LOW_W{low[HALF_PROD_W-1]}}, low};
  endfunction

  reg [2*ROT_W*UPD-1:0] rot_s1;
  reg [2*ROT_W*UPD-1:0] rot_s2;
  reg [2*ROT_W*UPD-1:0] rot_s3;
  reg [2*ROT_W*UPD-1:0] rot_s4;

  always @(posedge clk) begin
    rot_s1 <= rot_s0;
    rot_s2 <= rot_s1;
    rot_s3 <= rot_s2;
    rot_s4 <= rot_s3;
  end

  genvar u;
  generate
    for (u = 0; u < UPD; u = u + 1) begin : g_upd
      localparam integer K = u / 8;

      wire signed [11:0] y_i = sym_s0[24*u+:12];
      wire signed [11:0] y_q = sym_s0[24*u+12+:12];
      wire signed [12:0] slice_err_i;
      wire signed [12:0] slice_err_q;

      ldb_cpr_slice #(
          .IN_W(12)
      ) u_slice_i (
          .format(format_s0),
          .value (y_i),
          .error (slice_err_i)
      );

      ldb_cpr_slice #(
          .IN_W(12)
      ) u_slice_q (
          .format(format_s0),
          .value (y_q),
          .error (slice_err_q)
      );

      // error against the decision
      reg signed [EPS_W-1:0] eps_i_s1;
      reg signed [EPS_W-1:0] eps_q_s1;
      reg [ANGLE_W-1:0] angle_s1;
      reg [2*TAB_W-1:0] table_s2;

      always @(posedge clk) begin
        eps_i_s1 <= -slice_err_i;
        eps_q_s1 <= -slice_err_q;
        angle_s1 <= angle_s0[ANGLE_W*K+:ANGLE_W];
        table_s2 <= angle_s1[2*TAB_W-1:0];
      end

      // quadrant turn by j^q
      reg signed [EPS_W-1:0] r_i_s2;
      reg signed [EPS_W-1:0] r_q_s2;
      wire [1:0] quadrant_s1 = angle_s1[ANGLE_W-1-:2];

      always @(posedge clk) begin
        case (quadrant_s1)
          2'd1: begin
            r_i_s2 <= -eps_q_s1;
            r_q_s2 <= eps_i_s1;
          end
          2'd2: begin
            r_i_s2 <= -eps_i_s1;
            r_q_s2 <= -eps_q_s1;
          end
          2'd3: begin
            r_i_s2 <= eps_q_s1;
            r_q_s2 <= -eps_i_s1;
          end
          default: begin
            r_i_s2 <= eps_i_s1;
            r_q_s2 <= eps_q_s1;
          end
        endcase
      end

      // conjugate fine rotation
      // The table values are split at bit LOW_W as the FOE values are below, and the halves are
      // added with the rounding in the next stage, because one table word drives the products
      // of eight lanes and a whole 13 x 13 product after that fan-out misses the clock.
      wire signed [TAB_W-1:0] cos_s2 = table_s2[2*TAB_W-1-:TAB_W];
      wire signed [TAB_W-1:0] sin_s2 = table_s2[TAB_W-1:0];
      wire signed [TAB_W-LOW_W-1:0] table_cos_high = cos_s2[TAB_W-1:LOW_W];
      wire signed [TAB_W-LOW_W-1:0] table_sin_high = sin_s2[TAB_W-1:LOW_W];
      wire signed [LOW_W:0] table_cos_low = {1'b0, cos_s2[LOW_W-1:0]};
      wire signed [LOW_W:0] table_sin_low = {1'b0, sin_s2[LOW_W-1:0]};

      reg signed [FINE_HALF_W-1:0] ic_high_s3;
      reg signed [FINE_HALF_W-1:0] ic_low_s3;
      reg signed [FINE_HALF_W-1:0] qs_high_s3;
      reg signed [FINE_HALF_W-1:0] qs_low_s3;
      reg signed [FINE_HALF_W-1:0] qc_high_s3;
      reg signed [FINE_HALF_W-1:0] qc_low_s3;
      reg signed [FINE_HALF_W-1:0] is_high_s3;
      reg signed [FINE_HALF_W-1:0] is_low_s3;

      always @(posedge clk) begin
        ic_high_s3 <= r_i_s2 * table_cos_high;
        ic_low_s3  <= r_i_s2 * table_cos_low;
        qs_high_s3 <= r_q_s2 * table_sin_high;
        qs_low_s3  <= r_q_s2 * table_sin_low;
        qc_high_s3 <= r_q_s2 * table_cos_high;
        qc_low_s3  <= r_q_s2 * table_cos_low;
        is_high_s3 <= r_i_s2 * table_sin_high;
        is_low_s3  <= r_i_s2 * table_sin_low;
      end

      wire signed [ PROD_W:0] ic_fine = join_fine(ic_high_s3, ic_low_s3);
      wire signed [ PROD_W:0] qs_fine = join_fine(qs_high_s3, qs_low_s3);
      wire signed [ PROD_W:0] qc_fine = join_fine(qc_high_s3, qc_low_s3);
      wire signed [ PROD_W:0] is_fine = join_fine(is_high_s3, is_low_s3);
      wire signed [ PROD_W:0] fine_i = ic_fine - qs_fine;
      wire signed [ PROD_W:0] fine_q = qc_fine + is_fine;
      wire signed [EPS_W-1:0] w_i;
      wire signed [EPS_W-1:0] w_q;

      ldb_round_sat #(
          .IN_W (PROD_W + 1),
          .SHIFT(11),
          .OUT_W(EPS_W)
      ) u_round_fine_i (
          .din (fine_i),
          .dout(w_i)
      );

      ldb_round_sat #(
          .IN_W (PROD_W + 1),
          .SHIFT(11),
          .OUT_W(EPS_W)
      ) u_round_fine_q (
          .din (fine_q),
          .dout(w_q)
      );

      reg signed [EPS_W-1:0] w_i_s4;
      reg signed [EPS_W-1:0] w_q_s4;

      always @(posedge clk) begin
        w_i_s4 <= w_i;
        w_q_s4 <= w_q;
      end

      // conjugate FOE rotation
      wire signed [ROT_W-1:0] foe_cos = rot_s4[2*ROT_W*u+:ROT_W];
      wire signed [ROT_W-1:0] foe_sin = rot_s4[2*ROT_W*u+ROT_W+:ROT_W];

      // Each product is split at bit LOW_W of the FOE value and the halves are added in the
      // next stage, because a whole 13 x 13 product misses the clock in this stage.
      wire signed [ROT_W-LOW_W-1:0] cos_high = foe_cos[ROT_W-1:LOW_W];
      wire signed [ROT_W-LOW_W-1:0] sin_high = foe_sin[ROT_W-1:LOW_W];
      wire signed [LOW_W:0] cos_low = {1'b0, foe_cos[LOW_W-1:0]};
      wire signed [LOW_W:0] sin_low = {1'b0, foe_sin[LOW_W-1:0]};

      reg signed [HALF_PROD_W-1:0] ic_high_s5;
      reg signed [HALF_PROD_W-1:0] ic_low_s5;
      reg signed [HALF_PROD_W-1:0] qs_high_s5;
      reg signed [HALF_PROD_W-1:0] qs_low_s5;
      reg signed [HALF_PROD_W-1:0] qc_high_s5;
      reg signed [HALF_PROD_W-1:0] qc_low_s5;
      reg signed [HALF_PROD_W-1:0] is_high_s5;
      reg signed [HALF_PROD_W-1:0] is_low_s5;

      always @(posedge clk) begin
        ic_high_s5 <= w_i_s4 * cos_high;
        ic_low_s5  <= w_i_s4 * cos_low;
        qs_high_s5 <= w_q_s4 * sin_high;
        qs_low_s5  <= w_q_s4 * sin_low;
        qc_high_s5 <= w_q_s4 * cos_high;
        qc_low_s5  <= w_q_s4 * cos_low;
        is_high_s5 <= w_i_s4 * sin_high;
        is_low_s5  <= w_i_s4 * sin_low;
      end

      wire signed [ROT_PROD_W:0] ic = join_halves(ic_high_s5, ic_low_s5);
      wire signed [ROT_PROD_W:0] qs = join_halves(qs_high_s5, qs_low_s5);
      wire signed [ROT_PROD_W:0] qc = join_halves(qc_high_s5, qc_low_s5);
      wire signed [ROT_PROD_W:0] is = join_halves(is_high_s5, is_low_s5);
      wire signed [ROT_PROD_W:0] foe_i = ic - qs;
      wire signed [ROT_PROD_W:0] foe_q = qc + is;
      wire signed [11:0] err_i;
      wire signed [11:0] err_q;

      ldb_round_sat #(
          .IN_W (ROT_PROD_W + 1),
          .SHIFT(ROT_SHIFT),
          .OUT_W(12)
      ) u_round_foe_i (
          .din (foe_i),
          .dout(err_i)
      );

      ldb_round_sat #(
          .IN_W (ROT_PROD_W + 1),
          .SHIFT(ROT_SHIFT),
          .OUT_W(12)
      ) u_round_foe_q (
          .din (foe_q),
          .dout(err_q)
      );

      reg signed [11:0] err_i_s6;
      reg signed [11:0] err_q_s6;

      always @(posedge clk) begin
        err_i_s6 <= err_i;
        err_q_s6 <= err_q;
      end

      assign err_s6[24*u+:12]    = err_i_s6;
      assign err_s6[24*u+12+:12] = err_q_s6;
    end
  endgenerate

endmodule

`default_nettype wire
