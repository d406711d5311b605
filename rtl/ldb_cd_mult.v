`default_nettype none

module ldb_cd_mult #(
    parameter integer LANES = 256
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [      32*LANES-1:0] mul_x0_in,
    input  wire [      32*LANES-1:0] mul_x1_in,
    input  wire [      32*LANES-1:0] mul_y0_in,
    input  wire [      32*LANES-1:0] mul_y1_in,
    input  wire                      mul_valid_in,
    input  wire                      mul_half_in,
    input  wire                      mul_token_in,
    input  wire                      commit_now,
    input  wire                      seq_swap,
    input  wire [               4:0] sh_cd_trim,
    input  wire [              10:0] sh_cd_edge,
    input  wire                      bank_sel,
    input  wire                      bank_written,
    input  wire                      bank_all_pass,
    input  wire [24*(2*LANES+1)-1:0] bank0_values,
    input  wire [24*(2*LANES+1)-1:0] bank1_values,
    output wire                      bank_swap,
    output wire [      32*LANES-1:0] mul_x0_out,
    output wire [      32*LANES-1:0] mul_x1_out,
    output wire [      32*LANES-1:0] mul_y0_out,
    output wire [      32*LANES-1:0] mul_y1_out,
    output reg                       mul_valid_out,
    output reg                       mul_half_out,
    output reg                       mul_token_out
);

  `include "ldb_cd_params.vh"

  localparam integer BIN_W = 16;
  localparam integer ENTRY_W = 2 * COEF_W;
  localparam integer EDGE_RESET_VALUE = 2 * LANES;
  localparam [10:0] EDGE_RESET = EDGE_RESET_VALUE[10:0];

  // Port registers. The selects and the bin controls are registered before any logic, and the
  // bins wait one clock more in the slices to match.
  reg        valid_q;
  reg        half_q;
  reg        token_q;
  reg        commit_now_q;
  reg        seq_swap_q;
  reg [ 4:0] trim_q;
  reg [10:0] edge_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= 1'b0;
      half_q       <= 1'b0;
      token_q      <= 1'b0;
      commit_now_q <= 1'b0;
      seq_swap_q   <= 1'b0;
    end else begin
      valid_q      <= mul_valid_in;
      half_q       <= mul_half_in;
      token_q      <= mul_token_in;
      commit_now_q <= commit_now;
      seq_swap_q   <= seq_swap;
    end
  end

  always @(posedge clk) begin
    trim_q <= sh_cd_trim;
    edge_q <= sh_cd_edge;
  end

  // active copy
  reg  [ 4:0] trim_active;
  reg  [10:0] edge_active;

  wire        token_now = valid_q && token_q;
  assign bank_swap = (token_now || commit_now_q || seq_swap_q) && bank_written;

  wire        sel_eff = bank_swap ? ~bank_sel : bank_sel;
  wire        all_pass_eff = bank_all_pass && !bank_swap;
  wire [ 4:0] trim_eff = token_now ? trim_q : trim_active;
  wire [10:0] edge_eff = token_now ? edge_q : edge_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_active <= 5'd0;
      edge_active <= EDGE_RESET;
    end else if (token_now || commit_now_q) begin
      trim_active <= trim_q;
      edge_active <= edge_q;
    end
  end

  // Selects of the clock in which the bins arrive reach the slices after the port register and
  // the two tree stages, so the bins wait the same three clocks inside the slice.
  localparam integer SLICES = 2 * LANES;
  localparam integer SLICE_BRANCH = 32;
  localparam integer GROUPS = (SLICES + SLICE_BRANCH - 1) / SLICE_BRANCH;
  localparam integer TREE_DEPTH = 2;
  localparam integer SET_W = 19;
  localparam integer SET_HALF = 18;
  localparam integer SET_SEL = 17;
  localparam integer SET_ALL_PASS = 16;
  localparam integer SET_TRIM = 11;
  localparam integer SET_EDGE = 0;
  localparam [SET_W-1:0] SET_RESET = {1'b0, 1'b0, 1'b1, 5'd0, EDGE_RESET};

  wire [       SET_W-1:0] set_root = {half_q, sel_eff, all_pass_eff, trim_eff, edge_eff};
  wire [GROUPS*SET_W-1:0] set_leaf;

  ldb_fanout #(
      .WIDTH      (SET_W),
      .LEAVES     (GROUPS),
      .DEPTH      (TREE_DEPTH),
      .BRANCH     (SLICE_BRANCH),
      .RESET_VALUE(SET_RESET)
  ) u_set_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (set_root),
      .dout (set_leaf)
  );

  // control pipeline
  localparam integer PIPE = TREE_DEPTH + 4;

  reg [PIPE-1:0] valid_pipe;
  reg [PIPE-1:0] half_pipe;
  reg [PIPE-1:0] token_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {PIPE{1'b0}};
      half_pipe <= {PIPE{1'b0}};
      token_pipe <= {PIPE{1'b0}};
      mul_valid_out <= 1'b0;
      mul_half_out <= 1'b0;
      mul_token_out <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[PIPE-2:0], valid_q};
      half_pipe <= {half_pipe[PIPE-2:0], half_q};
      token_pipe <= {token_pipe[PIPE-2:0], token_now};
      mul_valid_out <= valid_pipe[PIPE-1];
      mul_half_out <= half_pipe[PIPE-1];
      mul_token_out <= token_pipe[PIPE-1];
    end
  end

  // one slice per lane and word; the bin numbers enter as constants
  genvar word, lane;
  generate
    for (word = 0; word < 2; word = word + 1) begin : gen_word
      for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
        localparam integer BIN0 = 4 * lane + 2 * word;
        localparam integer BIN1 = BIN0 + 1;
        localparam integer MAG0 = (BIN0 < 2 * LANES) ? BIN0 : 4 * LANES - BIN0;
        localparam integer MAG1 = (BIN1 < 2 * LANES) ? BIN1 : 4 * LANES - BIN1;
        localparam [9:0] BIN0_CODE = BIN0[9:0];
        localparam [9:0] BIN1_CODE = BIN1[9:0];
        localparam [10:0] MAG0_CODE = MAG0[10:0];
        localparam [10:0] MAG1_CODE = MAG1[10:0];
        localparam [0:0] WORD_CODE = word[0];

        wire [2*BIN_W-1:0] x_in = (word == 0) ? mul_x0_in[2*BIN_W*lane+:2*BIN_W] :
            mul_x1_in[2*BIN_W*lane+:2*BIN_W];
        wire [2*BIN_W-1:0] y_in = (word == 0) ? mul_y0_in[2*BIN_W*lane+:2*BIN_W] :
            mul_y1_in[2*BIN_W*lane+:2*BIN_W];
        wire [2*BIN_W-1:0] x_out;
        wire [2*BIN_W-1:0] y_out;
        wire [SET_W-1:0] set = set_leaf[SET_W*((word*LANES+lane)/SLICE_BRANCH)+:SET_W];

        ldb_cd_mult_lane #(
            .LANES(LANES)
        ) u_lane (
            .clk           (clk),
            .mul_word      (WORD_CODE),
            .mul_half_in   (set[SET_HALF]),
            .mul_bin0      (BIN0_CODE),
            .mul_bin1      (BIN1_CODE),
            .mul_mag0      (MAG0_CODE),
            .mul_mag1      (MAG1_CODE),
            .mul_sel       (set[SET_SEL]),
            .mul_all_pass  (set[SET_ALL_PASS]),
            .mul_trim      (set[SET_TRIM+:5]),
            .mul_edge      (set[SET_EDGE+:11]),
            .mul_bank0_mag0(bank0_values[ENTRY_W*MAG0+:ENTRY_W]),
            .mul_bank0_mag1(bank0_values[ENTRY_W*MAG1+:ENTRY_W]),
            .mul_bank1_mag0(bank1_values[ENTRY_W*MAG0+:ENTRY_W]),
            .mul_bank1_mag1(bank1_values[ENTRY_W*MAG1+:ENTRY_W]),
            .mul_x_in      (x_in),
            .mul_y_in      (y_in),
            .mul_x_out     (x_out),
            .mul_y_out     (y_out)
        );

        if (word == 0) begin : gen_out0
          assign mul_x0_out[2*BIN_W*lane+:2*BIN_W] = x_out;
          assign mul_y0_out[2*BIN_W*lane+:2*BIN_W] = y_out;
        end else begin : gen_out1
          assign mul_x1_out[2*BIN_W*lane+:2*BIN_W] = x_out;
          assign mul_y1_out[2*BIN_W*lane+:2*BIN_W] = y_out;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
