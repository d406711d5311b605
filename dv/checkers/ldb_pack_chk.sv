module ldb_pack_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       complete,
    input logic       beat_valid,
    input logic       beat_taken,
    input logic [2:0] fifo_count,
    input logic       inc_overflow
);

  // every beat made is in the queue, taken or counted as dropped, exactly once
  longint made;
  longint taken;
  longint dropped;

  always @(posedge clk) begin
    if (!rst_n) begin
      made    <= 0;
      taken   <= 0;
      dropped <= 0;
    end else begin
      if (complete) made <= made + 1;
      if (beat_taken) taken <= taken + 1;
      if (inc_overflow) dropped <= dropped + 1;
    end
  end

  beats_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      made == taken + dropped + fifo_count + beat_valid + inc_overflow)
  else $error("ldb_pack_chk: %0d beats made, %0d taken, %0d dropped, %0d queued", $sampled(made),
             $sampled(taken), $sampled(dropped), $sampled(fifo_count));

  drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      inc_overflow == $past(beat_valid && fifo_count == 3'd4 && !beat_taken))
  else $error("ldb_pack_chk: dropped beat and overflow count disagree");

endmodule
