module tb_round_sat_case #(
    parameter int IN_W  = 8,
    parameter int SHIFT = 0,
    parameter int OUT_W = 8,
    parameter int TIES_EVEN = 0
);

  logic signed [IN_W-1:0] din;
  wire signed [OUT_W-1:0] dout;
  int checks = 0;
  bit done = 1'b0;

  ldb_round_sat #(
      .IN_W (IN_W),
      .SHIFT(SHIFT),
      .OUT_W    (OUT_W),
      .TIES_EVEN(TIES_EVEN)
  ) dut (
      .din (din),
      .dout(dout)
  );

  // floor division written out, independent of the shifter
  function automatic longint floor_div(input longint numerator, input longint divisor);
    if (numerator >= 0) return numerator / divisor;
    return -((-numerator + divisor - 1) / divisor);
  endfunction

  function automatic longint expected(input longint value);
    longint divisor, quotient, remainder, limit;
    divisor = longint'(1) << SHIFT;
    if (TIES_EVEN != 0) begin
      quotient  = floor_div(value, divisor);
      remainder = value - quotient * divisor;
      if (2 * remainder > divisor || (2 * remainder == divisor && quotient % 2 != 0))
        quotient++;
    end else begin
      quotient = floor_div(value + ((SHIFT > 0) ? (longint'(1) << (SHIFT - 1)) : 0), divisor);
    end
    limit = (longint'(1) << (OUT_W - 1)) - 1;
    if (quotient > limit) return limit;
    if (quotient < -limit) return -limit;
    return quotient;
  endfunction

  initial begin
    for (
        longint value = -(longint'(1) << (IN_W - 1)); value < (longint'(1) << (IN_W - 1)); value++
    ) begin
      din = IN_W'(value);
      #1;
      checks++;
      if (longint'(dout) != expected(value))
        $error(
            "round_sat %0d/%0d/%0d: %0d gave %0d, expected %0d",
            IN_W,
            SHIFT,
            OUT_W,
            value,
            dout,
            expected(
                value
            )
        );
    end
    done = 1'b1;
  end

endmodule

module tb_round_sat;

  tb_round_sat_case #(8, 0, 8) u_case0 ();
  tb_round_sat_case #(8, 3, 4) u_case1 ();
  tb_round_sat_case #(10, 4, 8) u_case2 ();
  tb_round_sat_case #(12, 2, 6) u_case3 ();
  tb_round_sat_case #(6, 0, 8) u_case4 ();
  tb_round_sat_case #(8, 8, 3) u_case5 ();
  tb_round_sat_case #(14, 7, 5) u_case6 ();
  tb_round_sat_case #(9, 1, 9) u_case7 ();
  tb_round_sat_case #(9, 1, 9, 1) u_case8 ();
  tb_round_sat_case #(12, 5, 6, 1) u_case9 ();
  tb_round_sat_case #(10, 3, 8, 1) u_case10 ();
  tb_round_sat_case #(8, 8, 3, 1) u_case11 ();
  tb_round_sat_case #(6, 0, 8, 1) u_case12 ();

  initial begin
    #100000;
    $fatal(1, "watchdog: round_sat cases did not finish");
  end

  initial begin
    wait (u_case0.done && u_case1.done && u_case2.done && u_case3.done && u_case4.done &&
          u_case5.done && u_case6.done && u_case7.done && u_case8.done && u_case9.done &&
          u_case10.done && u_case11.done && u_case12.done);
    $display(
        "PASS round_sat checks=%0d",
        u_case0.checks + u_case1.checks + u_case2.checks + u_case3.checks + u_case4.checks + u_case5.checks + u_case6.checks + u_case7.checks + u_case8.checks + u_case9.checks + u_case10.checks + u_case11.checks + u_case12.checks);
    $finish;
  end

endmodule
