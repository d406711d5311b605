`default_nettype none

module ldb_regs_apb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        psel,
    input  wire        pwrite,
    // the byte offset is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    output reg         apb_write,
    output reg  [13:0] apb_word,
    output reg  [31:0] apb_wdata,
    output reg  [ 3:0] apb_strb,
    output wire        apb_access,
    input  wire        apb_wait,
    input  wire        apb_error,
    input  wire [31:0] apb_rdata,
    output reg  [31:0] prdata,
    output reg         pready,
    output reg         pslverr
);

  // Samples of the bus, taken in every clock. The master holds the address, data and strobes from
  // the setup phase to the end of the access, so the first access clock already sees them here.
  reg sel_q;

  always @(posedge clk) begin
    sel_q     <= psel;
    apb_write <= pwrite;
    apb_word  <= paddr[15:2];
    apb_wdata <= pwdata;
    apb_strb  <= pstrb;
  end

  // The sample of the completing clock still shows the old access in the clock after it, so
  // that clock is passed over.
  reg answered;

  assign apb_access = rst_n && sel_q && !pready && !answered;

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered <= 1'b0;
      pready   <= 1'b0;
      pslverr  <= 1'b0;
      prdata   <= 32'd0;
    end else begin
      answered <= pready;
      pready   <= apb_access && !apb_wait;
      pslverr  <= apb_access && !apb_wait && apb_error;
      prdata   <= (apb_access && !apb_wait && !apb_write && !apb_error) ? apb_rdata : 32'd0;
    end
  end

endmodule

`default_nettype wire
