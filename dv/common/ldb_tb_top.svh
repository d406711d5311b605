// ldb_top with its checkers, clock, adc driver, llr sink and apb master. The
// including module has parameter LANES and defines three functions that the
// harness calls: adc_word_sent, beat_taken and register_written.

localparam int ADC_W = 8 * LANES;
localparam int BEAT_W = 30 * LANES;

// adc sources
localparam int ADC_CASE = 0;
localparam int ADC_RANDOM = 1;
localparam int ADC_LEVEL = 2;

// sink patterns
localparam int READY_ALWAYS = 0;
localparam int READY_RANDOM = 1;
localparam int READY_DUTY = 2;
localparam int READY_SPARSE = 3;

// Both start from their declarations, so that neither changes at time zero. An initial assignment
// from the random start value can make a falling clock edge before reset is applied.
logic clk = 1'b0;
logic rst_n = 1'b1;
bit reset_applied = 1'b0;
logic adc_valid;
logic [ADC_W-1:0] adc_xi;
logic [ADC_W-1:0] adc_xq;
logic [ADC_W-1:0] adc_yi;
logic [ADC_W-1:0] adc_yq;
wire [15:0] tr_phase;
wire tr_valid;
wire m_axis_tvalid;
logic m_axis_tready;
wire [BEAT_W-1:0] m_axis_tdata;
wire [2:0] m_axis_tuser;
logic psel;
logic penable;
logic pwrite;
logic [15:0] paddr;
logic [31:0] pwdata;
logic [3:0] pstrb;
logic [2:0] pprot;
wire [31:0] prdata;
wire pready;
wire pslverr;
wire irq;

longint cycle;
longint watchdog_limit;
bit adc_on;
int adc_source;
int adc_gap_percent;
int adc_peak;
logic [7:0] adc_level;
longint adc_words_sent;
int ready_mode;
int ready_period;
int ready_high;
int ready_percent;
bit [1:0] ready_history;
longint beats_taken;

initial begin
  adc_valid = 1'b0;
  adc_xi = '0;
  adc_xq = '0;
  adc_yi = '0;
  adc_yq = '0;
  m_axis_tready = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  pprot = '0;
  cycle = 0;
  watchdog_limit = 64'd1000000;
  adc_on = 1'b0;
  adc_source = ADC_CASE;
  adc_gap_percent = 0;
  adc_peak = 0;
  adc_level = '0;
  adc_words_sent = 0;
  ready_mode = READY_ALWAYS;
  ready_period = 3;
  ready_high = 1;
  ready_percent = 50;
  ready_history = 2'b11;
  beats_taken = 0;
end

// 480 MHz
always #1.0416 clk = ~clk;

// the monitors are gated by rst_n alone, so no clock edge may come before the first reset
always @(negedge rst_n) reset_applied = 1'b1;

always @(posedge clk or negedge clk) begin
  if (!reset_applied) $fatal(1, "%s: clock edge at %0t before reset was applied", ldb_tb_pkg::bench, $time);
end

// A netlist has no parameters, and its inner nets lose their names, so the checkers
// that bind to them are left out and the reset needs no force.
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

// checkers
bind ldb_regs ldb_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);

`ifndef LDB_NETLIST
bind ldb_top ldb_access_chk #(
    .LANES (LANES),
    .COPIES(RST_COPIES)
) u_access_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n),
    .psel      (psel),
    .penable   (penable),
    .pready    (pready)
);
`endif

bind ldb_regs ldb_commit_chk u_commit_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .adc_valid       (adc_valid),
    .ing_token_in    (ing_token_in),
    .commit_now      (commit_now),
    .pk_token_out    (pk_token_out),
    .cdc_start       (cdc_start),
    .regs_commit_busy(regs_commit_busy),
    .regs_stall      (regs_stall),
    .regs_bank_done  (regs_bank_done)
);

`ifndef LDB_NETLIST
bind ldb_llr_pack ldb_axis_chk #(
    .DATA_W(30 * LANES),
    .USER_W(3)
) u_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tuser (m_axis_tuser)
);
`endif

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > watchdog_limit) $fatal(1, "%s: watchdog after %0d clocks", ldb_tb_pkg::bench, cycle);
end

// The synchronizer output is held high while rst_n falls, so that every unit
// sees the edge of its asynchronous reset whatever its random initial value.
task automatic reset_block(input int hold_clocks);
`ifdef LDB_NETLIST
  #0.1 rst_n = 1'b0;
  #0.1;
`else
  force dut.rst_sync_n = '1;
  #0.1 rst_n = 1'b0;
  #0.1 release dut.rst_sync_n;
`endif
  repeat (hold_clocks) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic wait_clocks(input int count);
  repeat (count) @(posedge clk);
endtask

// adc driver, ADC_RANDOM samples over the whole 8-bit range or within +-adc_peak
function automatic bit [ldb_tb_pkg::ADC_BUS_MAX-1:0] random_adc_bus();
  bit [ldb_tb_pkg::ADC_BUS_MAX-1:0] bus;
  for (int lane = 0; lane < LANES; lane++) begin
    if (adc_peak == 0) bus[8*lane+:8] = 8'($urandom);
    else bus[8*lane+:8] = 8'($urandom_range(2 * adc_peak) - adc_peak);
  end
  return bus;
endfunction

always @(negedge clk) begin
  bit [ldb_tb_pkg::ADC_BUS_MAX-1:0] xi, xq, yi, yq;
  if (adc_on && ($urandom_range(99) >= adc_gap_percent)) begin
    if (adc_source == ADC_CASE) begin
      ldb_tb_pkg::adc_next(int'(tr_phase), xi, xq, yi, yq);
    end else if (adc_source == ADC_LEVEL) begin
      xi = {(ldb_tb_pkg::ADC_BUS_MAX / 8) {adc_level}};
      xq = xi;
      yi = xi;
      yq = xi;
    end else begin
      xi = random_adc_bus();
      xq = random_adc_bus();
      yi = random_adc_bus();
      yq = random_adc_bus();
    end
    adc_xi <= xi[ADC_W-1:0];
    adc_xq <= xq[ADC_W-1:0];
    adc_yi <= yi[ADC_W-1:0];
    adc_yq <= yq[ADC_W-1:0];
    adc_valid <= 1'b1;
    adc_words_sent++;
    adc_word_sent(xi, xq, yi, yq);
  end else begin
    adc_valid <= 1'b0;
    // the bus moves in idle clocks too, where the design must ignore it
    if (adc_source == ADC_RANDOM) begin
      adc_xi <= ADC_W'(random_adc_bus());
      adc_xq <= ADC_W'(random_adc_bus());
      adc_yi <= ADC_W'(random_adc_bus());
      adc_yq <= ADC_W'(random_adc_bus());
    end
  end
end

task automatic run_words(input int count, input int gap_percent);
  longint target;
  adc_gap_percent = gap_percent;
  target = adc_words_sent + count;
  adc_on = 1'b1;
  while (adc_words_sent < target) @(negedge clk);
  adc_on = 1'b0;
endtask

// llr sink, READY_RANDOM keeps TREADY high in at least ready_high of any three clocks
always @(negedge clk) begin
  bit ready;
  case (ready_mode)
    READY_ALWAYS: ready = 1'b1;
    READY_DUTY: ready = (cycle % ready_period) < ready_high;
    READY_SPARSE: ready = $urandom_range(99) < ready_percent;
    default: begin
      ready = $urandom_range(1) == 1;
      if (int'(ready_history[0]) + int'(ready_history[1]) + int'(ready) < ready_high) ready = 1'b1;
    end
  endcase
  ready_history = {ready_history[0], ready};
  m_axis_tready <= ready;
end

always @(posedge clk) begin
  if (rst_n && m_axis_tvalid && m_axis_tready) begin
    beats_taken++;
    beat_taken(m_axis_tdata, m_axis_tuser);
  end
end

// apb master
`include "ldb_tb_apb.svh"

task automatic apb_write(input logic [15:0] address, input logic [31:0] data,
                         input bit expect_error = 1'b0);
  logic [31:0] unused;
  logic error;
  apb_transfer(1'b1, address, data, 4'hF, unused, error);
  ldb_tb_pkg::check(error === expect_error, $sformatf(
                    "write %h to %h: PSLVERR %b, expected %b", data, address, error, expect_error));
  ldb_tb_pkg::check(unused === 32'h0, $sformatf("write to %h: PRDATA %h", address, unused));
  if (error === 1'b0) register_written(address, data);
endtask

task automatic apb_read(input logic [15:0] address, output logic [31:0] data,
                        input bit expect_error = 1'b0);
  logic error;
  apb_transfer(1'b0, address, 32'h0, 4'h0, data, error);
  ldb_tb_pkg::check(error === expect_error, $sformatf(
                    "read of %h: PSLVERR %b, expected %b", address, error, expect_error));
  if ($isunknown(data)) ldb_tb_pkg::fail($sformatf("read of %h returned unknown bits", address));
endtask

task automatic apb_expect(input logic [15:0] address, input logic [31:0] mask,
                          input logic [31:0] value);
  logic [31:0] data;
  apb_read(address, data);
  ldb_tb_pkg::check((data & mask) === (value & mask), $sformatf(
                    "register %h reads %h, expected %h under mask %h", address, data, value, mask));
endtask

// register plan of a case, lines "phase address data"
task automatic load_registers(input string path, input int phase);
  int file;
  int line_phase;
  int address;
  int data;
  file = $fopen(path, "r");
  if (file == 0) $fatal(1, "%s: cannot open %s", ldb_tb_pkg::bench, path);
  while ($fscanf(file, "%d %h %h", line_phase, address, data) == 3)
    if (line_phase == phase) apb_write(16'(address), 32'(data));
  $fclose(file);
endtask
