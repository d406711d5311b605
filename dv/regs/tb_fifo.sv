module tb_fifo_case #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 16,
    parameter bit DROPS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input int   push_percent,
    input int   pop_percent
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic push, pop;
  logic [WIDTH-1:0] push_data;
  wire  [WIDTH-1:0] pop_data;
  wire  [CNT_W-1:0] count;
  wire full, empty;
  logic [WIDTH-1:0] model[$];
  int checks = 0;
  int pops = 0;
  int full_seen = 0;
  int drops = 0;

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

  // flags and head against the model, then the next request
  always @(posedge clk) begin
    bit pop_taken;
    bit push_taken;
    bit next_pop;
    bit next_push;
    if (!rst_n) begin
      model.delete();
      push <= 1'b0;
      pop  <= 1'b0;
    end else begin
      checks++;
      if (int'(count) != model.size() || full != (model.size() == DEPTH) ||
          empty != (model.size() == 0))
        $error(
            "fifo %0d: count %0d full %0b empty %0b, model holds %0d",
            DEPTH,
            count,
            full,
            empty,
            model.size()
        );
      if (model.size() > 0 && pop_data !== model[0])
        $error("fifo %0d: head %h, expected %h", DEPTH, pop_data, model[0]);
      if (full) full_seen++;

      pop_taken  = pop && model.size() > 0;
      push_taken = push && (model.size() < DEPTH || pop_taken);
      if (pop_taken) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_taken) model.push_back(push_data);
      else if (push) drops++;

      // a push while full is legal only with a pop, so the driver never offers one
      next_pop = run && model.size() > 0 && $urandom_range(99) < pop_percent;
      next_push = run && $urandom_range(99) < push_percent &&
          (DROPS || model.size() < DEPTH || next_pop);
      pop <= next_pop;
      push <= next_push;
      push_data <= WIDTH'($urandom);
    end
  end

endmodule

module tb_fifo;

  logic clk = 1'b0;
  logic rst_n_async = 1'b1;
  wire  rst_n;
  logic run = 1'b0;
  int   push_percent = 50;
  int   pop_percent = 50;

  always #5 clk = !clk;

  ldb_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_async),
      .rst_n_out(rst_n)
  );

  tb_fifo_case #(4, 16) u_case0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  tb_fifo_case #(5, 8) u_case1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  tb_fifo_case #(2, 33) u_case2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  bind tb_fifo_case ldb_fifo_chk #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .DROP_WHEN_FULL(DROPS)
  ) u_fifo_chk (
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

  task automatic phase(input int push_p, input int pop_p, input int clocks);
    push_percent = push_p;
    pop_percent  = pop_p;
    repeat (clocks) @(negedge clk);
  endtask

  tb_fifo_case #(4, 12, 1'b1) u_case3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .push_percent(push_percent),
      .pop_percent (pop_percent)
  );

  initial begin
    #1 rst_n_async = 1'b0;
    repeat (3) @(negedge clk);
    rst_n_async = 1'b1;
    repeat (3) @(negedge clk);
    run = 1'b1;
    phase(50, 50, 1000);
    phase(90, 20, 500);
    phase(100, 100, 500);
    phase(20, 90, 500);

    // reset with words inside
    phase(90, 10, 50);
    #2 rst_n_async = 1'b0;
    repeat (2) @(negedge clk);
    rst_n_async = 1'b1;
    phase(60, 40, 1000);

    if (u_case0.full_seen == 0 || u_case1.full_seen == 0 || u_case2.full_seen == 0 ||
        u_case0.pops < 100 || u_case3.drops == 0 || u_case0.drops != 0)
      $error("fifo traffic did not reach full or drain");
    $display("PASS fifo checks=%0d",
             u_case0.checks + u_case1.checks + u_case2.checks + u_case3.checks);
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog: fifo test did not finish");
  end

endmodule
