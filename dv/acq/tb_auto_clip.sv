module tb_auto_clip #(
    parameter int LANES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ing_valid_in,
    input logic [8*LANES-1:0] ing_xi_in,
    input logic [8*LANES-1:0] ing_xq_in,
    input logic [8*LANES-1:0] ing_yi_in,
    input logic [8*LANES-1:0] ing_yq_in
);

  import tb_acq_pkg::*;

  localparam int CLIP_W = $clog2(LANES) + 1;

  longint cycle;

  initial begin
    cycle = 0;
    clip_model_on = 1'b1;
  end

  function automatic int clipped(input logic [8*LANES-1:0] lanes);
    int count = 0;
    for (int l = 0; l < LANES; l++)
      if (lanes[8*l+:8] == 8'h80 || lanes[8*l+:8] == 8'h7F) count++;
    return count;
  endfunction

  // clip counts of every word the ingress takes, from its raw samples, by the clock of the word
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1 && ing_valid_in === 1'b1) begin
      bit [63:0] counts;
      counts = '0;
      counts[0+:CLIP_W] = CLIP_W'(clipped(ing_xi_in));
      counts[CLIP_W+:CLIP_W] = CLIP_W'(clipped(ing_xq_in));
      counts[2*CLIP_W+:CLIP_W] = CLIP_W'(clipped(ing_yi_in));
      counts[3*CLIP_W+:CLIP_W] = CLIP_W'(clipped(ing_yq_in));
      clip_word_clock.push_back(cycle);
      clip_word_counts.push_back(counts);
    end
    while (clip_word_clock.size() > 64) begin
      void'(clip_word_clock.pop_front());
      void'(clip_word_counts.pop_front());
    end
  end

endmodule
