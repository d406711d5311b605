`default_nettype none

module ldb_capture_read #(
    parameter integer LANES = 256
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                cap_read,
    input  wire                cap_write,
    input  wire [         5:0] cap_word,
    input  wire [        15:0] cap_lane,
    input  wire [24*LANES-1:0] cap_rdata,
    output wire [        23:0] cap_entry,
    output wire                cap_ready,
    output wire                cap_fetch
);

  localparam integer ENTRY_W = 24;
  localparam integer LANE_W = 16;
  localparam integer LANE_BITS = $clog2(LANES);
  localparam integer LEVELS = (LANE_BITS + 1) / 2;
  localparam integer SLOTS = 1 << (2 * LEVELS);
  localparam integer SETTLE_W = $clog2(LEVELS + 1);
  localparam [31:0] LEVEL_COUNT = LEVELS;
  localparam [SETTLE_W-1:0] SETTLED = LEVEL_COUNT[SETTLE_W-1:0];
  localparam integer ADDR_W = 6 + LANE_W;

  // lane and keep bits travel beside the data, level k uses digit k
  reg [2*LEVELS-1:0] lane_q[0:LEVELS];
  reg keep_q[0:LEVELS];

  wire lane_in_range = (cap_lane[LANE_W-1:LANE_BITS] == {(LANE_W - LANE_BITS) {1'b0}});

  integer level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (level = 0; level <= LEVELS; level = level + 1) begin
        lane_q[level] <= {2 * LEVELS{1'b0}};
        keep_q[level] <= 1'b0;
      end
    end else begin
      lane_q[0] <= {{(2 * LEVELS - LANE_BITS) {1'b0}}, cap_lane[LANE_BITS-1:0]};
      keep_q[0] <= cap_read && lane_in_range;
      for (level = 1; level <= LEVELS; level = level + 1) begin
        lane_q[level] <= lane_q[level-1];
        keep_q[level] <= keep_q[level-1];
      end
    end
  end

  // 4:1 levels over the entries padded to a power of four
  wire [SLOTS*ENTRY_W-1:0] stage_bus[0:LEVELS];

  generate
    if (SLOTS > LANES) begin : g_pad
      assign stage_bus[0] = {{(SLOTS - LANES) * ENTRY_W{1'b0}}, cap_rdata};
    end else begin : g_full
      assign stage_bus[0] = cap_rdata;
    end
  endgenerate

  genvar stage, slot;

  generate
    for (stage = 1; stage <= LEVELS; stage = stage + 1) begin : g_level
      localparam integer IN_SLOTS = SLOTS >> (2 * (stage - 1));
      localparam integer OUT_SLOTS = IN_SLOTS / 4;

      wire [IN_SLOTS*ENTRY_W-1:0] level_in = stage_bus[stage-1][IN_SLOTS*ENTRY_W-1:0];
      reg [OUT_SLOTS*ENTRY_W-1:0] level_out;
      wire [1:0] digit = lane_q[stage-1][2*(stage-1)+:2];

      for (slot = 0; slot < OUT_SLOTS; slot = slot + 1) begin : g_slot
        reg [ENTRY_W-1:0] picked;

        always @(*) begin
          case (digit)
            2'd0: picked = level_in[ENTRY_W*(4*slot+0)+:ENTRY_W];
            2'd1: picked = level_in[ENTRY_W*(4*slot+1)+:ENTRY_W];
            2'd2: picked = level_in[ENTRY_W*(4*slot+2)+:ENTRY_W];
            default: picked = level_in[ENTRY_W*(4*slot+3)+:ENTRY_W];
          endcase
        end

        // the last level takes the keep bit of its own clock, so the entry leaves a register
        if (stage == LEVELS) begin : g_last
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) level_out[ENTRY_W*slot+:ENTRY_W] <= {ENTRY_W{1'b0}};
            else level_out[ENTRY_W*slot+:ENTRY_W] <= picked & {ENTRY_W{keep_q[LEVELS-1]}};
          end
        end else begin : g_inner
          always @(posedge clk) begin
            level_out[ENTRY_W*slot+:ENTRY_W] <= picked;
          end
        end
      end

      assign stage_bus[stage] = {{(SLOTS - OUT_SLOTS) * ENTRY_W{1'b0}}, level_out};
    end
  endgenerate

  // the entry is ready once the address and the read have held for the whole pipeline
  reg [ADDR_W-1:0] addr_prev;
  reg read_prev;
  reg write_prev;
  reg [SETTLE_W-1:0] settle;
  reg ready_q;

  // an address write restarts the count even when it leaves the address as it was
  wire steady = read_prev && !write_prev && ({cap_word, cap_lane} == addr_prev);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_prev  <= {ADDR_W{1'b0}};
      read_prev  <= 1'b0;
      write_prev <= 1'b0;
      settle     <= {SETTLE_W{1'b0}};
      ready_q    <= 1'b0;
    end else begin
      addr_prev  <= {cap_word, cap_lane};
      read_prev  <= cap_read;
      write_prev <= cap_write;
      if (!steady) settle <= {SETTLE_W{1'b0}};
      else if (settle != SETTLED) settle <= settle + 1'b1;
      ready_q <= steady && (settle >= SETTLED - 1'b1);
    end
  end

  assign cap_ready = ready_q;

  // the ram holds its last read, so a settled address needs no further reads
  assign cap_fetch = cap_read && !(steady && ready_q);

  assign cap_entry = stage_bus[LEVELS][ENTRY_W-1:0];

endmodule

`default_nettype wire
