module tb_gl_reset;

  `include "ldb_regmap.vh"

  localparam int LANES = 16;
  localparam int ADC_W = 8 * LANES;
  localparam int BEAT_W = 30 * LANES;
  localparam int RESET_CLOCKS = 8;
  localparam int RELEASE_CLOCKS = 16;
  localparam int IDLE_CLOCKS = 200;
  localparam int READY_LIMIT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic adc_valid = 1'b0;
  logic [ADC_W-1:0] adc_xi = '0;
  logic [ADC_W-1:0] adc_xq = '0;
  logic [ADC_W-1:0] adc_yi = '0;
  logic [ADC_W-1:0] adc_yq = '0;
  wire [15:0] tr_phase;
  wire tr_valid;
  wire m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  wire [BEAT_W-1:0] m_axis_tdata;
  wire [2:0] m_axis_tuser;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  int errors = 0;
  int checks = 0;

  always #1.0415 clk = ~clk;

  // the netlist has no parameters
`ifdef LDB_NETLIST
  ldb_top dut (
`else
  ldb_top #(
      .LANES(LANES)
  ) dut (
`endif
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

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  function automatic void check_known(input string when);
    check(!$isunknown(m_axis_tvalid), $sformatf("%s: TVALID is %b", when, m_axis_tvalid));
    check(!$isunknown(pready), $sformatf("%s: PREADY is %b", when, pready));
    check(!$isunknown(pslverr), $sformatf("%s: PSLVERR is %b", when, pslverr));
    check(!$isunknown(irq), $sformatf("%s: irq is %b", when, irq));
    check(!$isunknown(tr_valid), $sformatf("%s: tr_valid is %b", when, tr_valid));
  endfunction

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      #0.1;
      waited++;
    end while (pready !== 1'b1 && waited < READY_LIMIT);
    check(pready === 1'b1, $sformatf("read of %h: no PREADY in %0d clocks", address, READY_LIMIT));
    check(pslverr === 1'b0, $sformatf("read of %h: PSLVERR is %b", address, pslverr));
    data = prdata;
    check(!$isunknown(data), $sformatf("read of %h: PRDATA is %h", address, data));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    logic [31:0] data;

    // reset from an unknown state
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(negedge clk);
    check(m_axis_tvalid === 1'b0, $sformatf("in reset: TVALID is %b", m_axis_tvalid));
    check(pready === 1'b0, $sformatf("in reset: PREADY is %b", pready));
    check_known("in reset");

    rst_n = 1'b1;
    repeat (RELEASE_CLOCKS) @(negedge clk);
    check_known("after reset");
    check(m_axis_tvalid === 1'b0, $sformatf("after reset: TVALID is %b", m_axis_tvalid));
    check(irq === 1'b0, $sformatf("after reset: irq is %b", irq));

    // registers with fixed reset values
    apb_read(ADDR_ID, data);
    check(data === RST_ID, $sformatf("ID reads %h", data));
    apb_read(ADDR_PARAMS, data);
    check(data[31:PARAMS_VERSION_LSB] === RST_VERSION && data[PARAMS_VERSION_LSB-1:0] === LANES,
          $sformatf("PARAMS reads %h", data));
    apb_read(ADDR_STATUS, data);
    apb_read(ADDR_IRQ_STATUS, data);
    check(data === 32'h0, $sformatf("IRQ_STATUS reads %h", data));

    // outputs stay known with no traffic
    repeat (IDLE_CLOCKS) begin
      @(negedge clk);
      check_known("idle");
    end

    if (errors == 0) $display("PASS gl_reset checks=%0d", checks);
    else $display("FAIL gl_reset checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
