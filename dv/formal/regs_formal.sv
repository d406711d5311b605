module regs_formal #(
    parameter int LANES = 16
) (
    input logic                clk,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        15:0] paddr,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic                adc_valid,
    input logic                pk_token_out,
    input logic                cdc_done,
    input logic                st_cap_busy,
    input logic                st_cap_done,
    input logic [24*LANES-1:0] cap_rdata
);

  `include "ldb_regmap.vh"

  localparam int LEVELS = ($clog2(LANES) + 1) / 2;
  localparam int WAIT_MAX = LEVELS + 1;
  localparam int ADDR_W = 22;

  logic        rst_n = 1'b0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        ing_token_in;
  logic        commit_now;
  logic        cdc_start;
  logic        busy;
  logic        stall;
  logic        cap_addr_wr;
  logic [ 5:0] cap_word;
  logic [15:0] cap_lane;
  logic [23:0] st_cap_data;
  logic        st_cap_ready;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // the top feeds the block from the last stage of the reset tree, one clock after rst_n
  logic [14:0] rst_group_n = '0;

  always_ff @(posedge clk) rst_group_n <= {15{rst_n}};

  ldb_regs #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_group_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (3'd0),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .adc_valid        (adc_valid),
      .ing_token_in     (ing_token_in),
      .commit_now       (commit_now),
      .pk_token_out     (pk_token_out),
      .cdc_start        (cdc_start),
      .cdc_done         (cdc_done),
      .regs_commit_busy (busy),
      .regs_stall       (stall),
      .seq_bank_req     (1'b0),
      .cap_addr_wr      (cap_addr_wr),
      .cfg_cap_addr_word(cap_word),
      .cfg_cap_addr_lane(cap_lane),
      .st_cap_busy      (st_cap_busy),
      .st_cap_done      (st_cap_done),
      .st_cap_data      (st_cap_data),
      .st_cap_ready     (st_cap_ready)
  );

  ldb_capture_read #(
      .LANES(LANES)
  ) u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .cap_read (st_cap_done),
      .cap_write(cap_addr_wr),
      .cap_word (cap_word),
      .cap_lane (cap_lane),
      .cap_rdata(cap_rdata),
      .cap_entry(st_cap_data),
      .cap_ready(st_cap_ready),
      .cap_fetch()
  );

  // apb master
  logic        setup_q = 1'b0;
  logic        waiting_q = 1'b0;
  logic        pwrite_q;
  logic [15:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;

  always_ff @(posedge clk) begin
    setup_q   <= psel && !penable;
    waiting_q <= psel && penable && !pready;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
  end

  always_comb begin
    if (!psel) assume (!penable);
    if (setup_q || waiting_q) begin
      assume (psel && penable);
      assume (pwrite == pwrite_q && paddr == paddr_q && pwdata == pwdata_q && pstrb == pstrb_q);
    end
  end

  // shadow fields seen by the units
  logic [2047:0] shadow;
  logic [2047:0] shadow_q;

  assign shadow = 2048'({
      dut.sh_ing_skew_int, dut.sh_ing_skew_coef, dut.sh_cd_disp, dut.sh_cd_trim, dut.sh_cd_edge,
      dut.sh_sec_ctrl_bypass, dut.sh_sec_ctrl_taylor2, dut.sh_sec_ctrl_smooth_en,
      dut.sh_sec_ctrl_taps, dut.sh_sec_disp, dut.sh_sec_gamma, dut.sh_sec_smooth, dut.sh_sec_coef,
      dut.sh_mimo_taps, dut.sh_cpr_win, dut.sh_format, dut.sh_llr_scale
  });

  always_ff @(posedge clk) shadow_q <= shadow;

  // Capture read-out wait states, counted once the access logic has left reset. The register block
  // decides a wait from status sampled a clock earlier, so the read-out state is checked as it was
  // in the clock of the decision.
  logic [3:0] wait_clocks;
  logic       read_prev_q;
  logic       write_prev_q;
  logic [ADDR_W-1:0] addr_prev_q;
  logic [ADDR_W-1:0] addr_q;
  logic [1:0] settle_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !dut.cap_wait) wait_clocks <= 4'd0;
    else if (wait_clocks != 4'hF) wait_clocks <= wait_clocks + 4'd1;
    read_prev_q  <= u_read.read_prev;
    write_prev_q <= u_read.write_prev;
    addr_prev_q  <= u_read.addr_prev;
    addr_q       <= {cap_word, cap_lane};
    settle_q     <= u_read.settle;
  end

  always_comb begin
    if (rst_n) begin
      if (busy && !dut.regs_bank_busy) assert (shadow == shadow_q);
      if (pslverr) assert (psel && penable && pready);
      assert (wait_clocks <= 4'(WAIT_MAX));
      if (wait_clocks != 4'd0) begin
        assert (read_prev_q && !write_prev_q && addr_prev_q == addr_q);
        assert (settle_q >= 2'(wait_clocks - 4'd1));
      end
    end
  end

endmodule
