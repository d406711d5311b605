`default_nettype none

module ldb_ing_skew #(
    parameter integer LANES = 256
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  commit_now,
    input  wire [          14:0] sh_ing_skew_int,
    input  wire [         383:0] sh_ing_skew_coef,
    input  wire [4*LANES*11-1:0] skew_din,
    input  wire                  skew_valid_in,
    input  wire                  skew_token_in,
    input  wire                  skew_valid_early,
    input  wire                  skew_token_early,
    output wire [4*LANES*13-1:0] skew_dout,
    output reg                   skew_valid_out,
    output reg                   skew_token_out
);

  localparam integer DIN_W = 11;
  localparam integer FIR_W = 13;
  localparam integer COEF_W = 12;
  localparam integer TAPS = 8;
  localparam integer TAIL = 11;
  localparam integer HEAD = 3;
  localparam integer WIN = LANES + 7;
  localparam integer CAT = TAIL + LANES + HEAD;
  localparam integer LANE_COEF_W = TAPS * COEF_W;
  localparam [LANE_COEF_W-1:0] LANE_COEF_RESET = {
    {(4 * COEF_W) {1'b0}}, 12'd1024, {(3 * COEF_W) {1'b0}}
  };

  localparam integer BRANCH = 32;
  localparam integer TREE_DEPTH = 2;
  localparam integer WINDOW_GROUPS = (WIN + BRANCH - 1) / BRANCH;
  // A tap leaf feeds 8 slices, because synthesis shares the product recoding of a leaf
  // among the slices that it feeds.
  localparam integer COEF_GROUP = 8;
  localparam integer SAMPLE_GROUPS = (LANES + COEF_GROUP - 1) / COEF_GROUP;

  // active settings, one clock ahead of the window
  // The early copy runs on the valid and token of the stage before the unit, so its next value
  // enters the fan-out trees two clocks before the window that uses it. A commit_now load
  // reaches the window one clock later than a token load, which no word can see because
  // commit_now follows an input stall that has emptied the unit.
  // register layout, bits 3, 7 and 11 are unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg [14:0] delay_early;
  wire [14:0] delay_next;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4*LANE_COEF_W-1:0] coef_early;
  reg primed_early;
  reg look_token_early;

  // The shadow is registered at the port and commit_now selects in the last level, so both meet
  // at most one gate. The kept selects stop synthesis from merging the token loads into the
  // commit. The shadow copy is not reset, so that a load after reset sees the shadow as it is.
  reg [14:0] shadow_delay;
  reg [4*LANE_COEF_W-1:0] shadow_coef;

  always @(posedge clk) begin
    shadow_delay <= sh_ing_skew_int;
    shadow_coef <= sh_ing_skew_coef;
  end

  // delays load as the token word enters the look-ahead, taps as its window forms
  wire token_early = skew_valid_early && skew_token_early;
  wire form_early = skew_valid_early && primed_early;
  (* keep *) wire [14:0] delay_token = token_early ? shadow_delay : delay_early;
  (* keep *) wire [4*LANE_COEF_W-1:0] coef_token = (form_early && look_token_early) ? shadow_coef :
      coef_early;
  (* keep *) wire look_early_next = skew_valid_early ? token_early : look_token_early;
  assign delay_next = commit_now ? shadow_delay : delay_token;
  wire [4*LANE_COEF_W-1:0] coef_next = commit_now ? shadow_coef : coef_token;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_early <= 15'd0;
      coef_early <= {4{LANE_COEF_RESET}};
      primed_early <= 1'b0;
      look_token_early <= 1'b0;
    end else begin
      delay_early <= delay_next;
      coef_early <= coef_next;
      if (skew_valid_early) begin
        primed_early <= 1'b1;
      end
      look_token_early <= look_early_next && !commit_now;
    end
  end

  // look-ahead and history
  reg primed;
  reg look_token;
  reg [4*LANES*DIN_W-1:0] look_word;
  reg [4*TAIL*DIN_W-1:0] tail;

  // window and pipeline control
  // Each sample slice registers its own eight window samples, because one shared register per
  // sample drove the products of eight slices and missed the clock.
  wire [4*WIN*DIN_W-1:0] window_next;
  reg window_valid;
  reg window_token;
  reg pair_valid;
  reg pair_token;

  wire form = skew_valid_in && primed;
  (* keep *) wire look_next = skew_valid_in ? skew_token_in : look_token;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed <= 1'b0;
      look_token <= 1'b0;
      window_valid <= 1'b0;
      window_token <= 1'b0;
      pair_valid <= 1'b0;
      pair_token <= 1'b0;
      skew_valid_out <= 1'b0;
      skew_token_out <= 1'b0;
    end else begin
      if (skew_valid_in) begin
        primed <= 1'b1;
      end
      look_token <= look_next && !commit_now;

      window_valid <= form;
      window_token <= form && look_token && !commit_now;
      pair_valid <= window_valid;
      pair_token <= window_token && !commit_now;
      skew_valid_out <= pair_valid;
      skew_token_out <= pair_token && !commit_now;
    end
  end

  // samples ahead of word 0 read as zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tail <= {(4 * TAIL * DIN_W) {1'b0}};
    else if (form) begin : shift_tail
      integer k;
      for (k = 0; k < 4; k = k + 1)
      tail[k*TAIL*DIN_W+:TAIL*DIN_W] <= look_word[(k*LANES+LANES-TAIL)*DIN_W+:TAIL*DIN_W];
    end
  end

  always @(posedge clk) begin
    if (skew_valid_in) look_word <= skew_din;
  end

  genvar k, l;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_lane
      wire [CAT*DIN_W-1:0] cat = {
        skew_din[k*LANES*DIN_W+:HEAD*DIN_W],
        look_word[k*LANES*DIN_W+:LANES*DIN_W],
        tail[k*TAIL*DIN_W+:TAIL*DIN_W]
      };

      // fan-out of the delay and taps
      wire [WINDOW_GROUPS*3-1:0] delay_leaf;
      wire [SAMPLE_GROUPS*LANE_COEF_W-1:0] coef_leaf;

      ldb_fanout #(
          .WIDTH      (3),
          .LEAVES     (WINDOW_GROUPS),
          .DEPTH      (TREE_DEPTH),
          .BRANCH     (BRANCH),
          .RESET      (0)
      ) u_delay_tree (
          .clk  (clk),
          .rst_n(rst_n),
          .din  (delay_next[4*k+:3]),
          .dout (delay_leaf)
      );

      ldb_fanout #(
          .WIDTH      (LANE_COEF_W),
          .LEAVES     (SAMPLE_GROUPS),
          .DEPTH      (TREE_DEPTH),
          .BRANCH     (BRANCH),
          .RESET      (0)
      ) u_coef_tree (
          .clk  (clk),
          .rst_n(rst_n),
          .din  (coef_next[k*LANE_COEF_W+:LANE_COEF_W]),
          .dout (coef_leaf)
      );

      // integer delay
      for (l = 0; l < WIN; l = l + 1) begin : g_window
        wire [2:0] delay = delay_leaf[3*(l/BRANCH)+:3];

        assign window_next[(k*WIN+l)*DIN_W+:DIN_W] = cat[(l+7-{29'd0, delay})*DIN_W+:DIN_W];
      end

      // one slice per output sample, on window samples l to l + 7
      for (l = 0; l < LANES; l = l + 1) begin : g_sample
        ldb_ing_skew_sample u_sample (
            .clk        (clk),
            .skew_coef  (coef_leaf[LANE_COEF_W*(l/COEF_GROUP)+:LANE_COEF_W]),
            .skew_taps  (window_next[(k*WIN+l)*DIN_W+:TAPS*DIN_W]),
            .skew_sample(skew_dout[(k*LANES+l)*FIR_W+:FIR_W])
        );
      end
    end
  endgenerate

endmodule

`default_nettype wire
