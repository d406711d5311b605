module tb_ram_sp_case #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 16
) (
    input logic clk,
    input logic run
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic en, we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  wire [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  bit written[DEPTH];
  int checks = 0;
  int filled = 0;

  ldb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) word = {word[WIDTH-1:0], $urandom};
    return word[WIDTH-1:0];
  endfunction

  always @(posedge clk) begin
    // rdata holds until the next read
    if (expected_known) begin
      checks++;
      if (rdata !== expected)
        $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end

    if (en && !we && written[addr]) begin
      expected = model[addr];
      expected_known = 1'b1;
    end else if (en && !we) begin
      expected_known = 1'b0;
    end
    if (en && we) begin
      model[addr] = wdata;
      if (!written[addr]) filled++;
      written[addr] = 1'b1;
    end

    en <= run && ($urandom_range(99) < 80);
    we <= (filled < DEPTH) ? ($urandom_range(99) < 70) : ($urandom_range(99) < 30);
    addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

endmodule

module tb_ram_1r1w_case #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic run
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic we, re;
  logic [ADDR_W-1:0] waddr, raddr;
  logic [WIDTH-1:0] wdata;
  wire [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  bit written[DEPTH];
  int checks = 0;
  int collisions = 0;
  int filled = 0;

  ldb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) word = {word[WIDTH-1:0], $urandom};
    return word[WIDTH-1:0];
  endfunction

  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      if (rdata !== expected)
        $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end

    // the read sees the old word on a collision
    if (re && written[raddr]) begin
      expected = model[raddr];
      expected_known = 1'b1;
      if (we && waddr == raddr) collisions++;
    end else if (re) begin
      expected_known = 1'b0;
    end
    if (we) begin
      model[waddr] = wdata;
      if (!written[waddr]) filled++;
      written[waddr] = 1'b1;
    end

    we <= run && ($urandom_range(99) < ((filled < DEPTH) ? 90 : 50));
    re <= run && ($urandom_range(99) < 70);
    waddr <= ADDR_W'($urandom_range(DEPTH - 1));
    raddr <= ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

endmodule

module tb_ram;

  logic clk = 1'b0;
  logic run = 1'b0;

  always #5 clk = !clk;

  // flops, then each macro shape, then several rows
  tb_ram_sp_case #(32, 16) u_sp0 (
      .clk(clk),
      .run(run)
  );
  tb_ram_sp_case #(64, 300) u_sp1 (
      .clk(clk),
      .run(run)
  );
  tb_ram_sp_case #(128, 100) u_sp2 (
      .clk(clk),
      .run(run)
  );
  tb_ram_sp_case #(200, 30) u_sp3 (
      .clk(clk),
      .run(run)
  );
  tb_ram_sp_case #(256, 40) u_sp4 (
      .clk(clk),
      .run(run)
  );
  tb_ram_sp_case #(300, 40) u_sp5 (
      .clk(clk),
      .run(run)
  );
  tb_ram_sp_case #(4096, 9) u_sp6 (
      .clk(clk),
      .run(run)
  );
  tb_ram_1r1w_case #(16, 32) u_rf0 (
      .clk(clk),
      .run(run)
  );
  tb_ram_1r1w_case #(32, 200) u_rf1 (
      .clk(clk),
      .run(run)
  );
  tb_ram_1r1w_case #(64, 100) u_rf2 (
      .clk(clk),
      .run(run)
  );
  tb_ram_1r1w_case #(300, 20) u_rf3 (
      .clk(clk),
      .run(run)
  );

  initial begin
    repeat (2) @(negedge clk);
    run = 1'b1;
    repeat (20000) @(negedge clk);
    if (u_rf0.collisions == 0 || u_rf3.collisions == 0 || u_sp6.filled < 1000)
      $error("ram traffic too thin");
    $display(
        "PASS ram checks=%0d",
        u_sp0.checks + u_sp1.checks + u_sp2.checks + u_sp3.checks + u_sp4.checks + u_sp5.checks + u_sp6.checks + u_rf0.checks + u_rf1.checks + u_rf2.checks + u_rf3.checks);
    $finish;
  end

  initial begin
    #1000000;
    $fatal(1, "watchdog: ram test did not finish");
  end

endmodule
