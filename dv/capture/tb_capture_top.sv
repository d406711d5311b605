module tb_capture_top #(
    parameter int LANES = 16
);

  import ldb_tb_pkg::*;

  localparam int WORDS = 64;
  localparam int LEVELS = ($clog2(LANES) + 1) / 2;
  localparam int SMP_BUS = 20 * LANES;
  localparam int SYM_BUS = 12 * LANES;
  localparam int WATCHDOG_CLOCKS = 400000;
  localparam int POLL_LIMIT = 5000;


  localparam int IRQ_LOCK_LOST = 1;
  localparam int IRQ_LOS = 2;
  localparam int IRQ_CMA_RESTART = 3;
  localparam int IRQ_CAP_DONE = 4;
  localparam int IRQ_SLIP = 5;

  localparam int TAP_LLR = 11;
  localparam int TAP_ADC = 12;

  localparam int TRIG_LOS = 1;
  localparam int TRIG_LOCK = 2;
  localparam int TRIG_CMA = 4;
  localparam int TRIG_SLIP = 8;

  `include "ldb_tb_top.svh"

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
  endfunction

  string test_name;

  // CAP_CTRL as written over APB, seen from the clock after the write
  logic [31:0] ctrl_image = '0;
  wire apb_done = psel && penable && pready && dut.rst_sync_n[dut.RST_CAPTURE];
  wire ctrl_write = apb_done && pwrite && !pslverr && (paddr[15:2] == ADDR_CAP_CTRL[15:2]) &&
      pstrb[0];

  always @(posedge clk or negedge dut.rst_sync_n[dut.RST_CAPTURE]) begin
    if (!dut.rst_sync_n[dut.RST_CAPTURE]) ctrl_image <= '0;
    else if (ctrl_write) ctrl_image <= pwdata;
  end

  // clocks of every access phase with PREADY low
  longint held_clocks = 0;

  always @(posedge clk) begin
    if (psel && penable && !pready && dut.rst_sync_n[dut.RST_CAPTURE]) held_clocks++;
  end

  // model hooks, on the nets of ldb_top
  wire model_clk = clk;
  wire model_rst_n = dut.rst_sync_n[dut.RST_CAPTURE];
  wire model_start = ctrl_write && pwdata[0];
  wire [3:0] model_tap = ctrl_image[4:1];
  wire model_pol = ctrl_image[5];
  wire [3:0] model_trig = ctrl_image[11:8];
  wire model_los = dut.st_los;
  wire model_lock = dut.ev_lock_lost;
  wire model_cma = dut.inc_cma_restart;
  wire model_slip = (dut.inc_slip_x != 0) || (dut.inc_slip_y != 0);
  wire model_busy = dut.st_cap_busy;
  wire model_done = dut.st_cap_done;
  wire model_event = dut.ev_cap_done;
  wire [23:0] model_data = dut.st_cap_data;

  wire [BEAT_W-1:0] model_llr = dut.dmp_llr_out;
  wire [1:0] model_llr_format = dut.dmp_format_out;

  // boundary buses, the section outputs from the section instances themselves
  function automatic logic [SMP_BUS-1:0] sample_bus(input int tap, input bit pol);
    case (tap)
      0: return pol ? dut.ing_y_out : dut.ing_x_out;
      1: return pol ? dut.cdb_y_out : dut.cdb_x_out;
      2:
      return pol ? dut.u_dbp_chain.g_section[0].u_section.sec_y_out :
          dut.u_dbp_chain.g_section[0].u_section.sec_x_out;
      3:
      return pol ? dut.u_dbp_chain.g_section[1].u_section.sec_y_out :
          dut.u_dbp_chain.g_section[1].u_section.sec_x_out;
      4:
      return pol ? dut.u_dbp_chain.g_section[2].u_section.sec_y_out :
          dut.u_dbp_chain.g_section[2].u_section.sec_x_out;
      5:
      return pol ? dut.u_dbp_chain.g_section[3].u_section.sec_y_out :
          dut.u_dbp_chain.g_section[3].u_section.sec_x_out;
      6:
      return pol ? dut.u_dbp_chain.g_section[4].u_section.sec_y_out :
          dut.u_dbp_chain.g_section[4].u_section.sec_x_out;
      default:
      return pol ? dut.u_dbp_chain.g_section[5].u_section.sec_y_out :
          dut.u_dbp_chain.g_section[5].u_section.sec_x_out;
    endcase
  endfunction

  function automatic logic [SYM_BUS-1:0] symbol_bus(input int tap, input bit pol);
    case (tap)
      8: return pol ? dut.mimo_y_out : dut.mimo_x_out;
      9: return pol ? dut.foe_y_out : dut.foe_x_out;
      default: return pol ? dut.cpr_y_out : dut.cpr_x_out;
    endcase
  endfunction

  function automatic bit section_valid(input int section);
    case (section)
      0: return dut.u_dbp_chain.g_section[0].u_section.sec_valid_out;
      1: return dut.u_dbp_chain.g_section[1].u_section.sec_valid_out;
      2: return dut.u_dbp_chain.g_section[2].u_section.sec_valid_out;
      3: return dut.u_dbp_chain.g_section[3].u_section.sec_valid_out;
      4: return dut.u_dbp_chain.g_section[4].u_section.sec_valid_out;
      default: return dut.u_dbp_chain.g_section[5].u_section.sec_valid_out;
    endcase
  endfunction

  function automatic bit boundary_valid(input int tap);
    case (tap)
      0: return dut.ing_valid_out;
      1: return dut.cdb_valid_out;
      2, 3, 4, 5, 6, 7: return section_valid(tap - 2);
      8: return dut.mimo_valid_out;
      9: return dut.foe_valid_out;
      10: return dut.cpr_valid_out;
      11: return dut.dmp_valid_out;
      default: return adc_valid;
    endcase
  endfunction

  // every CAP_CTRL write, so that the model decides which are refused
  wire model_write = psel && penable && pready && pwrite && (paddr[15:2] == ADDR_CAP_CTRL[15:2]) &&
      pstrb[0] && dut.rst_sync_n[dut.RST_CAPTURE];
  wire [3:0] model_write_tap = pwdata[4:1];
  wire model_write_pol = pwdata[5];
  wire model_error = pslverr;

`define CAPTURE_APB
  `include "capture_model.svh"
`undef CAPTURE_APB

  // host tasks
  // a capture needs 64 words, so the read straight after the START meets it running
  task automatic start(input int tap, input bit pol, input int trig);
    logic [31:0] data;
    apb_write(ADDR_CAP_CTRL, {20'd0, 4'(trig), 2'd0, pol, 4'(tap), 1'b1});
    apb_read(ADDR_CAP_DATA, data, 1'b1);
    check(data === 32'd0, "CAP_DATA read during a capture returned data");
  endtask

  task automatic poll_done();
    logic [31:0] status;
    int polls = 0;
    do begin
      apb_read(ADDR_CAP_STATUS, status);
      polls++;
      if (polls > POLL_LIMIT) $fatal(1, "%s: capture never completed", test_name);
    end while (status[1:0] != 2'b10);
  endtask

  task automatic check_interrupt();
    check(irq === 1'b1, "irq low with CAP_DONE enabled after a capture");
    apb_expect(ADDR_IRQ_STATUS, 32'd1 << IRQ_CAP_DONE, 32'd1 << IRQ_CAP_DONE);
    apb_write(ADDR_IRQ_STATUS, 32'd1 << IRQ_CAP_DONE);
    apb_expect(ADDR_IRQ_STATUS, 32'd1 << IRQ_CAP_DONE, 32'd0);
    @(negedge clk);
    check(irq === 1'b0, "irq still high after CAP_DONE was cleared");
  endtask

  // a read right after the address write waits exactly L + 2 clocks
  task automatic read_entry(input int word, input int lane);
    logic [31:0] data;
    logic [23:0] expected;
    longint held_before;
    int held_expected;
    expected = (lane < LANES) ? m_kept[word][lane] : 24'd0;
    // the read-out pipeline, the wait state of the access and the clock of the ready sample
    held_expected = LEVELS + 2;
    apb_write(ADDR_CAP_ADDR, {8'd0, 16'(lane), 2'd0, 6'(word)});
    held_before = held_clocks;
    apb_read(ADDR_CAP_DATA, data);
    check(held_clocks - held_before == held_expected, $sformatf(
          "CAP_DATA read after the address write waited %0d clocks, expected %0d",
          held_clocks - held_before,
          held_expected
          ));
    check(data === {8'd0, expected}, $sformatf(
          "word %0d lane %0d read %h, expected %h", word, lane, data, expected));
  endtask

  task automatic read_some(input int words);
    for (int index = 0; index < words; index++) begin
      int word;
      word = (index == 0) ? 0 : (index == words - 1) ? WORDS - 1 : $urandom_range(WORDS - 1);
      for (int lane = 0; lane < LANES; lane++) read_entry(word, lane);
    end
    read_entry(7, LANES);
  endtask

  task automatic capture(input int tap, input bit pol, input int words_read);
    start(tap, pol, 0);
    poll_done();
    check(m_tap == tap && m_pol == pol, "model did not take the tap");
    check_interrupt();
    read_some(words_read);
  endtask

  // one clock of an event on its ldb_top net, seen by the register block and the capture alike
  task automatic pulse_event(input int trig);
    @(negedge clk);
    case (trig)
      TRIG_LOCK: force dut.ev_lock_lost = 1'b1;
      TRIG_CMA:  force dut.inc_cma_restart = 1'b1;
      TRIG_SLIP: force dut.inc_slip_y = 9'd1;
      default:   force dut.st_los = 1'b1;
    endcase
    @(negedge clk);
    case (trig)
      TRIG_LOCK: release dut.ev_lock_lost;
      TRIG_CMA:  release dut.inc_cma_restart;
      TRIG_SLIP: release dut.inc_slip_y;
      default:   ;
    endcase
  endtask

  task automatic triggered(input int trig, input int tap, input int irq_bit);
    logic [31:0] status;
    start(tap, 1'b1, trig);
    repeat (100) @(negedge clk);
    apb_read(ADDR_CAP_STATUS, status);
    check(status[1:0] == 2'b01 && m_state == M_ARMED, $sformatf(
          "armed capture on TRIG %0d did not wait for its event: status %b, model state %0d",
          trig,
          status[1:0],
          m_state
          ));
    pulse_event(trig);
    if (trig == TRIG_LOS) begin
      repeat (20) @(negedge clk);
      release dut.st_los;
    end
    poll_done();
    check(m_fire_clock > m_start_clock, "trigger did not fire on its event");
    apb_expect(ADDR_IRQ_STATUS, 32'd1 << irq_bit, 32'd1 << irq_bit);
    apb_write(ADDR_IRQ_STATUS, 32'h1FF);
    read_some(2);
  endtask

  initial begin
    logic [31:0] data;

    if (!$value$plusargs("NAME=%s", test_name)) test_name = "capture_top";
    bench = test_name;
    watchdog_limit = WATCHDOG_CLOCKS;
    adc_source = ADC_RANDOM;
    adc_gap_percent = 30;
    adc_on = 1'b1;
    reset_block(4);
    repeat (4) @(negedge clk);

    // nothing held after reset
    apb_expect(ADDR_CAP_STATUS, 32'hFFFF_FFFF, 32'd0);
    apb_expect(ADDR_CAP_DATA, 32'hFFFF_FFFF, 32'd0);
    apb_write(ADDR_IRQ_ENABLE, 32'd1 << IRQ_CAP_DONE);

    // let the chain fill, then every tap
    repeat (400) @(negedge clk);
    for (int tap = 0; tap <= TAP_ADC; tap++) capture(tap, tap[0], 3);
    capture(TAP_LLR, 1'b0, 3);

    // triggers on the events of the register block
    apb_write(ADDR_IRQ_ENABLE, 32'd0);
    triggered(TRIG_LOCK, 8, IRQ_LOCK_LOST);
    triggered(TRIG_CMA, 2, IRQ_CMA_RESTART);
    // random samples slip the phase search often, so its threshold is raised out of reach
    apb_write(ADDR_CPR_SLIP, 32'h0000_FFFF);
    repeat (200) @(negedge clk);
    apb_write(ADDR_IRQ_STATUS, 32'h1FF);
    triggered(TRIG_SLIP, 10, IRQ_SLIP);
    apb_write(ADDR_CPR_SLIP, 32'h0000_1C00);
    triggered(TRIG_LOS, 0, IRQ_LOS);
    apb_write(ADDR_IRQ_ENABLE, 32'd1 << IRQ_CAP_DONE);

    // a new START during a capture, refused while it changes the tap or polarization
    start(5, 1'b0, 0);
    repeat (30) @(negedge clk);
    apb_write(ADDR_CAP_CTRL, {20'd0, 4'd0, 2'd0, 1'b1, 4'd9, 1'b1}, 1'b1);
    apb_write(ADDR_CAP_CTRL, {20'd0, 4'd0, 2'd0, 1'b1, 4'd5, 1'b0}, 1'b1);
    apb_expect(ADDR_CAP_CTRL, 32'hFFE, 32'(5 << 1));
    start(5, 1'b0, 0);
    poll_done();
    check(m_tap == 5 && !m_pol, "new START did not restart the capture");
    check(refusals == 2, $sformatf("%0d CAP_CTRL writes refused, 2 expected", refusals));
    check_interrupt();
    read_some(2);

    // reset in mid-capture
    start(1, 1'b0, 0);
    repeat (30) @(negedge clk);
    reset_block(3);
    repeat (4) @(negedge clk);
    apb_expect(ADDR_CAP_STATUS, 32'hFFFF_FFFF, 32'd0);
    apb_expect(ADDR_CAP_DATA, 32'hFFFF_FFFF, 32'd0);
    check(irq === 1'b0, "irq after reset");
    apb_write(ADDR_IRQ_ENABLE, 32'd1 << IRQ_CAP_DONE);
    capture(TAP_ADC, 1'b1, 2);

    check(completions == 20, $sformatf("%0d captures completed, 20 expected", completions));
    check(abandoned == 2, $sformatf("%0d captures abandoned, 2 expected", abandoned));
    if (errors == 0) $display("PASS %s checks=%0d", test_name, checks);
    $finish;
  end

endmodule
