module mimo_formal #(
    parameter int LANES = 16
) (
    input logic       clk,
    input logic       mup_in_valid,
    input logic       mup_out_token,
    input logic       mup_dd_valid,
    input logic       commit_now,
    input logic [1:0] sh_format,
    input logic [1:0] cfg_eff_mimo_mode,
    input logic       mimo_init,
    input logic       cfg_mimo_centre_en,
    input logic [6:0] tracked
);

  `include "ldb_params.vh"
  `include "ldb_mimo_params.vh"

  localparam int FILTER_CLOCKS = 10;
  localparam int UPD = (LANES / 4 < 16) ? LANES / 4 : 16;
  localparam int WIN_W = 2 * SMP_W * (2 * UPD + 13);
  localparam int ROW_W = 2 * WIN_W + 4 * MIMO_ERR_W * UPD + 1;
  localparam int APPLY_WORDS = MIMO_D_UPD - MIMO_READ_DELAY + 1;

  logic rst_n = 1'b0;
  logic mup_out_valid;

  always_ff @(posedge clk) rst_n <= 1'b1;

  ldb_mimo_update #(
      .LANES(LANES)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mup_tap_rst_n           ({(2 * MIMO_FILTERS) {rst_n}}),
      .commit_now              (commit_now),
      .sh_format               (sh_format),
      .cfg_eff_mimo_mode       (cfg_eff_mimo_mode),
      .mup_out_mode            (cfg_eff_mimo_mode),
      .cfg_mimo_ctrl_mu_shift  (4'd7),
      .cfg_mimo_ctrl_init_spike(1'b1),
      .mimo_init               (mimo_init),
      .cfg_mimo_cma_r2         (20'd0),
      .cfg_mimo_sing           (16'd0),
      .cfg_mimo_centre_thresh  (8'd0),
      .cfg_mimo_centre_en      (cfg_mimo_centre_en),
      .cfg_mimo_tap_sel_filter (2'd0),
      .cfg_mimo_tap_sel_tap    (4'd0),
      .mup_wr_filter           (2'd0),
      .mup_wr_tap              (4'd0),
      .cfg_mimo_tap_data       (32'd0),
      .mimo_tap_wr             (1'b0),
      .st_mimo_tap             (),
      .mup_in_valid            (mup_in_valid),
      .mup_row_valid           (mup_in_valid),
      .mup_check_valid         (mup_in_valid),
      .mup_grad_valid          ({2{mup_in_valid}}),
      .mup_tap_mask            ('1),
      .mup_x_sym               ('0),
      .mup_y_sym               ('0),
      .mup_win_x               ('0),
      .mup_win_y               ('0),
      .mup_out_valid           (mup_out_valid),
      .mup_out_token           (mup_out_token),
      .mup_dd_err_x            ('0),
      .mup_dd_err_y            ('0),
      .mup_dd_valid            (mup_dd_valid),
      .mup_taps                (),
      .inc_cma_restart         (),
      .inc_mimo_drop           (),
      .inc_mimo_repeat         ()
  );

  // filter: output word n leaves FILTER_CLOCKS clocks after input word n + 1
  logic [FILTER_CLOCKS-1:0] in_pipe;
  logic                     seen_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pipe    <= '0;
      seen_first <= 1'b0;
    end else begin
      in_pipe <= {in_pipe[FILTER_CLOCKS-2:0], mup_in_valid && seen_first};
      if (mup_in_valid) seen_first <= 1'b1;
    end
  end

  assign mup_out_valid = in_pipe[FILTER_CLOCKS-1];

  // one tracked row of the delay line
  logic [6:0] tracked_q;

  always_ff @(posedge clk) tracked_q <= tracked;

  always_comb if (rst_n) assume (tracked == tracked_q);

  logic [9:0] in_words;
  logic [9:0] out_words;
  logic       row_valid;
  logic       row_read;
  logic [9:0] row_word;
  logic       row_kind;
  logic       pending;
  logic [3:0] since;
  logic       pending_kind;
  logic [1:0] pending_mode;
  logic       write_hit;
  logic       read_hit;
  logic [7:0] in_total;
  logic [7:0] read_total;
  logic       primed;
  logic       pending_real;

  assign primed    = in_total >= 8'(MIMO_READ_DELAY);
  assign write_hit = dut.u_delay_line.we && dut.u_delay_line.waddr == tracked;
  assign read_hit  = dut.u_delay_line.re && dut.u_delay_line.raddr == tracked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_words  <= 10'd0;
      out_words <= 10'd0;
      row_valid <= 1'b0;
      row_read  <= 1'b0;
      pending   <= 1'b0;
      in_total  <= 8'd0;
    end else begin
      if (mup_in_valid) in_words <= in_words + 10'd1;
      if (mup_in_valid && in_total != 8'hFF) in_total <= in_total + 8'd1;
      if (dut.u_delay_line.we) out_words <= out_words + 10'd1;

      if (write_hit) begin
        row_valid <= 1'b1;
        row_read  <= 1'b0;
        row_word  <= out_words;
        row_kind  <= dut.u_delay_line.wdata[ROW_W-1];
      end else if (read_hit && primed) begin
        row_read <= 1'b1;
      end

      if (read_hit) begin
        pending      <= 1'b1;
        since        <= 4'd0;
        pending_kind <= row_kind;
        pending_real <= primed;
        read_total   <= in_total;
      end else if (pending && mup_in_valid) begin
        if (since == 4'd0) pending_mode <= cfg_eff_mimo_mode;
        since <= since + 4'd1;
        if (since == 4'(APPLY_WORDS - 1)) pending <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // rows read before input word D_UPD - 8 hold no update and must not be applied
      if (read_hit && primed) begin
        assert (row_valid && !row_read && !write_hit);
        assert (row_word == in_words - 10'(MIMO_READ_DELAY));
      end
      if (pending && mup_in_valid && since == 4'(APPLY_WORDS - 1)) begin
        if (pending_real) begin
          assert (dut.mup_apply_ring == pending_kind);
          assert (dut.mup_apply_mode == pending_mode);
        end else begin
          assert (!dut.mup_apply);
        end
      end

      // invariants that let induction close
      assert (dut.mup_read_addr == 7'(in_words) + 7'(MIMO_DEPTH - MIMO_READ_DELAY));
      assert (dut.mup_row_addr == 7'(out_words));
      assert (in_words == 10'(seen_first) + 10'($countones(in_pipe)) +
              10'($countones(dut.mup_cma_valid)) + out_words);
      if (row_valid) begin
        assert (7'(row_word) == tracked);
        assert (10'(out_words - row_word - 10'd1) < 10'(MIMO_DEPTH));
        assert (dut.u_delay_line.top_bits[tracked] == row_kind);
        if (row_read) assert (10'(in_words - row_word) >= 10'(MIMO_READ_DELAY + 1) &&
                              10'(in_words - row_word) <= 10'(MIMO_DEPTH + 17));
        else assert (10'(in_words - row_word) <= 10'(MIMO_READ_DELAY));
      end else begin
        assert (out_words <= 10'(tracked) && !row_read);
        assert (in_total != 8'hFF && 10'(in_total) <= 10'(tracked) + 10'd17);
      end
      if (in_total != 8'hFF) begin
        assert (in_words == 10'(in_total) && out_words <= in_words);
        if (row_valid) assert (row_word < out_words);
      end
      if (in_total < 8'(MIMO_D_UPD + 1)) assert (8'(dut.mup_skip) + in_total >= 8'(MIMO_D_UPD + 1));
      if (pending) begin
        assert (since <= 4'(APPLY_WORDS - 1));
        if (pending_real && since == 4'd0) assert (dut.u_delay_line.top_q == pending_kind);
        if (pending_real && since != 4'd0) begin
          assert (dut.mup_kind_pipe[since] == pending_kind);
          assert (dut.mup_mode_pipe[since] == pending_mode);
        end
        assert (pending_real == (read_total >= 8'(MIMO_READ_DELAY)));
        if (!pending_real) assert (in_total == read_total + 8'd1 + 8'(since));
        if (pending_real) begin
          assert (row_valid && row_read);
          assert (10'(in_words - row_word) == 10'(MIMO_READ_DELAY + 1) + 10'(since));
        end
      end
    end
  end

endmodule
