module ldb_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter bit DROP_WHEN_FULL = 1'b0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push,
    input logic [            WIDTH-1:0] push_data,
    input logic                         pop,
    input logic [            WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1) - 1:0] count,
    input logic                         full,
    input logic                         empty
);

  logic [WIDTH-1:0] expected[$];
  logic pop_taken;
  logic push_taken;

  assign pop_taken  = pop && !empty;
  assign push_taken = push && (!full || pop_taken);

  // protocol
  // a user that drops words at a full fifo sets DROP_WHEN_FULL
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) DROP_WHEN_FULL || !(push && full && !pop))
  else $error("ldb_fifo_chk: push while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("ldb_fifo_chk: pop while empty");

  // flags
  flags_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (int'(count) == DEPTH)) && (empty == (int'(count) == 0)))
  else $error("ldb_fifo_chk: full or empty disagrees with count %0d", count);

  count_tracks_traffic :
  assert property (@(posedge clk) disable iff (!rst_n) count == $past(
      count
  ) + $past(
      push_taken
  ) - $past(
      pop_taken
  ) || $past(
      !rst_n
  ))
  else $error("ldb_fifo_chk: count %0d does not follow push and pop", count);

  // order
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop_taken) begin
        if (expected.size() == 0) $error("ldb_fifo_chk: pop with no word pushed");
        else begin
          if (pop_data !== expected[0])
            $error("ldb_fifo_chk: head %h, expected %h", pop_data, expected[0]);
          void'(expected.pop_front());
        end
      end
      if (push_taken) expected.push_back(push_data);
    end
  end

endmodule
