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
    output wire [             8:0] inc_slip_y,
    output reg  [             9:0] cpr_ft_inc,
    output reg                     cpr_ft_valid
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
  localparam integer PART_SYMS = (SYMS < 32) ? SYMS : 32;
  localparam integer PARTS = SYMS / PART_SYMS;
  localparam integer PART_W = 24 * PART_SYMS;
  localparam integer FORMAT_COPIES = PARTS;

  // stage numbers of the tag pipeline
  localparam integer ST_GROUP = 6;
  localparam integer ST_INDEX = 13;
  localparam integer ST_PREFIX = 18;
  localparam integer ST_SLIP = 15;
  localparam integer ST_INCREMENT = 16;
  localparam integer ST_READ = 19;
  localparam integer ST_HISTORY = 28;
  localparam integer ST_CHOICE = 43;
  localparam integer ST_READ_OUT = 44;
  localparam integer ST_ADDR = ST_READ_OUT - 2;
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

  // window terms of a setting, offsets -3 to 4 around each group
  function [7:0] window_terms;
    input [2:0] m1;
    integer m;
    integer lo;
    integer t;
    begin
      m = {29'd0, m1} + 1;
      if (m > WINDOW_MAX) m = WINDOW_MAX;
      lo = -((m - 1) >>> 1);
      for (t = 0; t < 8; t = t + 1) begin
        window_terms[t] = (t - 3 >= lo) && (t - 3 <= lo + m - 1);
      end
    end
  endfunction

  // shadow window, decoded
  // Not reset, so that a token in the first clocks after reset sees the shadow as it is.
  reg [7:0] term_shadow;
  reg [1:0] format_shadow;

  always @(posedge clk) begin
    term_shadow <= window_terms(sh_cpr_win);
    format_shadow <= sh_format;
  end

  // slip threshold
  reg [15:0] slip_thresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slip_thresh <= 16'd0;
    else slip_thresh <= cfg_cpr_slip;
  end

  // input side settings and delay-line address
  reg [1:0] format_active;
  reg [7:0] term_active;
  reg [ADDR_W-1:0] write_addr;
  reg [1:0] format_last;
  reg last_present;
  wire [1:0] format_in = token_s0 ? format_shadow : format_active;
  wire [7:0] term_in = token_s0 ? term_shadow : term_active;
  wire same_in = last_present && (format_in == format_last);

  // commit_now acts in the last level of every register it reaches, so it meets one gate from
  // the port. The kept nets stop synthesis from folding it back into the other conditions.
  wire token_load = valid_s0 && token_s0;
  (* keep *) wire [1:0] format_token = token_load ? format_shadow : format_active;
  (* keep *) wire [7:0] term_token = token_load ? term_shadow : term_active;
  (* keep *) wire in_token_next = valid_s0 && token_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_active <= FMT_QPSK;
      term_active <= window_terms(3'd7);
      write_addr <= {ADDR_W{1'b0}};
      format_last <= FMT_QPSK;
      last_present <= 1'b0;
    end else begin
      format_active <= commit_now ? format_shadow : format_token;
      term_active <= commit_now ? term_shadow : term_token;
      if (valid_s0) begin
        write_addr <= write_addr + 1'b1;
        format_last <= format_in;
        last_present <= 1'b1;
      end
    end
  end

  // tags of the input word, stages 1 to 6
  // commit_now gives every word still ahead of the window stage the new window at once.
  reg [ST_GROUP:1] in_valid;
  reg [ST_GROUP:1] in_token;
  reg [ST_GROUP:1] in_same;
  reg [1:0] in_format[1:ST_GROUP];
  reg [7:0] in_term_en[1:ST_GROUP];
  reg [ADDR_W-1:0] in_addr[1:ST_GROUP];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= {ST_GROUP{1'b0}};
      in_token <= {ST_GROUP{1'b0}};
      in_same  <= {ST_GROUP{1'b0}};
      for (i = 1; i <= ST_GROUP; i = i + 1) begin
        in_format[i]  <= FMT_QPSK;
        in_term_en[i] <= 8'd0;
        in_addr[i]    <= {ADDR_W{1'b0}};
      end
    end else begin
      in_valid[1]   <= valid_s0;
      in_token[1]   <= in_token_next && !commit_now;
      in_same[1]    <= same_in;
      in_format[1]  <= format_in;
      in_term_en[1] <= commit_now ? term_shadow : term_in;
      in_addr[1]    <= write_addr;
      for (i = 2; i <= ST_GROUP; i = i + 1) begin
        in_valid[i]   <= in_valid[i-1];
        in_token[i]   <= in_token[i-1] && !commit_now;
        in_same[i]    <= in_same[i-1];
        in_format[i]  <= in_format[i-1];
        in_term_en[i] <= commit_now ? term_shadow : in_term_en[i-1];
        in_addr[i]    <= in_addr[i-1];
      end
    end
  end

  // word held for look-ahead at the group stage
  reg held_present;
  reg held_token;
  reg held_same;
  reg [1:0] held_format;
  reg [7:0] held_term_en;
  reg [ADDR_W-1:0] held_addr;

  wire group_valid = in_valid[ST_GROUP];
  (* keep *) wire held_token_next = group_valid ? in_token[ST_GROUP] : held_token;
  (* keep *) wire [7:0] held_term_next = group_valid ? in_term_en[ST_GROUP] : held_term_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_present <= 1'b0;
      held_token <= 1'b0;
      held_same <= 1'b0;
      held_format <= FMT_QPSK;
      held_term_en <= 8'd0;
      held_addr <= {ADDR_W{1'b0}};
    end else begin
      if (group_valid) begin
        held_present <= 1'b1;
        held_same <= in_same[ST_GROUP];
        held_format <= in_format[ST_GROUP];
        held_addr <= in_addr[ST_GROUP];
      end

      held_token <= held_token_next && !commit_now;
      held_term_en <= commit_now ? term_shadow : held_term_next;
    end
  end

  // tags of the word in the first pass, stages 7 to 28, then of the word held for the
  // refinement, stages 29 to 54
  reg [ST_ERR:ST_GROUP+1] out_valid;
  reg [ST_ERR:ST_GROUP+1] out_token;
  reg [1:0] out_format[ST_GROUP+1:ST_ERR];
  reg [ADDR_W-1:0] out_addr[ST_GROUP+1:ST_ADDR];
  reg [7:0] out_term_en[ST_GROUP+1:ST_HISTORY];
  reg [ST_HISTORY:ST_GROUP+1] out_prev_en;

  reg refine_present;
  reg refine_token;
  reg [1:0] refine_format;
  reg [ADDR_W-1:0] refine_addr;
  reg [7:0] refine_term_en;
  reg refine_prev_en;

  wire history_valid = out_valid[ST_HISTORY];
  (* keep *) wire group_token = group_valid && held_present && held_token;
  (* keep *) wire history_token = history_valid && refine_present && refine_token;
  (* keep *) wire refine_token_next = history_valid ? out_token[ST_HISTORY] : refine_token;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= {(ST_ERR - ST_GROUP) {1'b0}};
      out_token   <= {(ST_ERR - ST_GROUP) {1'b0}};
      out_prev_en <= {(ST_HISTORY - ST_GROUP) {1'b0}};
      for (i = ST_GROUP + 1; i <= ST_ERR; i = i + 1) out_format[i] <= FMT_QPSK;
      for (i = ST_GROUP + 1; i <= ST_ADDR; i = i + 1) out_addr[i] <= {ADDR_W{1'b0}};
      for (i = ST_GROUP + 1; i <= ST_HISTORY; i = i + 1) out_term_en[i] <= 8'd0;
    end else begin
      out_valid[ST_GROUP+1]   <= group_valid && held_present;
      out_token[ST_GROUP+1]   <= group_token && !commit_now;
      out_format[ST_GROUP+1]  <= held_format;
      out_addr[ST_GROUP+1]    <= held_addr;
      out_term_en[ST_GROUP+1] <= held_term_en;
      out_prev_en[ST_GROUP+1] <= held_same;
      for (i = ST_GROUP + 2; i <= ST_HISTORY; i = i + 1) begin
        out_valid[i]   <= out_valid[i-1];
        out_token[i]   <= out_token[i-1] && !commit_now;
        out_format[i]  <= out_format[i-1];
        out_addr[i]    <= out_addr[i-1];
        out_term_en[i] <= out_term_en[i-1];
        out_prev_en[i] <= out_prev_en[i-1];
      end

      out_valid[ST_HISTORY+1]  <= history_valid && refine_present;
      out_token[ST_HISTORY+1]  <= history_token && !commit_now;
      out_format[ST_HISTORY+1] <= refine_format;
      out_addr[ST_HISTORY+1]   <= refine_addr;
      for (i = ST_HISTORY + 2; i <= ST_ERR; i = i + 1) begin
        out_valid[i]  <= out_valid[i-1];
        out_token[i]  <= out_token[i-1] && !commit_now;
        out_format[i] <= out_format[i-1];
      end
      for (i = ST_HISTORY + 2; i <= ST_ADDR; i = i + 1) out_addr[i] <= out_addr[i-1];
    end
  end

  // word held for the refinement until the next word has its group sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refine_present <= 1'b0;
      refine_token <= 1'b0;
      refine_format <= FMT_QPSK;
      refine_addr <= {ADDR_W{1'b0}};
      refine_term_en <= 8'd0;
      refine_prev_en <= 1'b0;
    end else begin
      refine_token <= refine_token_next && !commit_now;
      if (history_valid) begin
        refine_present <= 1'b1;
        refine_format <= out_format[ST_HISTORY];
        refine_addr <= out_addr[ST_HISTORY];
        refine_term_en <= out_term_en[ST_HISTORY];
        refine_prev_en <= out_prev_en[ST_HISTORY];
      end
    end
  end

  // format copies for the estimator slices
  wire [2*FORMAT_COPIES-1:0] format_copies_x;
  wire [2*FORMAT_COPIES-1:0] format_copies_y;

  ldb_fanout #(
      .WIDTH      (2),
      .LEAVES     (2 * FORMAT_COPIES),
      .DEPTH      (1),
      .RESET_VALUE(FMT_QPSK)
  ) u_format_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (format_in),
      .dout ({format_copies_y, format_copies_x})
  );

  // phase estimates and slips
  wire [16*GROUPS-1:0] theta_x;
  wire [16*GROUPS-1:0] theta_y;
  wire [4:0] slip_count_x;
  wire [4:0] slip_count_y;
  wire [8:0] increment_x;
  wire [8:0] increment_y;

  ldb_cpr_est #(
      .LANES(LANES)
  ) u_est_x (
      .clk           (clk),
      .rst_n         (rst_n),
      .sym_in        (cpr_x_in),
      .format_s1     (format_copies_x),
      .commit_now    (commit_now),
      .term_shadow   (term_shadow),
      .valid_s5      (in_valid[ST_GROUP-1]),
      .same_s5       (in_same[ST_GROUP-1]),
      .term_en_s5    (in_term_en[ST_GROUP-1]),
      .valid_s13     (out_valid[ST_INDEX]),
      .valid_s18     (out_valid[ST_PREFIX]),
      .slip_thresh   (slip_thresh),
      .theta_s19     (theta_x),
      .theta_carry   (st_cpr_phase_x),
      .slip_count_s15(slip_count_x),
      .increment_s16 (increment_x)
  );

  ldb_cpr_est #(
      .LANES(LANES)
  ) u_est_y (
      .clk           (clk),
      .rst_n         (rst_n),
      .sym_in        (cpr_y_in),
      .format_s1     (format_copies_y),
      .commit_now    (commit_now),
      .term_shadow   (term_shadow),
      .valid_s5      (in_valid[ST_GROUP-1]),
      .same_s5       (in_same[ST_GROUP-1]),
      .term_en_s5    (in_term_en[ST_GROUP-1]),
      .valid_s13     (out_valid[ST_INDEX]),
      .valid_s18     (out_valid[ST_PREFIX]),
      .slip_thresh   (slip_thresh),
      .theta_s19     (theta_y),
      .theta_carry   (st_cpr_phase_y),
      .slip_count_s15(slip_count_y),
      .increment_s16 (increment_y)
  );

  // frequency increment of the word, stage 17
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_ft_inc   <= 10'd0;
      cpr_ft_valid <= 1'b0;
    end else begin
      cpr_ft_valid <= out_valid[ST_INCREMENT];
      if (out_valid[ST_INCREMENT])
        cpr_ft_inc <= {increment_y[8], increment_y} + {increment_x[8], increment_x};
    end
  end

  reg [9:0] slips[ST_SLIP+1:ST_OUT-1];
  reg [9:0] refine_slips;

  always @(posedge clk) begin
    slips[ST_SLIP+1] <= {slip_count_y, slip_count_x};
    for (i = ST_SLIP + 2; i <= ST_HISTORY; i = i + 1) slips[i] <= slips[i-1];
    if (history_valid) refine_slips <= slips[ST_HISTORY];
    slips[ST_HISTORY+1] <= refine_slips;
    for (i = ST_HISTORY + 2; i < ST_OUT; i = i + 1) slips[i] <= slips[i-1];
  end

  // the counts are gated with the valid on their way into the last register, so the increments
  // leave the unit from a register
  reg [9:0] slip_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slip_out <= 10'd0;
    else slip_out <= out_valid[ST_OUT-1] ? slips[ST_OUT-1] : 10'd0;
  end

  assign inc_slip_x = {4'd0, slip_out[4:0]};
  assign inc_slip_y = {4'd0, slip_out[9:5]};

  // symbol delay lines, one for the first pass and one for the output
  // Each line is cut into parts of at most 32 symbols of one polarization, and every part has
  // its own copy of the enables and addresses. The lines are read one clock early and the data
  // registered, so the row select of the RAM wrapper does not lead into the derotation
  // products. One row select for a whole line missed the clock by 8 ns in the linked timing at
  // 256 lanes.
  localparam integer FIRST_PARTS = 2 * PARTS;
  localparam integer LINE_PARTS = 2 * PARTS + 1;
  localparam integer WRITE_PARTS = FIRST_PARTS + LINE_PARTS;

  wire [ADDR_W-1:0] write_addr_next = write_addr + {{(ADDR_W - 1) {1'b0}}, valid_s0};
  wire [(ADDR_W+1)*WRITE_PARTS-1:0] write_copies;
  wire [(FIRST_ADDR_W+1)*FIRST_PARTS-1:0] first_read_copies;
  wire [(ADDR_W+1)*LINE_PARTS-1:0] line_read_copies;

  ldb_fanout #(
      .WIDTH (ADDR_W + 1),
      .LEAVES(WRITE_PARTS),
      .DEPTH (1)
  ) u_write_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({cpr_valid_in, write_addr_next}),
      .dout (write_copies)
  );

  ldb_fanout #(
      .WIDTH (FIRST_ADDR_W + 1),
      .LEAVES(FIRST_PARTS),
      .DEPTH (1)
  ) u_first_read_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({out_valid[ST_READ-2], out_addr[ST_READ-2][FIRST_ADDR_W-1:0]}),
      .dout (first_read_copies)
  );

  ldb_fanout #(
      .WIDTH (ADDR_W + 1),
      .LEAVES(LINE_PARTS),
      .DEPTH (1)
  ) u_line_read_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({out_valid[ST_READ_OUT-2], out_addr[ST_READ_OUT-2]}),
      .dout (line_read_copies)
  );

  wire [FIRST_LINE_W-1:0] first_line_data;
  wire [LINE_W-1:0] line_data;
  reg [FIRST_LINE_W-1:0] first_read;
  reg [LINE_W-1:0] line_read;

  always @(posedge clk) begin
    first_read <= first_line_data;
    line_read <= line_data;
  end
  wire [2*SYM_BUS_W-1:0] line_words = {y_s0, x_s0};

  genvar part;
  generate
    for (part = 0; part < 2 * PARTS; part = part + 1) begin : g_part
      localparam integer LINE_LEAF = FIRST_PARTS + part;
      wire [ADDR_W:0] first_write = write_copies[(ADDR_W+1)*part+:ADDR_W+1];
      wire [ADDR_W:0] line_write = write_copies[(ADDR_W+1)*LINE_LEAF+:ADDR_W+1];
      wire [FIRST_ADDR_W:0] first_read_leaf = first_read_copies[(FIRST_ADDR_W+1)*part+:FIRST_ADDR_W+1];
      wire [ADDR_W:0] line_read_leaf = line_read_copies[(ADDR_W+1)*part+:ADDR_W+1];

      ldb_ram_1r1w #(
          .DEPTH(FIRST_LINE_DEPTH),
          .WIDTH(PART_W)
      ) u_first_line (
          .clk  (clk),
          .we   (first_write[ADDR_W]),
          .waddr(first_write[FIRST_ADDR_W-1:0]),
          .wdata(line_words[PART_W*part+:PART_W]),
          .re   (first_read_leaf[FIRST_ADDR_W]),
          .raddr(first_read_leaf[FIRST_ADDR_W-1:0]),
          .rdata(first_line_data[PART_W*part+:PART_W])
      );

      ldb_ram_1r1w #(
          .DEPTH(LINE_DEPTH),
          .WIDTH(PART_W)
      ) u_line (
          .clk  (clk),
          .we   (line_write[ADDR_W]),
          .waddr(line_write[ADDR_W-1:0]),
          .wdata(line_words[PART_W*part+:PART_W]),
          .re   (line_read_leaf[ADDR_W]),
          .raddr(line_read_leaf[ADDR_W-1:0]),
          .rdata(line_data[PART_W*part+:PART_W])
      );
    end
  endgenerate

  // rotation values of the error return
  wire [ADDR_W:0] rot_write = write_copies[(ADDR_W+1)*(WRITE_PARTS-1)+:ADDR_W+1];
  wire [ADDR_W:0] rot_read = line_read_copies[(ADDR_W+1)*(LINE_PARTS-1)+:ADDR_W+1];

  ldb_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(ROT_BUS_W)
  ) u_rot_line (
      .clk  (clk),
      .we   (rot_write[ADDR_W]),
      .waddr(rot_write[ADDR_W-1:0]),
      .wdata(rot_s0),
      .re   (rot_read[ADDR_W]),
      .raddr(rot_read[ADDR_W-1:0]),
      .rdata(line_data[2*SYM_BUS_W+:ROT_BUS_W])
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
      .valid_s28  (history_valid),
      .term_en_s28(refine_term_en),
      .prev_en_s28(refine_prev_en),
      .next_en_s28(out_prev_en[ST_HISTORY]),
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
      .valid_s28  (history_valid),
      .term_en_s28(refine_term_en),
      .prev_en_s28(refine_prev_en),
      .next_en_s28(out_prev_en[ST_HISTORY]),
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
