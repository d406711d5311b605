`default_nettype none

module ldb_ing_skew_sample (
    input  wire        clk,
    input  wire [95:0] skew_coef,
    input  wire [87:0] skew_taps,
    output reg  [12:0] skew_sample
);

  localparam integer DIN_W = 11;
  localparam integer FIR_W = 13;
  localparam integer COEF_W = 12;
  localparam integer TAPS = 8;
  localparam integer PAIRS = TAPS / 2;
  localparam integer PAIR_W = 24;
  localparam integer ACC_W = 26;

  // window samples
  // The keep stops synthesis from joining the copies that neighbouring slices hold of the
  // same sample.
  (* keep *) reg [TAPS*DIN_W-1:0] taps;

  always @(posedge clk) begin
    taps <= skew_taps;
  end

  // tap products in pairs, then the sum
  reg [PAIRS*PAIR_W-1:0] pair;
  wire signed [ACC_W-1:0] acc;
  wire signed [FIR_W-1:0] rounded;

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      wire signed [COEF_W-1:0] coef_even = skew_coef[(2*p)*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] coef_odd = skew_coef[(2*p+1)*COEF_W+:COEF_W];
      wire signed [ DIN_W-1:0] tap_even = taps[(7-2*p)*DIN_W+:DIN_W];
      wire signed [ DIN_W-1:0] tap_odd = taps[(6-2*p)*DIN_W+:DIN_W];
      wire signed [PAIR_W-1:0] pair_sum = coef_even * tap_even + coef_odd * tap_odd;

      always @(posedge clk) begin
        pair[p*PAIR_W+:PAIR_W] <= pair_sum;
      end
    end
  endgenerate

  assign acc = {{2{pair[1*PAIR_W-1]}}, pair[0*PAIR_W+:PAIR_W]}
      + {{2{pair[2*PAIR_W-1]}}, pair[1*PAIR_W+:PAIR_W]}
      + {{2{pair[3*PAIR_W-1]}}, pair[2*PAIR_W+:PAIR_W]}
      + {{2{pair[4*PAIR_W-1]}}, pair[3*PAIR_W+:PAIR_W]};

  ldb_round_sat #(
      .IN_W (ACC_W),
      .SHIFT(8),
      .OUT_W(FIR_W)
  ) u_round (
      .din (acc),
      .dout(rounded)
  );

  always @(posedge clk) begin
    skew_sample <= rounded;
  end

endmodule

`default_nettype wire
