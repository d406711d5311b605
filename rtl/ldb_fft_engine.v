`default_nettype none

module ldb_fft_engine #(
    parameter integer LANES   = 256,
    parameter integer INVERSE = 0
) (
    input  wire                clk,
    input  wire [32*LANES-1:0] din,
    output wire [32*LANES-1:0] dout
);

  `include "ldb_twiddle.vh"

  localparam integer STAGES = $clog2(LANES);
  localparam integer WORD_W = 32;
  localparam integer BUS_W = WORD_W * LANES;
  localparam integer TABLE_SIZE = 1024;

  function integer bit_reverse;
    input integer value;
    input integer bits;
    integer bit_index;
    begin
      bit_reverse = 0;
      for (bit_index = 0; bit_index < bits; bit_index = bit_index + 1) begin
        bit_reverse = 2 * bit_reverse + ((value >> bit_index) & 1);
      end
    end
  endfunction

  // table entry of W_G^(i*e_q) for position m of an odd stage with span h, G = 4h
  function integer twiddle_index;
    input integer position;
    input integer span;
    integer quarter;
    integer offset;
    integer exponent;
    begin
      quarter = (position % (4 * span)) / span;
      offset  = position % span;
      case (quarter)
        0: exponent = 0;
        1: exponent = 2 * offset;
        2: exponent = offset;
        default: exponent = 3 * offset;
      endcase
      twiddle_index = (exponent * (TABLE_SIZE / (4 * span))) % TABLE_SIZE;
    end
  endfunction

  function has_multiply;
    input integer stage;
    begin
      has_multiply = (stage % 2 == 1) && (4 * (LANES >> (stage + 1)) >= 8);
    end
  endfunction

  function integer rotates;
    input integer stage;
    input integer position;
    integer span;
    begin
      span = LANES >> (stage + 1);
      if (stage % 2 == 0 && stage < STAGES - 1 && position % (2 * span) >= span / 2) rotates = 1;
      else rotates = 0;
    end
  endfunction

  // level s holds the values after forward stage s-1 and before forward stage s
  wire [BUS_W*(STAGES+1)-1:0] level;

  genvar stage;
  genvar position;
  genvar lane;

  generate
    if (INVERSE == 0) begin : g_forward
      assign level[0+:BUS_W] = din;

      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
        localparam integer SPAN = LANES >> (stage + 1);
        wire [BUS_W-1:0] bfly_out;

        for (position = 0; position < LANES; position = position + 1) begin : g_position
          if (position % (2 * SPAN) < SPAN) begin : g_bfly
            ldb_fft_bfly #(
                .INVERSE(0),
                .ROTATE (rotates(stage, position))
            ) u_bfly (
                .clk(clk),
                .a  (level[stage*BUS_W+position*WORD_W+:WORD_W]),
                .b  (level[stage*BUS_W+(position+SPAN)*WORD_W+:WORD_W]),
                .top(bfly_out[position*WORD_W+:WORD_W]),
                .bot(bfly_out[(position+SPAN)*WORD_W+:WORD_W])
            );
          end

          if (has_multiply(stage)) begin : g_twiddle
            ldb_fft_twiddle #(
                .COEF0(ldb_twiddle(twiddle_index(position, SPAN))),
                .COEF1(ldb_twiddle(twiddle_index(position, SPAN))),
                .CONJ (0)
            ) u_twiddle (
                .clk (clk),
                .sel (1'b0),
                .din (bfly_out[position*WORD_W+:WORD_W]),
                .dout(level[(stage+1)*BUS_W+position*WORD_W+:WORD_W])
            );
          end else begin : g_direct
            assign level[(stage+1)*BUS_W+position*WORD_W+:WORD_W] =
                bfly_out[position*WORD_W+:WORD_W];
          end
        end
      end

      // bins leave in natural order
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_out
        assign dout[lane*WORD_W+:WORD_W] = level[STAGES*BUS_W+bit_reverse(
            lane, STAGES
        )*WORD_W+:WORD_W];
      end
    end else begin : g_inverse
      wire [BUS_W*STAGES-1:0] twiddled;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_in
        assign level[STAGES*BUS_W+bit_reverse(
            lane, STAGES
        )*WORD_W+:WORD_W] = din[lane*WORD_W+:WORD_W];
      end

      // the mirror runs from level STAGES down to level 0
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
        localparam integer SPAN = LANES >> (stage + 1);

        for (position = 0; position < LANES; position = position + 1) begin : g_position
          if (has_multiply(stage)) begin : g_twiddle
            ldb_fft_twiddle #(
                .COEF0(ldb_twiddle(twiddle_index(position, SPAN))),
                .COEF1(ldb_twiddle(twiddle_index(position, SPAN))),
                .CONJ (1)
            ) u_twiddle (
                .clk (clk),
                .sel (1'b0),
                .din (level[(stage+1)*BUS_W+position*WORD_W+:WORD_W]),
                .dout(twiddled[stage*BUS_W+position*WORD_W+:WORD_W])
            );
          end else begin : g_direct
            assign twiddled[stage*BUS_W+position*WORD_W+:WORD_W] =
                level[(stage+1)*BUS_W+position*WORD_W+:WORD_W];
          end

          if (position % (2 * SPAN) < SPAN) begin : g_bfly
            ldb_fft_bfly #(
                .INVERSE(1),
                .ROTATE (rotates(stage, position))
            ) u_bfly (
                .clk(clk),
                .a  (twiddled[stage*BUS_W+position*WORD_W+:WORD_W]),
                .b  (twiddled[stage*BUS_W+(position+SPAN)*WORD_W+:WORD_W]),
                .top(level[stage*BUS_W+position*WORD_W+:WORD_W]),
                .bot(level[stage*BUS_W+(position+SPAN)*WORD_W+:WORD_W])
            );
          end
        end
      end

      assign dout = level[0+:BUS_W];
    end
  endgenerate

endmodule

`default_nettype wire
