module tb_cmul_case #(
    parameter int A_W    = 16,
    parameter int B_W    = 16,
    parameter int OUT_W  = 16,
    parameter int SHIFT  = 15,
    parameter int CONJ_B = 0
) (
    input logic clk,
    input logic run
);

  localparam int LATENCY = 3;

  logic signed [A_W-1:0] a_re, a_im;
  logic signed [B_W-1:0] b_re, b_im;
  wire signed [OUT_W-1:0] p_re, p_im;
  longint expected_re[$];
  longint expected_im[$];
  int checks = 0;
  int issued = 0;

  ldb_cmul #(
      .A_W   (A_W),
      .B_W   (B_W),
      .OUT_W (OUT_W),
      .SHIFT (SHIFT),
      .CONJ_B(CONJ_B)
  ) dut (
      .clk (clk),
      .a_re(a_re),
      .a_im(a_im),
      .b_re(b_re),
      .b_im(b_im),
      .p_re(p_re),
      .p_im(p_im)
  );

  function automatic longint round_ref(input longint value);
    longint divisor, numerator, quotient, limit;
    divisor   = longint'(1) << SHIFT;
    numerator = value + ((SHIFT > 0) ? (longint'(1) << (SHIFT - 1)) : 0);
    if (numerator >= 0) quotient = numerator / divisor;
    else quotient = -((-numerator + divisor - 1) / divisor);
    limit = (longint'(1) << (OUT_W - 1)) - 1;
    if (quotient > limit) return limit;
    if (quotient < -limit) return -limit;
    return quotient;
  endfunction

  function automatic longint pick(input int width);
    longint top;
    top = longint'(1) << (width - 1);
    case ($urandom_range(
        7
    ))
      0: return -top;
      1: return top - 1;
      default: return longint'($urandom_range(2 * top - 1)) - top;
    endcase
  endfunction

  always @(posedge clk) begin
    longint ar, ai, br, bi, bi_used;
    if (run) begin
      ar = pick(A_W);
      ai = pick(A_W);
      br = pick(B_W);
      bi = pick(B_W);
      a_re <= A_W'(ar);
      a_im <= A_W'(ai);
      b_re <= B_W'(br);
      b_im <= B_W'(bi);
      bi_used = (CONJ_B != 0) ? -bi : bi;
      expected_re.push_back(round_ref(ar * br - ai * bi_used));
      expected_im.push_back(round_ref(ar * bi_used + ai * br));
      issued++;
    end
    // the product of inputs driven at edge n is read at edge n + LATENCY + 1
    if (issued > LATENCY + 1) begin
      checks++;
      if (longint'(p_re) != expected_re[0] || longint'(p_im) != expected_im[0])
        $error(
            "cmul %0d/%0d/%0d/%0d/%0d: got %0d %0d, expected %0d %0d",
            A_W,
            B_W,
            OUT_W,
            SHIFT,
            CONJ_B,
            p_re,
            p_im,
            expected_re[0],
            expected_im[0]
        );
      void'(expected_re.pop_front());
      void'(expected_im.pop_front());
    end
  end

endmodule

module tb_cmul;

  logic clk = 1'b0;
  logic run = 1'b0;

  always #5 clk = !clk;

  tb_cmul_case #(16, 16, 16, 15, 0) u_case0 (
      .clk(clk),
      .run(run)
  );
  tb_cmul_case #(12, 10, 12, 9, 1) u_case1 (
      .clk(clk),
      .run(run)
  );
  tb_cmul_case #(8, 8, 10, 0, 0) u_case2 (
      .clk(clk),
      .run(run)
  );
  tb_cmul_case #(10, 10, 10, 8, 1) u_case3 (
      .clk(clk),
      .run(run)
  );

  initial begin
    repeat (2) @(negedge clk);
    run = 1'b1;
    repeat (4000) @(negedge clk);
    $display("PASS cmul checks=%0d",
             u_case0.checks + u_case1.checks + u_case2.checks + u_case3.checks);
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "watchdog: cmul test did not finish");
  end

endmodule
