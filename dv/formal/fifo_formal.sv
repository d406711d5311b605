module fifo_formal #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 4
) (
    input logic             clk,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             rst_n = 1'b0;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;
  logic             full;
  logic             empty;

  always_ff @(posedge clk) rst_n <= 1'b1;

  ldb_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .count    (count),
      .full     (full),
      .empty    (empty)
  );

  // reference queue
  logic [WIDTH-1:0] queue[DEPTH];
  logic [CNT_W-1:0] used;
  logic             pop_taken;
  logic             push_taken;

  assign pop_taken  = pop && used != 0;
  assign push_taken = push && (used != DEPTH || pop_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= 0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pop_taken) queue[slot] <= (slot + 1 < DEPTH) ? queue[slot+1] : queue[slot];
      end
      if (push_taken) queue[pop_taken ? used - 1'b1 : used] <= push_data;
      used <= used + CNT_W'(push_taken) - CNT_W'(pop_taken);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (count == used);
      assert (full == (used == DEPTH));
      assert (empty == (used == 0));
      if (used != 0) assert (pop_data == queue[0]);
    end
  end

endmodule
