`default_nettype none

module ldb_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                       clk,
    input  wire                       en,
    input  wire                       we,
    input  wire [$clog2(DEPTH) - 1:0] addr,
    input  wire [          WIDTH-1:0] wdata,
    output wire [          WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;

  // macro choice: 0 64x256, 1 128x64, 2 256x34, 3 256x256, 4 2048x39
  localparam integer MACRO = (DEPTH <= 64) ? 0 : (DEPTH <= 128) ? 1 :
      (DEPTH <= 256) ? ((WIDTH <= 34) ? 2 : 3) : 4;
  localparam integer MACRO_DEPTH = (MACRO == 0) ? 64 : (MACRO == 1) ? 128 :
      (MACRO == 4) ? 2048 : 256;
  localparam integer MACRO_WIDTH = (MACRO == 0) ? 256 : (MACRO == 1) ? 64 :
      (MACRO == 2) ? 34 : (MACRO == 3) ? 256 : 39;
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
        if (en) begin
          if (we) storage[addr] <= wdata;
          else rdata_q <= storage[addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macros
      wire [   MACRO_ADDR_W-1:0] macro_addr;
      wire [          ROW_W-1:0] row_sel;
      reg  [          ROW_W-1:0] row_sel_q;
      wire [          PAD_W-1:0] wdata_pad;
      wire [ROW_SLOTS*PAD_W-1:0] rdata_all;

      if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      if (ROWS > 1) begin : g_rows
        assign row_sel = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign row_sel = 1'b0;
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
        if (en && !we) row_sel_q <= row_sel;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (row_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (MACRO == 0) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 1) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 2) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (MACRO == 3) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end

          assign rdata_all[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      assign rdata = rdata_all[row_sel_q*PAD_W+:WIDTH];
    end
  endgenerate

endmodule

`default_nettype wire
