module tb_pmon_mon #(
    parameter int SYMS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               commit_now,
    input logic [        1:0] sh_format,
    input logic [        4:0] cfg_pmon_ctrl_log2_symbols,
    input logic               pmon_ctrl_wr,
    input logic [       15:0] cfg_pmon_snr_min,
    input logic [24*SYMS-1:0] pmon_x_in,
    input logic [24*SYMS-1:0] pmon_y_in,
    input logic               pmon_valid_in,
    input logic               pmon_token_in,
    input logic [       31:0] st_pmon_sig_x,
    input logic [       31:0] st_pmon_err_x,
    input logic [       31:0] st_pmon_sig_y,
    input logic [       31:0] st_pmon_err_y,
    input logic               pmon_snr_low
);

  import ldb_tb_pkg::*;
  import tb_mon_pkg::*;

  localparam int LOG2_SYMS = $clog2(SYMS);
  localparam int LOAD_AT = 6 + LOG2_SYMS;
  localparam int FLAG_AT = 9 + LOG2_SYMS;

  typedef struct {
    longint end_clock;
    bit [31:0] sum[4];
  } window_t;

  longint cycle;
  window_t in_flight[$];
  bit [31:0] shown[4];
  bit flag;
  bit flag_next[$];
  longint flag_due[$];
  int reported;

  initial begin
    cycle = 0;
    reported = 0;
    tb_acq_pkg::snr_model_on = 1'b1;
  end

  function automatic void mismatch(input string what);
    if (reported < 10) fail(what);
    else errors++;
    reported++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || !tb_top_pkg::scoreboard_on || mon == null) begin
      in_flight.delete();
      flag_next.delete();
      flag_due.delete();
      shown = '{default: 0};
      flag = 1'b0;
      pmon_flag = 1'b0;
      tb_acq_pkg::snr_flag_prev = 1'b0;
      tb_acq_pkg::snr_flag_value = 1'b0;
      tb_acq_pkg::snr_flag_clock = cycle;
    end else begin
      bit [31:0] seen[4];
      pmon_mon_clocks++;
      seen = '{st_pmon_sig_x, st_pmon_err_x, st_pmon_sig_y, st_pmon_err_y};

      // outputs of this clock
      checks++;
      if ($isunknown({st_pmon_sig_x, st_pmon_err_x, st_pmon_sig_y, st_pmon_err_y, pmon_snr_low}))
        mismatch($sformatf("monitor outputs unknown in clock %0d", cycle));
      else if (seen != shown || pmon_snr_low != flag)
        mismatch($sformatf(
                 "monitor in clock %0d: %0d %0d %0d %0d low %b, model %0d %0d %0d %0d low %b",
                 cycle, seen[0], seen[1], seen[2], seen[3], pmon_snr_low, shown[0], shown[1],
                 shown[2], shown[3], flag));

      // the word of this clock, then the restarts that act after it
      if (pmon_valid_in) begin
        int ends;
        ends = mon_pmon_word(mon, int'(cfg_pmon_ctrl_log2_symbols), int'(pmon_from_design),
                             WORD_BUS_MAX'(pmon_x_in), WORD_BUS_MAX'(pmon_y_in), int'(pmon_token_in));
        if (ends != 0) begin
          window_t window;
          window.end_clock = cycle;
          for (int k = 0; k < 4; k++) window.sum[k] = 32'(mon_pmon_result(mon, k));
          in_flight.push_back(window);
          pmon_window_end = cycle;
          pmon_windows++;
        end
      end
      if (pmon_ctrl_wr) begin
        mon_pmon_restart(mon);
        pmon_ctrl_pulses.push_back(cycle);
      end
      if (commit_now) mon_pmon_commit_now(mon);

      // sums load at the end of clock LOAD_AT, and the ratio is the one of that clock
      while (in_flight.size() != 0 && in_flight[0].end_clock + LOAD_AT == cycle) begin
        pmon_load_t load;
        window_t window;
        window = in_flight.pop_front();
        shown = window.sum;
        load.clock = cycle + 1;
        load.sum = window.sum;
        pmon_loads.push_back(load);
        flag_next.push_back(mon_pmon_snr_low(int'(window.sum[0]), int'(window.sum[1]),
                                             int'(window.sum[2]), int'(window.sum[3]),
                                             int'(cfg_pmon_snr_min)) != 0);
        flag_due.push_back(window.end_clock + FLAG_AT);
      end
      while (flag_due.size() != 0 && flag_due[0] == cycle) begin
        void'(flag_due.pop_front());
        if (flag != flag_next[0]) pmon_flag_changes++;
        flag = flag_next.pop_front();
        pmon_flag = flag;
        tb_acq_pkg::snr_flag_prev = tb_acq_pkg::snr_flag_value;
        tb_acq_pkg::snr_flag_value = flag;
        tb_acq_pkg::snr_flag_clock = cycle + 1;
      end
    end
  end

endmodule
