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

  // Samples of the bus. The master holds the address, data and strobes from the setup phase to the
  // end of the access, so they are taken once. PSEL is taken twice, so that an access is decoded in
  // its second clock and reads the status that was sampled in its first.
  reg sel_q;
  reg sel_q2;

  always @(posedge clk) begin
    sel_q     <= psel;
    sel_q2    <= sel_q;
    apb_write <= pwrite;
    apb_word  <= paddr[15:2];
    apb_wdata <= pwdata;
    apb_strb  <= pstrb;
  end

  // PSEL still shows a completed access in the two clocks after it, so those are passed over.
  reg [1:0] answered;

  assign apb_access = rst_n && sel_q2 && !pready && (answered == 2'b00);

  // response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered <= 2'b00;
      pready   <= 1'b0;
      pslverr  <= 1'b0;
      prdata   <= 32'd0;
    end else begin
      answered <= {answered[0], pready};
      pready   <= apb_access && !apb_wait;
      pslverr  <= apb_access && !apb_wait && apb_error;
      prdata   <= (apb_access && !apb_wait && !apb_write && !apb_error) ? apb_rdata : 32'd0;
    end
  end

endmodule

`default_nettype wire
