module cdb_formal #(
    parameter int LANES = 16,
    parameter int STALL = 40
) (
    input logic                clk,
    input logic [20*LANES-1:0] cdb_x_in,
    input logic [20*LANES-1:0] cdb_y_in,
    input logic                cdb_valid_in,
    input logic                cdb_token_in,
    input logic [         4:0] sh_cd_trim,
    input logic [        10:0] sh_cd_edge,
    input logic                commit_now,
    input logic                seq_swap,
    input logic                cdc_start,
    input logic [        15:0] cdc_disp
);

  logic rst_n = 1'b0;
  logic cdb_valid_out;
  logic cdb_token_out;
  logic st_cd_bank_sel;
  logic cdb_bin_valid;
  logic cdb_bin_half;
  logic cdb_bin_token;

  always_ff @(posedge clk) rst_n <= 1'b1;

  ldb_cd_bulk #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cdb_x_in      (cdb_x_in),
      .cdb_y_in      (cdb_y_in),
      .cdb_valid_in  (cdb_valid_in),
      .cdb_token_in  (cdb_token_in),
      .cdb_x_out     (),
      .cdb_y_out     (),
      .cdb_valid_out (cdb_valid_out),
      .cdb_token_out (cdb_token_out),
      .sh_cd_trim    (sh_cd_trim),
      .sh_cd_edge    (sh_cd_edge),
      .commit_now    (commit_now),
      .seq_swap      (seq_swap),
      .cdc_start     (cdc_start),
      .cdc_disp      (cdc_disp),
      .cdc_busy      (),
      .cdc_done      (),
      .st_cd_bank_sel(st_cd_bank_sel),
      .cdb_band_x    (),
      .cdb_band_y    (),
      .cdb_bin_valid (cdb_bin_valid),
      .cdb_bin_half  (cdb_bin_half),
      .cdb_bin_token (cdb_bin_token)
  );

  // register block: tokens on even words, commit_now and stalled swaps after STALL idle clocks
  logic       word_odd;
  logic [7:0] idle;
  logic       stalled;

  assign stalled = idle >= 8'(STALL) && !cdb_valid_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_odd <= 1'b0;
      idle     <= 8'd0;
    end else if (cdb_valid_in) begin
      word_odd <= !word_odd;
      idle     <= 8'd0;
    end else if (idle != 8'hFF) begin
      idle <= idle + 8'd1;
    end
  end

  always_comb begin
    if (cdb_token_in && cdb_valid_in) assume (!word_odd && !commit_now);
    if (commit_now) assume (stalled);
    if (seq_swap) assume (stalled || (cdb_bin_valid && !cdb_bin_half));
    assume (!(commit_now && seq_swap));
  end

`ifdef TOKEN_DROP
  // a token in flight at commit_now leaves no unit afterwards
  logic dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) dropped <= 1'b0;
    else if (commit_now) dropped <= 1'b1;
    else if (cdb_valid_in && cdb_token_in) dropped <= 1'b0;
  end

  always_comb begin
    if (rst_n && dropped) assert (!cdb_token_out && !cdb_bin_token);
  end
`else
  // the select moves only between blocks
  logic sel_q;
  logic mid_block_q = 1'b0;

  always_ff @(posedge clk) begin
    sel_q       <= st_cd_bank_sel;
    mid_block_q <= rst_n && cdb_bin_valid && cdb_bin_half;
  end

  always_comb begin
    if (rst_n && mid_block_q) assert (st_cd_bank_sel == sel_q);
  end
`endif

endmodule
