`default_nettype none

module ldb_llr_pack #(
    parameter integer LANES = 256
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                cfg_eff_llr_en,
    input  wire [30*LANES-1:0] pk_llr_in,
    input  wire [         1:0] pk_format_in,
    input  wire                pk_valid_in,
    input  wire                pk_token_in,
    output wire                m_axis_tvalid,
    input  wire                m_axis_tready,
    output wire [30*LANES-1:0] m_axis_tdata,
    output wire [         2:0] m_axis_tuser,
    output reg                 pk_token_out,
    output reg                 inc_partial,
    output reg                 inc_overflow
);

  `include "ldb_params.vh"

  localparam integer CHUNK_W = TDATA_W / 3;
  localparam integer BEAT_W = TDATA_W + TUSER_W;
  localparam integer FIFO_DEPTH = 4;

  // Port stage. The word, its format and valid and the LLR enable are registered before any
  // logic, so the packer works one clock behind its ports and sees the enable of that clock.
  reg [30*LANES-1:0] llr_port;
  reg [1:0] format_port;
  reg valid_port;
  reg enable_port;

  always @(posedge clk) begin
    llr_port <= pk_llr_in;
    format_port <= pk_format_in;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_port <= 1'b0;
      enable_port <= 1'b0;
    end else begin
      valid_port <= pk_valid_in;
      enable_port <= cfg_eff_llr_en;
    end
  end

  // enable edges
  reg enable_q;
  wire enable_rise = enable_port && !enable_q;
  wire enable_fall = !enable_port && enable_q;
  wire accept = valid_port && enable_port;

  // fill state in chunks
  reg [1:0] fill;
  reg first;
  reg [CHUNK_W-1:0] held[0:1];
  wire [1:0] fill_start = enable_rise ? 2'd0 : fill;
  wire [1:0] chunks = format_port + 2'd1;
  wire [2:0] total = fill_start + chunks;
  wire complete = accept && (total >= 3'd3);

  wire [CHUNK_W-1:0] word_chunk[0:2];
  assign word_chunk[0] = llr_port[0+:CHUNK_W];
  assign word_chunk[1] = llr_port[CHUNK_W+:CHUNK_W];
  assign word_chunk[2] = llr_port[2*CHUNK_W+:CHUNK_W];

  // beat assembly
  reg [CHUNK_W-1:0] beat_chunk[0:2];
  reg [CHUNK_W-1:0] next_held [0:1];

  always @(*) begin
    case (fill_start)
      2'd1: begin
        beat_chunk[0] = held[0];
        beat_chunk[1] = word_chunk[0];
        beat_chunk[2] = word_chunk[1];
        next_held[0]  = complete ? word_chunk[2] : held[0];
        next_held[1]  = word_chunk[0];
      end
      2'd2: begin
        beat_chunk[0] = held[0];
        beat_chunk[1] = held[1];
        beat_chunk[2] = word_chunk[0];
        next_held[0]  = complete ? word_chunk[1] : held[0];
        next_held[1]  = complete ? word_chunk[2] : held[1];
      end
      default: begin
        beat_chunk[0] = word_chunk[0];
        beat_chunk[1] = word_chunk[1];
        beat_chunk[2] = word_chunk[2];
        next_held[0]  = word_chunk[0];
        next_held[1]  = word_chunk[1];
      end
    endcase
  end

  reg beat_valid;
  reg [BEAT_W-1:0] beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      fill <= 2'd0;
      first <= 1'b0;
      beat_valid <= 1'b0;
      pk_token_out <= 1'b0;
      inc_partial <= 1'b0;
    end else begin
      enable_q <= enable_port;
      pk_token_out <= pk_valid_in && pk_token_in;
      inc_partial <= enable_fall && (fill != 2'd0);
      beat_valid <= complete;

      if (enable_fall) fill <= 2'd0;
      else if (accept) fill <= complete ? total[1:0] - 2'd3 : total[1:0];
      else if (enable_rise) fill <= 2'd0;

      if (complete) first <= 1'b0;
      else if (enable_rise) first <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      held[0] <= next_held[0];
      held[1] <= next_held[1];
    end
    if (complete)
      beat <= {first || enable_rise, format_port, beat_chunk[2], beat_chunk[1], beat_chunk[0]};
  end

  // skid FIFO
  wire fifo_full;
  wire fifo_empty;
  wire [2:0] unused_fifo_count;
  wire [BEAT_W-1:0] head;

  ldb_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_valid),
      .push_data(beat),
      .pop      (m_axis_tready),
      .pop_data (head),
      .count    (unused_fifo_count),
      .full     (fifo_full),
      .empty    (fifo_empty)
  );

  // the ready of the sink joins in the last level
  (* keep *) wire beat_full = beat_valid && fifo_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inc_overflow <= 1'b0;
    else inc_overflow <= beat_full && !m_axis_tready;
  end

  assign m_axis_tvalid = !fifo_empty;
  assign m_axis_tdata  = head[TDATA_W-1:0];
  assign m_axis_tuser  = head[BEAT_W-1-:TUSER_W];

endmodule

`default_nettype wire
