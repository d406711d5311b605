`default_nettype none

module ldb_cd_bank #(
    parameter integer LANES = 256
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           cdc_start,
    input  wire                                           cdc_done,
    input  wire                                           cdc_wr_en,
    input  wire [                                    5:0] cdc_wr_step,
    input  wire [24*((LANES <= 64) ? 4 : LANES / 16)-1:0] cdc_wr_data,
    input  wire                                           bank_swap,
    output reg                                            bank_sel,
    output reg                                            bank_written,
    output reg                                            bank_all_pass,
    output wire [                     24*(2*LANES+1)-1:0] bank0_values,
    output wire [                     24*(2*LANES+1)-1:0] bank1_values
);

  `include "ldb_cd_params.vh"

  localparam integer ENTRY_W = 2 * COEF_W;

  reg [ENTRY_W-1:0] bank0[0:BANK_SIZE-1];
  reg [ENTRY_W-1:0] bank1[0:BANK_SIZE-1];

  // select and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_sel <= 1'b0;
      bank_written <= 1'b0;
      bank_all_pass <= 1'b1;
    end else begin
      if (bank_swap) begin
        bank_sel <= ~bank_sel;
        bank_all_pass <= 1'b0;
      end
      if (cdc_start || bank_swap) bank_written <= 1'b0;
      else if (cdc_done) bank_written <= 1'b1;
    end
  end

  // generator writes the bank not in use
  genvar k;
  generate
    for (k = 0; k < BANK_SIZE; k = k + 1) begin : gen_entry
      localparam integer STEP = k / GEN_G;
      localparam integer GROUP = k % GEN_G;

      wire hit = cdc_wr_en && (cdc_wr_step == STEP[5:0]);

      always @(posedge clk) begin
        if (hit && bank_sel) bank0[k] <= cdc_wr_data[ENTRY_W*GROUP+:ENTRY_W];
        if (hit && !bank_sel) bank1[k] <= cdc_wr_data[ENTRY_W*GROUP+:ENTRY_W];
      end

      assign bank0_values[ENTRY_W*k+:ENTRY_W] = bank0[k];
      assign bank1_values[ENTRY_W*k+:ENTRY_W] = bank1[k];
    end
  endgenerate

endmodule

`default_nettype wire
