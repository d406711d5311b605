`default_nettype none

module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        rclk,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 4:0] waddr_in,
    input  wire [ 4:0] raddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    output reg  [45:0] rdata_out
);

  reg [45:0] storage[0:31];

  always @(posedge wclk) begin
    if (wen_in) storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // a read of the word being written returns the old word when both clocks are one net
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= storage[raddr_in];
  end

endmodule

`default_nettype wire
