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

  // The slices read the banks two clocks after the select is chosen, so every write lands two
  // clocks late, into the bank that was not in use when the generator gave it.
  localparam integer WR_DATA_W = ENTRY_W * GEN_G;
  localparam integer WR_DELAY = 2;

  reg                 write_en    [0:WR_DELAY-1];
  reg                 write_bank0 [0:WR_DELAY-1];
  reg [          5:0] write_step  [0:WR_DELAY-1];
  reg [WR_DATA_W-1:0] write_data  [0:WR_DELAY-1];

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < WR_DELAY; stage = stage + 1) write_en[stage] <= 1'b0;
    end else begin
      write_en[0] <= cdc_wr_en;
      for (stage = 1; stage < WR_DELAY; stage = stage + 1) write_en[stage] <= write_en[stage-1];
    end
  end

  always @(posedge clk) begin
    write_bank0[0] <= bank_sel;
    write_step[0]  <= cdc_wr_step;
    write_data[0]  <= cdc_wr_data;
    for (stage = 1; stage < WR_DELAY; stage = stage + 1) begin
      write_bank0[stage] <= write_bank0[stage-1];
      write_step[stage]  <= write_step[stage-1];
      write_data[stage]  <= write_data[stage-1];
    end
  end

  // bank entries
  genvar k;
  generate
    for (k = 0; k < BANK_SIZE; k = k + 1) begin : gen_entry
      localparam integer STEP = k / GEN_G;
      localparam integer GROUP = k % GEN_G;

      wire hit = write_en[WR_DELAY-1] && (write_step[WR_DELAY-1] == STEP[5:0]);
      wire [ENTRY_W-1:0] value = write_data[WR_DELAY-1][ENTRY_W*GROUP+:ENTRY_W];

      always @(posedge clk) begin
        if (hit && write_bank0[WR_DELAY-1]) bank0[k] <= value;
        if (hit && !write_bank0[WR_DELAY-1]) bank1[k] <= value;
      end

      assign bank0_values[ENTRY_W*k+:ENTRY_W] = bank0[k];
      assign bank1_values[ENTRY_W*k+:ENTRY_W] = bank1[k];
    end
  endgenerate

endmodule

`default_nettype wire
