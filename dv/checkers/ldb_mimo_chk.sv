module ldb_mimo_chk #(
    parameter int D_UPD = 103,
    parameter int READ_DELAY = 95,
    parameter int DEPTH = 128
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       init_now,
    input logic [1:0] apply_mode,
    input logic       centre_en,
    input logic       restart,
    input logic       drop,
    input logic       repeat_symbol,
    input logic       apply,
    input logic       row_write,
    input logic [6:0] row_addr,
    input logic [6:0] read_addr
);

  int words_since;

  // centering shifts
  covergroup cg_mimo_actions @(posedge clk);
    cp_shift: coverpoint {drop, repeat_symbol} iff (rst_n) {
      bins drop = {2'b10};
      bins repeat_symbol = {2'b01};
    }
  endgroup

  cg_mimo_actions action_cover = new;

  // actions
  one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({restart, drop, repeat_symbol, apply}))
  else $error("ldb_mimo_chk: more than one tap change in one clock");

  action_on_valid_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(restart || drop || repeat_symbol || apply) || (in_valid && !init_now))
  else $error("ldb_mimo_chk: tap change outside a valid word or with INIT");

  restart_in_cma :
  assert property (@(posedge clk) disable iff (!rst_n) !restart || apply_mode == 2'd1)
  else $error("ldb_mimo_chk: restart in mode %0d", apply_mode);

  shift_in_blind_modes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(drop || repeat_symbol) || (centre_en && (apply_mode == 2'd1 || apply_mode == 2'd2)))
  else $error("ldb_mimo_chk: centering shift in mode %0d with EN %b", apply_mode, centre_en);

  // the row read with input word m is the one written for output word m - READ_DELAY, read once
  int in_words;
  int out_words;
  int row_word[DEPTH];
  bit row_read[DEPTH];
  bit row_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_words  <= 0;
      out_words <= 0;
      for (int row = 0; row < DEPTH; row++) row_word[row] <= -1;
    end else begin
      if (row_write) begin
        row_word[row_addr] <= out_words;
        row_read[row_addr] <= 1'b0;
        out_words <= out_words + 1;
      end
      if (in_valid) begin
        in_words <= in_words + 1;
        if (in_words >= READ_DELAY) row_read[read_addr] <= 1'b1;
      end
    end
  end

  assign row_ok = in_words < READ_DELAY ||
      (row_word[read_addr] == in_words - READ_DELAY && !row_read[read_addr]);

  row_of_its_word :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> row_ok)
  else $error("ldb_mimo_chk: input word %0d read the row of word %0d", $sampled(in_words),
             $sampled(row_word[read_addr]));

  // nothing changes the taps in the D_UPD valid words after INIT, a restart or a shift
  always @(posedge clk) begin
    if (!rst_n) begin
      words_since <= 0;
    end else if (in_valid) begin
      if (init_now || restart || drop || repeat_symbol) words_since <= 0;
      else words_since <= words_since + 1;
    end
  end

  hold_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(restart || drop || repeat_symbol || apply) || words_since >= D_UPD)
  else $error("ldb_mimo_chk: taps changed %0d valid words after a discard", $sampled(words_since));

endmodule
