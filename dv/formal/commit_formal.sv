module commit_formal #(
    parameter int GEN_MAX = 4,
    parameter int FLIGHT_MAX = 3
) (
    input logic        clk,
    input logic        commit_req,
    input logic [15:0] stall_clocks,
    input logic        auto_mode,
    input logic [15:0] scan_est,
    input logic [15:0] sh_cd_disp,
    input logic [ 5:0] sh_sec_bypass,
    input logic [95:0] sh_sec_disp,
    input logic [ 1:0] sh_format,
    input logic        adc_valid,
    input logic        pk_token_out,
    input logic        cdc_done,
    input logic        bank_req,
    input logic        bin_valid_early,
    input logic        bin_half_early
);

  logic rst_n = 1'b0;
  logic ing_token_in;
  logic commit_now;
  logic commit_done;
  logic bank_done;
  logic bank_swap;
  logic cdc_start;
  logic busy;
  logic bank_busy;
  logic stall;

  always_ff @(posedge clk) rst_n <= 1'b1;

  ldb_regs_commit dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit_req     (commit_req),
      .commit_coming  (1'b0),
      .stall_clocks   (stall_clocks),
      .auto_mode      (auto_mode),
      .scan_est       (scan_est),
      .sh_cd_disp     (sh_cd_disp),
      .sh_sec_bypass  (sh_sec_bypass),
      .sh_sec_disp    (sh_sec_disp),
      .sh_format      (sh_format),
      .adc_valid      (adc_valid),
      .pk_token_out   (pk_token_out),
      .cdc_done       (cdc_done),
      .bank_req       (bank_req),
      .bin_valid_early(bin_valid_early),
      .bin_half_early (bin_half_early),
      .ing_token_in   (ing_token_in),
      .commit_now     (commit_now),
      .commit_done    (commit_done),
      .format_done    (),
      .bank_done      (bank_done),
      .bank_swap      (bank_swap),
      .cdc_start      (cdc_start),
      .cdc_disp       (),
      .busy           (busy),
      .bank_busy      (bank_busy),
      .gen_wait       (),
      .stall          (stall),
      .cd_active      (),
      .cd_secsum      (),
      .format_active  (),
      .format_changing()
  );

  // Settings and the stall length hold from the COMMIT write on. A shadow write completes at
  // least two clocks before the COMMIT write, because both are APB accesses.
  logic [15:0] stall_clocks_q;
  logic        auto_mode_q;
  logic [15:0] scan_est_q;
  logic [15:0] sh_cd_disp_q;
  logic [ 5:0] sh_sec_bypass_q;
  logic [95:0] sh_sec_disp_q;

  always_ff @(posedge clk) begin
    stall_clocks_q  <= stall_clocks;
    auto_mode_q     <= auto_mode;
    scan_est_q      <= scan_est;
    sh_cd_disp_q    <= sh_cd_disp;
    sh_sec_bypass_q <= sh_sec_bypass;
    sh_sec_disp_q   <= sh_sec_disp;
  end

  always_comb begin
    if (busy || commit_req) begin
      assume (stall_clocks == stall_clocks_q && auto_mode == auto_mode_q && scan_est == scan_est_q);
      assume (sh_cd_disp == sh_cd_disp_q && sh_sec_bypass == sh_sec_bypass_q);
      assume (sh_sec_disp == sh_sec_disp_q);
    end
  end

  // Host commits only, with STALL_CLOCKS at 3 so that the longest commit fits the depth. The
  // section sum is left out because it only delays the bulk value by its pipeline.
  always_comb assume (!bank_req && stall_clocks == 16'd3 && sh_sec_bypass == 6'h3F);

  // Coefficient generator: one done within GEN_MAX clocks of its last start. The unit registers
  // cdc_start and the register block samples cdc_done, so no done comes in the two clocks after a
  // start.
  logic       generating;
  logic [7:0] gen_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generating <= 1'b0;
      gen_clocks <= 8'd0;
    end else if (cdc_start) begin
      generating <= 1'b1;
      gen_clocks <= 8'd0;
    end else if (cdc_done) begin
      generating <= 1'b0;
    end else if (generating) begin
      gen_clocks <= gen_clocks + 8'd1;
    end
  end

  always_comb begin
    if (!generating || cdc_start || gen_clocks < 8'd2) assume (!cdc_done);
    if (generating && !cdc_start && gen_clocks == 8'(GEN_MAX - 1)) assume (cdc_done);
  end

  // chain: the token leaves within FLIGHT_MAX clocks, and commit_now drops it
  logic       flying;
  logic [7:0] flight_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flying        <= 1'b0;
      flight_clocks <= 8'd0;
    end else if (ing_token_in) begin
      flying        <= 1'b1;
      flight_clocks <= 8'd0;
    end else if (pk_token_out || commit_now) begin
      flying <= 1'b0;
    end else if (flying) begin
      flight_clocks <= flight_clocks + 8'd1;
    end
  end

  always_comb begin
    if (!flying) assume (!pk_token_out);
    if (flying && flight_clocks == 8'(FLIGHT_MAX - 1)) assume (pk_token_out);
  end

  // commit bookkeeping
  logic [ 1:0] tokens;
  logic [19:0] busy_clocks;
  logic [19:0] busy_limit;

  assign busy_limit = 20'(2 + GEN_MAX + 1 + 2 * 3 + 3 + FLIGHT_MAX + 2);

  // adc_valid is one clock ahead of the ingress input, which the token and commit_now follow
  logic valid_chain;

  always_ff @(posedge clk) valid_chain <= adc_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !busy) begin
      tokens      <= 2'd0;
      busy_clocks <= 20'd0;
    end else begin
      if (ing_token_in && tokens != 2'd3) tokens <= tokens + 2'd1;
      busy_clocks <= busy_clocks + 20'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (ing_token_in) assert (busy && valid_chain && !commit_now && tokens == 2'd0);
      if (commit_now) assert (busy && stall && !valid_chain);
      if (cdc_start) assert (busy);
      if (pk_token_out && busy) assert (tokens == 2'd1);
      assert (tokens <= 2'd1);
      if (busy) assert (busy_clocks <= busy_limit);
    end
  end

endmodule
