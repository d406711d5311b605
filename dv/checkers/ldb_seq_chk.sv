module ldb_seq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        adc_valid,
    input logic [ 3:0] st_seq_state,
    input logic        st_locked,
    input logic        seq_llr_en,
    input logic        seq_mimo_init,
    input logic        inc_reacq,
    input logic [15:0] cfg_seq_to_signal,
    input logic [15:0] cfg_seq_to_scan,
    input logic [15:0] cfg_seq_to_timing,
    input logic [15:0] cfg_seq_to_cma,
    input logic [15:0] cfg_seq_to_freq,
    input logic [15:0] cfg_seq_to_radius,
    input logic [15:0] cfg_seq_to_dd
);

  // the sequencer decides on its port samples, so the count and the limits are taken a clock late
  logic adc_valid_q;
  logic [15:0] to_q[1:7];

  always @(posedge clk) begin
    if (!rst_n) begin
      adc_valid_q <= 1'b0;
      for (int k = 1; k <= 7; k++) to_q[k] <= 16'd0;
    end else begin
      adc_valid_q <= adc_valid;
      to_q[1] <= cfg_seq_to_signal;
      to_q[2] <= cfg_seq_to_scan;
      to_q[3] <= cfg_seq_to_timing;
      to_q[4] <= cfg_seq_to_cma;
      to_q[5] <= cfg_seq_to_freq;
      to_q[6] <= cfg_seq_to_radius;
      to_q[7] <= cfg_seq_to_dd;
    end
  end

  // valid words since the state was entered, a re-entry included
  logic [3:0] state_q;
  int words_q;
  int words;
  int timeout;
  int timeout_q;

  assign words = (st_seq_state != state_q || inc_reacq || seq_mimo_init) ? 0 : words_q;

  always_comb begin
    if (st_seq_state >= 4'd1 && st_seq_state <= 4'd7) timeout = to_q[st_seq_state];
    else timeout = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_q <= 4'd0;
      words_q <= 0;
      timeout_q <= 0;
    end else begin
      state_q <= st_seq_state;
      words_q <= words + int'(adc_valid_q);
      timeout_q <= timeout;
    end
  end

  llr_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) seq_llr_en == st_locked)
  else $error("ldb_seq_chk: LLR enable %b in state %0d", $sampled(seq_llr_en), $sampled(st_seq_state));

  // a SEQ_TO sampled at or below the running count times the state out in the next clock
  state_left_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) timeout == 0 || words <= timeout ||
                   timeout != timeout_q)
  else $error("ldb_seq_chk: state %0d held for %0d words, time-out %0d", $sampled(st_seq_state),
             $sampled(words), $sampled(timeout));

endmodule
