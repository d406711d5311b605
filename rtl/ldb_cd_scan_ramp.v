`default_nettype none

module ldb_cd_scan_ramp #(
    parameter integer LANES = 256,
    parameter integer CANDS = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        gen_start,
    input  wire                        gen_stop,
    input  wire                        gen_bank,
    input  wire [                20:0] gen_base,
    input  wire [                16:0] gen_step,
    input  wire [                20:0] gen_last,
    output wire                        gen_busy,
    output wire [24*CANDS*LANES/4-1:0] ramp0,
    output wire [24*CANDS*LANES/4-1:0] ramp1,
    output reg  [        16*CANDS-1:0] disp0,
    output reg  [        16*CANDS-1:0] disp1,
    output reg  [           CANDS-1:0] used0,
    output reg  [           CANDS-1:0] used1
);

  `include "ldb_cd_params.vh"

  localparam integer DELTAS = LANES / 4;
  localparam integer LOG2_SLOTS = LOG2_L - 3;
  localparam integer PH_W = 24 + LOG2_N;
  localparam integer CAND_W = 21;
  localparam integer MUL_W = 28;
  localparam integer COUNT_W = 8;
  localparam integer ENTRY_W = 24;
  localparam [PH_W-1:0] PHASE_HALF = {{(PH_W - 1) {1'b0}}, 1'b1} << (13 + LOG2_N);
  localparam [COUNT_W-1:0] FIRST_SHIFT = 8'd6;
  localparam [COUNT_W-1:0] LAST_SHIFT = FIRST_SHIFT + DELTAS[COUNT_W-1:0] - 8'd1;
  localparam signed [10:0] RAMP_HIGH = -11'sd991;
  localparam signed [9:0] RAMP_LOW = -10'sd284;

  reg               running;
  reg [COUNT_W-1:0] count;
  reg               bank;
  reg [ CAND_W-1:0] base;
  reg [       16:0] step;
  reg [ CAND_W-1:0] last;

  // generation counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      count   <= {COUNT_W{1'b0}};
      bank    <= 1'b0;
      base    <= {CAND_W{1'b0}};
      step    <= 17'd1;
      last    <= {CAND_W{1'b0}};
    end else if (gen_stop) begin
      running <= 1'b0;
    end else if (gen_start) begin
      running <= 1'b1;
      count   <= {COUNT_W{1'b0}};
      bank    <= gen_bank;
      base    <= gen_base;
      step    <= gen_step;
      last    <= gen_last;
    end else if (running) begin
      count <= count + 1'b1;
      if (count == LAST_SHIFT) running <= 1'b0;
    end
  end

  assign gen_busy = running;

  wire shifting = running && (count >= FIRST_SHIFT);
  wire finishing = running && (count == LAST_SHIFT);

  genvar cand, entry;
  generate
    for (cand = 0; cand < CANDS; cand = cand + 1) begin : gen_cand
      localparam [2:0] INDEX = cand;

      reg         [CAND_W-1:0] offset;
      reg signed  [CAND_W-1:0] disp;
      reg                      in_range;
      reg signed  [ MUL_W-1:0] part_high;
      reg signed  [ MUL_W-1:0] part_low;
      reg         [  PH_W-1:0] freq;
      reg         [  PH_W-1:0] phase;
      reg         [       9:0] theta;
      wire signed [      11:0] ramp_cos;
      wire signed [      11:0] ramp_sin;

      // candidate, then -a_q times it, then the ramp start
      wire signed [      16:0] disp_short = disp[16:0];
      wire        [  PH_W-1:0] high_wide = {{(PH_W - MUL_W) {part_high[MUL_W-1]}}, part_high} << 10;
      wire        [  PH_W-1:0] low_wide = {{(PH_W - MUL_W) {part_low[MUL_W-1]}}, part_low};
      wire        [  PH_W-1:0] start_phase = PHASE_HALF - (freq << LOG2_SLOTS);

      always @(posedge clk) begin
        if (running) begin
          case (count)
            8'd0: offset <= step * INDEX;
            8'd1: disp <= $signed(base) + $signed(offset);
            8'd2: begin
              in_range  <= ($signed(disp) <= $signed(last));
              part_high <= disp_short * RAMP_HIGH;
              part_low  <= disp_short * RAMP_LOW;
            end
            8'd3: freq <= high_wide + low_wide;
            8'd4: phase <= start_phase;
            default: begin
              theta <= phase[PH_W-1-:10];
              phase <= phase + freq;
            end
          endcase
        end
      end

      ldb_cd_sincos u_sincos (
          .phase  (theta),
          .cos_out(ramp_cos),
          .sin_out(ramp_sin)
      );

      // each bank is a shift register, so the first value ends at entry 0
      reg [ENTRY_W-1:0] bank0_entry[0:DELTAS-1];
      reg [ENTRY_W-1:0] bank1_entry[0:DELTAS-1];

      for (entry = 0; entry < DELTAS; entry = entry + 1) begin : gen_entry
        wire [ENTRY_W-1:0] next_value;
        if (entry == DELTAS - 1) begin : g_tail
          assign next_value = {ramp_sin, ramp_cos};
        end else begin : g_inner
          assign next_value = (bank ? bank1_entry[entry+1] : bank0_entry[entry+1]);
        end

        always @(posedge clk) begin
          if (shifting && !bank) bank0_entry[entry] <= next_value;
          if (shifting && bank) bank1_entry[entry] <= next_value;
        end

        assign ramp0[ENTRY_W*(DELTAS*cand+entry)+:ENTRY_W] = bank0_entry[entry];
        assign ramp1[ENTRY_W*(DELTAS*cand+entry)+:ENTRY_W] = bank1_entry[entry];
      end

      // dispersion and range flag are written last, after the previous pass has read them
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          disp0[16*cand+:16] <= 16'd0;
          disp1[16*cand+:16] <= 16'd0;
          used0[cand] <= 1'b0;
          used1[cand] <= 1'b0;
        end else if (finishing && !bank) begin
          disp0[16*cand+:16] <= disp[15:0];
          used0[cand] <= in_range;
        end else if (finishing && bank) begin
          disp1[16*cand+:16] <= disp[15:0];
          used1[cand] <= in_range;
        end
      end
    end
  endgenerate

endmodule

`default_nettype wire
