module tb_gl_reset;

  import ldb_tb_pkg::*;

  parameter int LANES = 16;

  localparam int RESET_CLOCKS = 8;
  localparam int RELEASE_CLOCKS = 16;
  localparam int IDLE_CLOCKS = 200;
  localparam int READY_LIMIT = 64;
  localparam int WATCHDOG_CLOCKS = 4000;

  `include "ldb_tb_top.svh"

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
  endfunction

  function automatic void check_known(input string when);
    check(!$isunknown(m_axis_tvalid), $sformatf("%s: TVALID is %b", when, m_axis_tvalid));
    check(!$isunknown(pready), $sformatf("%s: PREADY is %b", when, pready));
    check(!$isunknown(pslverr), $sformatf("%s: PSLVERR is %b", when, pslverr));
    check(!$isunknown(irq), $sformatf("%s: irq is %b", when, irq));
    check(!$isunknown(tr_valid), $sformatf("%s: tr_valid is %b", when, tr_valid));
  endfunction

  // A read that never sees PREADY is ended by the watchdog, so the wait is counted here.
  task automatic read_known(input logic [15:0] address, output logic [31:0] data);
    longint started;
    logic error;
    started = cycle;
    apb_transfer(1'b0, address, 32'h0, 4'h0, data, error);
    check(cycle - started <= READY_LIMIT, $sformatf(
          "read of %h: PREADY after %0d clocks", address, cycle - started));
    check(error === 1'b0, $sformatf("read of %h: PSLVERR is %b", address, error));
    check(!$isunknown(data), $sformatf("read of %h: PRDATA is %h", address, data));
  endtask

  initial begin
    logic [31:0] data;

    bench = "gl_reset";
    watchdog_limit = WATCHDOG_CLOCKS;
    ready_mode = READY_ALWAYS;

    // reset from an unknown state, before the first clock edge
    #0.1 rst_n = 1'b0;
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
    read_known(ADDR_ID, data);
    check(data === RST_ID, $sformatf("ID reads %h", data));
    read_known(ADDR_PARAMS, data);
    check(data[31:PARAMS_VERSION_LSB] === RST_VERSION && data[PARAMS_VERSION_LSB-1:0] === LANES,
          $sformatf("PARAMS reads %h", data));
    read_known(ADDR_STATUS, data);
    read_known(ADDR_IRQ_STATUS, data);
    check(data === 32'h0, $sformatf("IRQ_STATUS reads %h", data));

    // outputs stay known with no traffic
    repeat (IDLE_CLOCKS) begin
      @(negedge clk);
      check_known("idle");
    end

    finish_run(bench);
  end

endmodule
