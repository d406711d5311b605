`default_nettype none

module ldb_cpr #(
    parameter integer LANES     = 256,
    parameter integer UPD       = (LANES / 4 < 16) ? LANES / 4 : 16,
    parameter integer ROT_W     = 13,
    parameter integer ROT_SHIFT = 11
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    commit_now,
    input  wire [             2:0] sh_cpr_win,
    input  wire [             1:0] sh_format,
    input  wire                    cfg_eff_cpr_en,
    input  wire [24*(LANES/2)-1:0] cpr_x_in,
    input  wire [24*(LANES/2)-1:0] cpr_y_in,
    input  wire [ 2*ROT_W*UPD-1:0] cpr_rot_in,
    input  wire                    cpr_valid_in,
    input  wire                    cpr_token_in,
    output wire [24*(LANES/2)-1:0] cpr_x_out,
    output wire [24*(LANES/2)-1:0] cpr_y_out,
    output wire                    cpr_valid_out,
    output wire                    cpr_token_out,
    output wire [      24*UPD-1:0] cpr_err_x,
    output wire [      24*UPD-1:0] cpr_err_y,
    output wire                    cpr_err_valid,
    output wire [            15:0] st_cpr_phase_x,
    output wire [            15:0] st_cpr_phase_y,
    input  wire [            15:0] cfg_cpr_slip,
    output wire [             8:0] inc_slip_x,
    output wire [             8:0] inc_slip_y
);

  `include "ldb_params.vh"

  localparam integer GROUPS = SYMS / 8;
  localparam integer WINDOW_MAX = LANES / 8;
  localparam integer ROT_BUS_W = 2 * ROT_W * UPD;
  localparam integer FIRST_LINE_W = 2 * SYM_BUS_W;
  localparam integer FIRST_LINE_DEPTH = 32;
  localparam integer FIRST_ADDR_W = 5;
  localparam integer LINE_W = 2 * SYM_BUS_W + ROT_BUS_W;
  localparam integer LINE_DEPTH = 64;
  localparam integer ADDR_W = 6;
  localparam integer ANGLE_W = 28;
  localparam integer UPD_GROUPS = (UPD + 7) / 8;

  // stage numbers of the tag pipeline
  localparam integer ST_GROUP = 6;
  localparam integer ST_INDEX = 13;
  localparam integer ST_PREFIX = 18;
  localparam integer ST_SLIP = 15;
  localparam integer ST_READ = 19;
  localparam integer ST_HISTORY = 28;
  localparam integer ST_CHOICE = 43;
  localparam integer ST_READ_OUT = 44;
  localparam integer ST_OUT = 48;
  localparam integer ST_ERR = 54;

  // input register
  reg [SYM_BUS_W-1:0] x_s0;
  reg [SYM_BUS_W-1:0] y_s0;
  reg [ROT_BUS_W-1:0] rot_s0;
  reg valid_s0;
  reg token_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      token_s0 <= 1'b0;
    end else begin
      valid_s0 <= cpr_valid_in;
      token_s0 <= cpr_valid_in && cpr_token_in && !commit_now;
    end
  end

  always @(posedge clk) begin
    x_s0   <= cpr_x_in;
    y_s0   <= cpr_y_in;
    rot_s0 <= cpr_rot_in;
  end

  // input side format and delay-line address
  reg [1:0] format_active;
  reg [ADDR_W-1:0] write_addr;
  wire [1:0] format_in = token_s0 ? sh_format : format_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_active <= FMT_QPSK;
      write_addr <= {ADDR_W{1'b0}};
    end else begin
      if (commit_now || (valid_s0 && token_s0)) format_active <= sh_format;
      if (valid_s0) write_addr <= write_addr + 1'b1;
    end
  end

  // tags of the input word, stages 1 to 6
  reg [ST_GROUP:1] in_valid;
  reg [ST_GROUP:1] in_token;
  reg [1:0] in_format[1:ST_GROUP];
  reg [ADDR_W-1:0] in_addr[1:ST_GROUP];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= {ST_GROUP{1'b0}};
      in_token <= {ST_GROUP{1'b0}};
      for (i = 1; i <= ST_GROUP; i = i + 1) begin
        in_format[i] <= FMT_QPSK;
        in_addr[i]   <= {ADDR_W{1'b0}};
      end
    end else begin
      in_valid[1]  <= valid_s0;
      in_token[1]  <= valid_s0 && token_s0 && !commit_now;
      in_format[1] <= format_in;
      in_addr[1]   <= write_addr;
      for (i = 2; i <= ST_GROUP; i = i + 1) begin
        in_valid[i]  <= in_valid[i-1];
        in_token[i]  <= in_token[i-1] && !commit_now;
        in_format[i] <= in_format[i-1];
        in_addr[i]   <= in_addr[i-1];
      end
    end
  end

  // word history at the group stage
  reg held_present;
  reg held_token;
  reg [1:0] held_format;
  reg [ADDR_W-1:0] held_addr;
  reg prev_present;
  reg [1:0] prev_format;
  reg [2:0] window_active;

  wire group_valid = in_valid[ST_GROUP];
  wire [2:0] window_m1 = held_token ? sh_cpr_win : window_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_present <= 1'b0;
      held_token <= 1'b0;
      held_format <= FMT_QPSK;
      held_addr <= {ADDR_W{1'b0}};
      prev_present <= 1'b0;
      prev_format <= FMT_QPSK;
      window_active <= 3'd7;
    end else begin
      if (group_valid) begin
        prev_present <= held_present;
        prev_format <= held_format;
        held_present <= 1'b1;
        held_token <= in_token[ST_GROUP] && !commit_now;
        held_format <= in_format[ST_GROUP];
        held_addr <= in_addr[ST_GROUP];
      end else if (commit_now) begin
        held_token <= 1'b0;
      end

      if (commit_now || (group_valid && held_present && held_token)) window_active <= sh_cpr_win;
    end
  end

  // window terms at offsets -3 to 4 around each group
  integer window_m;
  integer window_lo;
  integer t;
  reg [7:0] term_en;

  always @(*) begin
    window_m = {29'd0, window_m1} + 1;
    if (window_m > WINDOW_MAX) window_m = WINDOW_MAX;
    window_lo = -((window_m - 1) >>> 1);
    for (t = 0; t < 8; t = t + 1) begin
      term_en[t] = (t - 3 >= window_lo) && (t - 3 <= window_lo + window_m - 1);
    end
  end

  wire prev_en = prev_present && (prev_format == held_format);
  wire next_en = (in_format[ST_GROUP] == held_format);

  // tags of the output word, stages 7 to 54
  reg [ST_ERR:ST_GROUP+1] out_valid;
  reg [ST_ERR:ST_GROUP+1] out_token;
  reg [1:0] out_format[ST_GROUP+1:ST_ERR];
  reg [ADDR_W-1:0] out_addr[ST_GROUP+1:ST_READ_OUT];
  reg [7:0] out_term_en[ST_GROUP+1:ST_HISTORY];
  reg [ST_HISTORY:ST_GROUP+1] out_prev_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= {(ST_ERR - ST_GROUP) {1'b0}};
      out_token   <= {(ST_ERR - ST_GROUP) {1'b0}};
      out_prev_en <= {(ST_HISTORY - ST_GROUP) {1'b0}};
      for (i = ST_GROUP + 1; i <= ST_ERR; i = i + 1) out_format[i] <= FMT_QPSK;
      for (i = ST_GROUP + 1; i <= ST_READ_OUT; i = i + 1) out_addr[i] <= {ADDR_W{1'b0}};
      for (i = ST_GROUP + 1; i <= ST_HISTORY; i = i + 1) out_term_en[i] <= 8'd0;
    end else begin
      out_valid[ST_GROUP+1]   <= group_valid && held_present;
      out_token[ST_GROUP+1]   <= group_valid && held_present && held_token && !commit_now;
      out_format[ST_GROUP+1]  <= held_format;
      out_addr[ST_GROUP+1]    <= held_addr;
      out_term_en[ST_GROUP+1] <= term_en;
      out_prev_en[ST_GROUP+1] <= prev_en;
      for (i = ST_GROUP + 2; i <= ST_ERR; i = i + 1) begin
        out_valid[i]  <= out_valid[i-1];
        out_token[i]  <= out_token[i-1] && !commit_now;
        out_format[i] <= out_format[i-1];
      end
      for (i = ST_GROUP + 2; i <= ST_READ_OUT; i = i + 1) out_addr[i] <= out_addr[i-1];
      for (i = ST_GROUP + 2; i <= ST_HISTORY; i = i + 1) begin
        out_term_en[i] <= out_term_en[i-1];
        out_prev_en[i] <= out_prev_en[i-1];
      end
    end
  end

  // phase estimates and slips
  wire [16*GROUPS-1:0] theta_x;
  wire [16*GROUPS-1:0] theta_y;
  wire [4:0] slip_count_x;
  wire [4:0] slip_count_y;

  ldb_cpr_est #(
      .LANES(LANES)
  ) u_est_x (
      .clk           (clk),
      .rst_n         (rst_n),
      .sym_in        (cpr_x_in),
      .format_s1     (in_format[1]),
      .valid_s6      (group_valid),
      .term_en_s6    (term_en),
      .prev_en_s6    (prev_en),
      .next_en_s6    (next_en),
      .valid_s13     (out_valid[ST_INDEX]),
      .valid_s18     (out_valid[ST_PREFIX]),
      .slip_thresh   (cfg_cpr_slip),
      .theta_s19     (theta_x),
      .theta_carry   (st_cpr_phase_x),
      .slip_count_s15(slip_count_x)
  );

  ldb_cpr_est #(
      .LANES(LANES)
  ) u_est_y (
      .clk           (clk),
      .rst_n         (rst_n),
      .sym_in        (cpr_y_in),
      .format_s1     (in_format[1]),
      .valid_s6      (group_valid),
      .term_en_s6    (term_en),
      .prev_en_s6    (prev_en),
      .next_en_s6    (next_en),
      .valid_s13     (out_valid[ST_INDEX]),
      .valid_s18     (out_valid[ST_PREFIX]),
      .slip_thresh   (cfg_cpr_slip),
      .theta_s19     (theta_y),
      .theta_carry   (st_cpr_phase_y),
      .slip_count_s15(slip_count_y)
  );

  reg [9:0] slips[ST_SLIP+1:ST_OUT];

  always @(posedge clk) begin
    slips[ST_SLIP+1] <= {slip_count_y, slip_count_x};
    for (i = ST_SLIP + 2; i <= ST_OUT; i = i + 1) slips[i] <= slips[i-1];
  end

  assign inc_slip_x = out_valid[ST_OUT] ? {4'd0, slips[ST_OUT][4:0]} : 9'd0;
  assign inc_slip_y = out_valid[ST_OUT] ? {4'd0, slips[ST_OUT][9:5]} : 9'd0;

  // symbol delay lines, one for the first pass and one for the output
  wire [FIRST_LINE_W-1:0] first_read;
  wire [LINE_W-1:0] line_read;

  ldb_ram_1r1w #(
      .DEPTH(FIRST_LINE_DEPTH),
      .WIDTH(FIRST_LINE_W)
  ) u_first_line (
      .clk  (clk),
      .we   (valid_s0),
      .waddr(write_addr[FIRST_ADDR_W-1:0]),
      .wdata({y_s0, x_s0}),
      .re   (out_valid[ST_READ]),
      .raddr(out_addr[ST_READ][FIRST_ADDR_W-1:0]),
      .rdata(first_read)
  );

  ldb_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(LINE_W)
  ) u_line (
      .clk  (clk),
      .we   (valid_s0),
      .waddr(write_addr),
      .wdata({rot_s0, y_s0, x_s0}),
      .re   (out_valid[ST_READ_OUT]),
      .raddr(out_addr[ST_READ_OUT]),
      .rdata(line_read)
  );

  // first-pass derotation for the 64QAM decisions, whatever CPR_EN
  wire [SYM_BUS_W-1:0] first_x;
  wire [SYM_BUS_W-1:0] first_y;
  wire [  ANGLE_W-1:0] unused_first_angle_x;
  wire [  ANGLE_W-1:0] unused_first_angle_y;

  ldb_cpr_derot #(
      .LANES       (LANES),
      .ANGLE_GROUPS(1)
  ) u_first_x (
      .clk     (clk),
      .enable  (1'b1),
      .theta_s0(theta_x),
      .sym_s1  (first_read[0+:SYM_BUS_W]),
      .sym_s4  (first_x),
      .angle_s4(unused_first_angle_x)
  );

  ldb_cpr_derot #(
      .LANES       (LANES),
      .ANGLE_GROUPS(1)
  ) u_first_y (
      .clk     (clk),
      .enable  (1'b1),
      .theta_s0(theta_y),
      .sym_s1  (first_read[SYM_BUS_W+:SYM_BUS_W]),
      .sym_s4  (first_y),
      .angle_s4(unused_first_angle_y)
  );

  // 64QAM refinement
  wire refine_s43 = (out_format[ST_CHOICE] == FMT_64QAM);
  wire [16*GROUPS-1:0] phase_x;
  wire [16*GROUPS-1:0] phase_y;

  ldb_cpr_refine #(
      .LANES(LANES)
  ) u_refine_x (
      .clk        (clk),
      .theta_s19  (theta_x),
      .z_s20      (first_read[0+:SYM_BUS_W]),
      .y_s23      (first_x),
      .valid_s28  (out_valid[ST_HISTORY]),
      .term_en_s28(out_term_en[ST_HISTORY]),
      .prev_en_s28(out_prev_en[ST_HISTORY]),
      .refine_s43 (refine_s43),
      .phase_s44  (phase_x)
  );

  ldb_cpr_refine #(
      .LANES(LANES)
  ) u_refine_y (
      .clk        (clk),
      .theta_s19  (theta_y),
      .z_s20      (first_read[SYM_BUS_W+:SYM_BUS_W]),
      .y_s23      (first_y),
      .valid_s28  (out_valid[ST_HISTORY]),
      .term_en_s28(out_term_en[ST_HISTORY]),
      .prev_en_s28(out_prev_en[ST_HISTORY]),
      .refine_s43 (refine_s43),
      .phase_s44  (phase_y)
  );

  // output derotation
  wire [SYM_BUS_W-1:0] derot_x;
  wire [SYM_BUS_W-1:0] derot_y;
  wire [ANGLE_W*UPD_GROUPS-1:0] angle_x;
  wire [ANGLE_W*UPD_GROUPS-1:0] angle_y;

  ldb_cpr_derot #(
      .LANES       (LANES),
      .ANGLE_GROUPS(UPD_GROUPS)
  ) u_derot_x (
      .clk     (clk),
      .enable  (cfg_eff_cpr_en),
      .theta_s0(phase_x),
      .sym_s1  (line_read[0+:SYM_BUS_W]),
      .sym_s4  (derot_x),
      .angle_s4(angle_x)
  );

  ldb_cpr_derot #(
      .LANES       (LANES),
      .ANGLE_GROUPS(UPD_GROUPS)
  ) u_derot_y (
      .clk     (clk),
      .enable  (cfg_eff_cpr_en),
      .theta_s0(phase_y),
      .sym_s1  (line_read[SYM_BUS_W+:SYM_BUS_W]),
      .sym_s4  (derot_y),
      .angle_s4(angle_y)
  );

  assign cpr_x_out = derot_x;
  assign cpr_y_out = derot_y;
  assign cpr_valid_out = out_valid[ST_OUT];
  assign cpr_token_out = out_token[ST_OUT];

  // decision-directed error
  reg [ROT_BUS_W-1:0] rot_s46;
  reg [ROT_BUS_W-1:0] rot_s47;
  reg [ROT_BUS_W-1:0] rot_s48;

  always @(posedge clk) begin
    rot_s46 <= line_read[2*SYM_BUS_W+:ROT_BUS_W];
    rot_s47 <= rot_s46;
    rot_s48 <= rot_s47;
  end

  ldb_cpr_dd #(
      .UPD      (UPD),
      .ROT_W    (ROT_W),
      .ROT_SHIFT(ROT_SHIFT)
  ) u_dd_x (
      .clk      (clk),
      .format_s0(out_format[ST_OUT]),
      .sym_s0   (derot_x[24*UPD-1:0]),
      .angle_s0 (angle_x),
      .rot_s0   (rot_s48),
      .err_s6   (cpr_err_x)
  );

  ldb_cpr_dd #(
      .UPD      (UPD),
      .ROT_W    (ROT_W),
      .ROT_SHIFT(ROT_SHIFT)
  ) u_dd_y (
      .clk      (clk),
      .format_s0(out_format[ST_OUT]),
      .sym_s0   (derot_y[24*UPD-1:0]),
      .angle_s0 (angle_y),
      .rot_s0   (rot_s48),
      .err_s6   (cpr_err_y)
  );

  assign cpr_err_valid = out_valid[ST_ERR];

endmodule

`default_nettype wire
