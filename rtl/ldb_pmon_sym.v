`default_nettype none

module ldb_pmon_sym (
    input  wire        clk,
    input  wire [ 1:0] format_s0,
    input  wire [23:0] symbol_s0,
    output reg  [ 6:0] level_power_s4,
    output reg  [22:0] error_power_s4
);

  `include "ldb_pmon_params.vh"

  // slice both axes
  wire signed [10:0] decision_i_s0;
  wire signed [10:0] decision_q_s0;
  wire        [ 5:0] level_square_i_s0;
  wire        [ 5:0] level_square_q_s0;

  ldb_pmon_slice u_slice_i (
      .format      (format_s0),
      .value       (symbol_s0[11:0]),
      .decision    (decision_i_s0),
      .level_square(level_square_i_s0)
  );

  ldb_pmon_slice u_slice_q (
      .format      (format_s0),
      .value       (symbol_s0[23:12]),
      .decision    (decision_q_s0),
      .level_square(level_square_q_s0)
  );

  reg signed [11:0] value_i_s1;
  reg signed [11:0] value_q_s1;
  reg signed [10:0] decision_i_s1;
  reg signed [10:0] decision_q_s1;
  reg        [ 5:0] level_square_i_s1;
  reg        [ 5:0] level_square_q_s1;

  always @(posedge clk) begin
    value_i_s1        <= symbol_s0[11:0];
    value_q_s1        <= symbol_s0[23:12];
    decision_i_s1     <= decision_i_s0;
    decision_q_s1     <= decision_q_s0;
    level_square_i_s1 <= level_square_i_s0;
    level_square_q_s1 <= level_square_q_s0;
  end

  // error and squared levels
  // the error of any symbol lies within -1536 to 1535, so the sign extension bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [12:0] error_i_s1 = {value_i_s1[11], value_i_s1} - {{2{decision_i_s1[10]}}, decision_i_s1};
  wire signed [12:0] error_q_s1 = {value_q_s1[11], value_q_s1} - {{2{decision_q_s1[10]}}, decision_q_s1};
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [PMON_ERR_W-1:0] error_i_s2;
  reg signed [PMON_ERR_W-1:0] error_q_s2;
  reg [6:0] level_power_s2;

  always @(posedge clk) begin
    error_i_s2     <= error_i_s1[PMON_ERR_W-1:0];
    error_q_s2     <= error_q_s1[PMON_ERR_W-1:0];
    level_power_s2 <= {1'b0, level_square_i_s1} + {1'b0, level_square_q_s1};
  end

  // squares, at most 1536^2 so within 22 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*PMON_ERR_W-1:0] square_i_s2 = error_i_s2 * error_i_s2;
  wire signed [2*PMON_ERR_W-1:0] square_q_s2 = error_q_s2 * error_q_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [21:0] square_i_s3;
  reg [21:0] square_q_s3;
  reg [6:0] level_power_s3;

  always @(posedge clk) begin
    square_i_s3    <= square_i_s2[21:0];
    square_q_s3    <= square_q_s2[21:0];
    level_power_s3 <= level_power_s2;
  end

  // both axes
  always @(posedge clk) begin
    error_power_s4 <= {1'b0, square_i_s3} + {1'b0, square_q_s3};
    level_power_s4 <= level_power_s3;
  end

endmodule

`default_nettype wire
