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
  localparam integer GROUP_W = 10 * 32;
  localparam integer GROUPS = (CHUNK_W + GROUP_W - 1) / GROUP_W;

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
  wire [1:0] fill_start = enable_rise ? 2'd0 : fill;
  wire [1:0] chunks = format_port + 2'd1;
  wire [2:0] total = fill_start + chunks;
  wire complete = accept && (total >= 3'd3);

  // Every group of 32 lanes takes its accept, format and fill from its own copies, loaded in the
  // clock before they are used. The fill copies come from the next fill state, which is the
  // fill the word of the next clock starts from whenever that word can be accepted.
  wire [1:0] fill_next = !enable_port ? 2'd0 : accept ? (complete ? total[1:0] - 2'd3 : total[1:0]) :
      fill_start;
  wire [GROUPS-1:0] group_accept;
  wire [2*GROUPS-1:0] group_format;
  wire [2*GROUPS-1:0] group_fill;

  ldb_fanout #(
      .WIDTH (1),
      .LEAVES(GROUPS),
      .DEPTH (1)
  ) u_accept_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (pk_valid_in && cfg_eff_llr_en),
      .dout (group_accept)
  );

  ldb_fanout #(
      .WIDTH (2),
      .LEAVES(GROUPS),
      .DEPTH (1),
      .RESET (0)
  ) u_format_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (pk_format_in),
      .dout (group_format)
  );

  ldb_fanout #(
      .WIDTH (2),
      .LEAVES(GROUPS),
      .DEPTH (1)
  ) u_fill_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (fill_next),
      .dout (group_fill)
  );

  // beat assembly per lane group
  wire [TDATA_W-1:0] beat_data;
  genvar group;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer LOW = GROUP_W * group;
      localparam integer WIDTH = (CHUNK_W - LOW < GROUP_W) ? CHUNK_W - LOW : GROUP_W;

      wire accept_copy = group_accept[group];
      wire [1:0] fill_copy = group_fill[2*group+:2];
      wire [2:0] total_copy = {1'b0, fill_copy} + {1'b0, group_format[2*group+:2]} + 3'd1;
      wire complete_copy = accept_copy && (total_copy >= 3'd3);

      wire [WIDTH-1:0] word_chunk0 = llr_port[LOW+:WIDTH];
      wire [WIDTH-1:0] word_chunk1 = llr_port[CHUNK_W+LOW+:WIDTH];
      wire [WIDTH-1:0] word_chunk2 = llr_port[2*CHUNK_W+LOW+:WIDTH];

      reg [WIDTH-1:0] held0;
      reg [WIDTH-1:0] held1;
      reg [WIDTH-1:0] beat0;
      reg [WIDTH-1:0] beat1;
      reg [WIDTH-1:0] beat2;
      reg [WIDTH-1:0] chunk0;
      reg [WIDTH-1:0] chunk1;
      reg [WIDTH-1:0] chunk2;
      reg [WIDTH-1:0] next_held0;
      reg [WIDTH-1:0] next_held1;

      always @(*) begin
        case (fill_copy)
          2'd1: begin
            chunk0     = held0;
            chunk1     = word_chunk0;
            chunk2     = word_chunk1;
            next_held0 = complete_copy ? word_chunk2 : held0;
            next_held1 = word_chunk0;
          end
          2'd2: begin
            chunk0     = held0;
            chunk1     = held1;
            chunk2     = word_chunk0;
            next_held0 = complete_copy ? word_chunk1 : held0;
            next_held1 = complete_copy ? word_chunk2 : held1;
          end
          default: begin
            chunk0     = word_chunk0;
            chunk1     = word_chunk1;
            chunk2     = word_chunk2;
            next_held0 = word_chunk0;
            next_held1 = word_chunk1;
          end
        endcase
      end

      always @(posedge clk) begin
        if (accept_copy) begin
          held0 <= next_held0;
          held1 <= next_held1;
        end
        if (complete_copy) begin
          beat0 <= chunk0;
          beat1 <= chunk1;
          beat2 <= chunk2;
        end
      end

      assign beat_data[LOW+:WIDTH] = beat0;
      assign beat_data[CHUNK_W+LOW+:WIDTH] = beat1;
      assign beat_data[2*CHUNK_W+LOW+:WIDTH] = beat2;
    end
  endgenerate

  reg beat_valid;
  reg [TUSER_W-1:0] beat_user;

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
    if (complete) beat_user <= {first || enable_rise, format_port};
  end

  wire [BEAT_W-1:0] beat = {beat_user, beat_data};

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
