module top_formal #(
    parameter int LANES = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adc_valid,
    input logic [ 8*LANES-1:0] adc_xi,
    input logic [ 8*LANES-1:0] adc_xq,
    input logic [ 8*LANES-1:0] adc_yi,
    input logic [ 8*LANES-1:0] adc_yq,
    input logic                m_axis_tready,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        15:0] paddr,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic [         2:0] pprot
);

  logic                started = 1'b0;
  logic [        15:0] tr_phase;
  logic                tr_valid;
  logic                m_axis_tvalid;
  logic [30*LANES-1:0] m_axis_tdata;
  logic [         2:0] m_axis_tuser;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;

  // reset is applied in the first clock and may be applied again later
  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  ldb_top #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .tr_phase     (tr_phase),
      .tr_valid     (tr_valid),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // apb master
  logic        setup_q = 1'b0;
  logic        waiting_q = 1'b0;
  logic        pwrite_q;
  logic [15:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;
  logic [ 2:0] pprot_q;

  always_ff @(posedge clk) begin
    setup_q   <= psel && !penable;
    waiting_q <= psel && penable && !pready;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
    pprot_q   <= pprot;
  end

  always_comb begin
    if (!psel) assume (!penable);
    if (setup_q || waiting_q) begin
      assume (psel && penable);
      assume (pwrite == pwrite_q && paddr == paddr_q && pwdata == pwdata_q);
      assume (pstrb == pstrb_q && pprot == pprot_q);
    end
  end

  // slave rules
  logic completing;

  assign completing = psel && penable && pready;

  // The reset tree releases from its root, so no copy is released ahead of its parent. Stated
  // here, this keeps the induction from starting in a tree that releases out of order.
  always_comb begin
    if (dut.u_rst_sync.sync_q) assert (dut.u_rst_sync.meta_q);
    if (|dut.u_rst_sync.u_tree.g_stage[1].value) assert (dut.u_rst_sync.sync_q);
    for (int leaf = 0; leaf < dut.RST_COPIES; leaf++)
      if (dut.rst_sync_n[leaf])
        assert (dut.u_rst_sync.u_tree.g_stage[1].value[leaf/dut.u_rst_sync.u_tree.BRANCH]);
  end

  always_comb begin
    if (pready) assert (&dut.rst_sync_n);
    if (pslverr) assert (completing);
    if (!(completing && !pwrite && !pslverr)) assert (prdata == 32'd0);
  end

  // stream held while stalled
  logic                pack_rst_n;
  logic                stalled_q = 1'b0;
  logic [30*LANES-1:0] tdata_q;
  logic [         2:0] tuser_q;

  assign pack_rst_n = dut.u_llr_pack.rst_n;

  always_ff @(posedge clk) begin
    stalled_q <= m_axis_tvalid && !m_axis_tready && pack_rst_n;
    tdata_q   <= m_axis_tdata;
    tuser_q   <= m_axis_tuser;
  end

  always_comb begin
    if (!pack_rst_n) assert (!m_axis_tvalid);
    if (stalled_q && pack_rst_n) begin
      assert (m_axis_tvalid);
      assert (m_axis_tdata == tdata_q && m_axis_tuser == tuser_q);
    end
  end

endmodule
