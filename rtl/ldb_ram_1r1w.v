`default_nettype none

module ldb_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                       clk,
    input  wire                       we,
    input  wire [$clog2(DEPTH) - 1:0] waddr,
    input  wire [          WIDTH-1:0] wdata,
    input  wire                       re,
    input  wire [$clog2(DEPTH) - 1:0] raddr,
    output wire [          WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;

  // macro choice: 0 32x46, 1 64x64, 2 128x64
  localparam integer MACRO = (DEPTH <= 32) ? 0 : (DEPTH <= 64) ? 1 : 2;
  localparam integer MACRO_DEPTH = (MACRO == 0) ? 32 : (MACRO == 1) ? 64 : 128;
  localparam integer MACRO_WIDTH = (MACRO == 0) ? 46 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer PAD_W = COLS * MACRO_WIDTH;
  localparam integer ROW_SLOTS = 1 << ROW_W;

  genvar row, col;

  generate
    if (USE_MACRO == 0) begin : g_flops
      reg [WIDTH-1:0] storage [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) storage[waddr] <= wdata;
        if (re) rdata_q <= storage[raddr];
      end

      assign rdata = rdata_q;
    end else begin : g_macros
      wire [   MACRO_ADDR_W-1:0] macro_waddr;
      wire [   MACRO_ADDR_W-1:0] macro_raddr;
      wire [          ROW_W-1:0] wrow_sel;
      wire [          ROW_W-1:0] rrow_sel;
      reg  [          ROW_W-1:0] rrow_sel_q;
      wire [          PAD_W-1:0] wdata_pad;
      wire [ROW_SLOTS*PAD_W-1:0] rdata_all;

      if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
        assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
        assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
      end

      if (ROWS > 1) begin : g_rows
        assign wrow_sel = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign rrow_sel = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign wrow_sel = 1'b0;
        assign rrow_sel = 1'b0;
      end

      if (ROW_SLOTS > ROWS) begin : g_row_pad
        assign rdata_all[ROW_SLOTS*PAD_W-1:ROWS*PAD_W] = {(ROW_SLOTS - ROWS) * PAD_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_data_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_full
        assign wdata_pad = wdata;
      end

      always @(posedge clk) begin
        if (re) rrow_sel_q <= rrow_sel;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_we = we && (wrow_sel == row);
        wire row_re = re && (rrow_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (MACRO == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end else if (MACRO == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (macro_waddr),
                .raddr_in (macro_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end

          assign rdata_all[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      assign rdata = rdata_all[rrow_sel_q*PAD_W+:WIDTH];
    end
  endgenerate

endmodule

`default_nettype wire
