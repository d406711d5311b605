module ldb_pmon_chk #(
    parameter int LANES = 256
) (
    input logic        clk,
    input logic        rst_n,
    input logic        valid_in,
    input logic        first_in,
    input logic        last_in,
    input logic [ 4:0] log2_in,
    input logic [ 1:0] format_in,
    input logic        window_done,
    input logic        sums_loaded,
    input logic        compare,
    input logic [31:0] sig_x,
    input logic [31:0] err_x,
    input logic [31:0] sig_y,
    input logic [31:0] err_y,
    input logic        snr_low
);

  localparam int LOG2_SYMS = $clog2(LANES / 2);
  localparam logic [31:0] SIG_LIMIT = 32'd411041792;
  localparam logic [31:0] ERR_LIMIT = 32'd1207959552;

  // window length and format in range
  log2_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_in |-> (int'(log2_in) >= LOG2_SYMS && int'(log2_in) <= 24))
  else $error("ldb_pmon_chk: window of 2^%0d symbols", log2_in);

  format_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid_in |-> format_in != 2'd3)
  else $error("ldb_pmon_chk: format 3 sliced");

  // the four sums load together, and only after a window end
  sums_load_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) ($changed(
      sig_x
  ) || $changed(
      err_x
  ) || $changed(
      sig_y
  ) || $changed(
      err_y
  )) |-> $past(
      window_done
  ))
  else $error("ldb_pmon_chk: sums changed without a window end");

  // the flag moves only at its compare
  flag_after_compare :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(snr_low) |-> $past(compare))
  else $error("ldb_pmon_chk: SNR-low changed outside a compare");

  // no sum beyond the range of the page
  sums_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sig_x <= SIG_LIMIT && sig_y <= SIG_LIMIT && err_x <= ERR_LIMIT && err_y <= ERR_LIMIT)
  else $error("ldb_pmon_chk: sum beyond its range");

  // every window that ends holds exactly its own count of words
  longint words;
  int window_log2;
  bit open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= 0;
      open  <= 1'b0;
    end else if (valid_in) begin
      if (!open && !first_in) $error("ldb_pmon_chk: a window continues after its end");
      if (first_in) begin
        window_log2 <= log2_in;
        if (last_in && (log2_in != 5'(LOG2_SYMS)))
          $error("ldb_pmon_chk: one-word window of 2^%0d symbols", log2_in);
      end else if (log2_in != 5'(window_log2)) begin
        $error("ldb_pmon_chk: window length changed inside a window");
      end
      if (last_in) begin
        if (!first_in && (words + 1) != (64'd1 << (window_log2 - LOG2_SYMS)))
          $error(
              "ldb_pmon_chk: window of %0d words ended, 2^%0d symbols expected",
              words + 1,
              window_log2
          );
        open  <= 1'b0;
        words <= 0;
      end else begin
        open  <= 1'b1;
        words <= first_in ? 1 : words + 1;
      end
    end
  end

  // a load follows every window end by one clock
  loaded_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |=> sums_loaded)
  else $error("ldb_pmon_chk: window end without a load");

endmodule
