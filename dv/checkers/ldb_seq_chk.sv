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

  // valid words since the state was entered, a re-entry included
  logic [3:0] state_q;
  int words_q;
  int words;
  int timeout;
  int timeout_q;

  assign words = (st_seq_state != state_q || inc_reacq || seq_mimo_init) ? 0 : words_q;

  always_comb begin
    case (st_seq_state)
      4'd1: timeout = cfg_seq_to_signal;
      4'd2: timeout = cfg_seq_to_scan;
      4'd3: timeout = cfg_seq_to_timing;
      4'd4: timeout = cfg_seq_to_cma;
      4'd5: timeout = cfg_seq_to_freq;
      4'd6: timeout = cfg_seq_to_radius;
      4'd7: timeout = cfg_seq_to_dd;
      default: timeout = 0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_q <= 4'd0;
      words_q <= 0;
      timeout_q <= 0;
    end else begin
      state_q <= st_seq_state;
      words_q <= words + int'(adc_valid);
      timeout_q <= timeout;
    end
  end

  llr_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) seq_llr_en == st_locked)
  else $error("ldb_seq_chk: LLR enable %b in state %0d", $sampled(seq_llr_en), $sampled(st_seq_state));

  // a SEQ_TO written at or below the running count times the state out in the next clock
  state_left_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) timeout == 0 || words <= timeout ||
                   timeout != timeout_q)
  else $error("ldb_seq_chk: state %0d held for %0d words, time-out %0d", $sampled(st_seq_state),
             $sampled(words), $sampled(timeout));

endmodule
