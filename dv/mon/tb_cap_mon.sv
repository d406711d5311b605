module tb_cap_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        cap_start,
    input logic [ 3:0] cfg_cap_ctrl_tap,
    input logic        cfg_cap_ctrl_pol,
    input logic [ 3:0] cfg_cap_ctrl_trig,
    input logic [ 5:0] cfg_cap_addr_word,
    input logic [15:0] cfg_cap_addr_lane,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pslverr,
    input logic        st_los,
    input logic        ev_lock_lost,
    input logic        inc_cma_restart,
    input logic [ 8:0] inc_slip_x,
    input logic [ 8:0] inc_slip_y,
    input logic        cap_adc_valid,
    input logic        cap_ing_valid,
    input logic        cap_cdb_valid,
    input logic [ 5:0] cap_sec_valid,
    input logic        cap_mimo_valid,
    input logic        cap_foe_valid,
    input logic        cap_cpr_valid,
    input logic        cap_llr_valid,
    input logic        st_cap_busy,
    input logic        st_cap_done,
    input logic [23:0] st_cap_data,
    input logic        st_cap_ready,
    input logic        ev_cap_done
);

  import ldb_tb_pkg::*;
  import tb_mon_pkg::*;


  longint cycle;
  bit ctrl_check;
  int ctrl_expected;
  int reported;
  logic [21:0] last_address;

  initial begin
    cycle = 0;
    ctrl_check = 1'b0;
    reported = 0;
  end

  function automatic void mismatch(input string what);
    if (reported < 10) fail(what);
    else errors++;
    reported++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tb_top_pkg::scoreboard_on) begin
      int view;
      int valid;
      int events;
      int row;
      bit ctrl_write;
      cap_mon_clocks++;

      // busy and done against the model's view of this clock
      view = mon_cap_view(mon, int'(cycle));
      if (view >= 0) begin
        checks++;
        if ($isunknown({st_cap_busy, st_cap_done}) || {st_cap_done, st_cap_busy} != 2'(view))
          mismatch($sformatf(
                   "capture in clock %0d: busy %b done %b, model %0d %0d",
                   cycle,
                   st_cap_busy,
                   st_cap_done,
                   view & 1,
                   (view >> 1) & 1
                   ));
      end

      // read-out: a ready entry is the model's entry of an address held since the clock before
      if (st_cap_ready === 1'b1 && st_cap_done === 1'b1 &&
          {cfg_cap_addr_lane, cfg_cap_addr_word} == last_address) begin
        int error;
        int expected;
        expected = mon_cap_read(mon, int'(cfg_cap_addr_word), int'(cfg_cap_addr_lane), error);
        checks++;
        if ($isunknown(st_cap_data) || st_cap_data !== 24'(expected))
          mismatch($sformatf(
                   "capture read-out in clock %0d, word %0d lane %0d: %h, model %h",
                   cycle,
                   cfg_cap_addr_word,
                   cfg_cap_addr_lane,
                   st_cap_data,
                   24'(expected)
                   ));
      end

      // the stored fields follow an accepted CAP_CTRL write and keep their value after a refused one
      if (ctrl_check) begin
        checks++;
        if (int'({cfg_cap_ctrl_trig, 2'b00, cfg_cap_ctrl_pol, cfg_cap_ctrl_tap, 1'b0}) != ctrl_expected)
          mismatch($sformatf(
                   "CAP_CTRL fields %0d %0d %0d in clock %0d, model %0d %0d %0d",
                   cfg_cap_ctrl_tap,
                   cfg_cap_ctrl_pol,
                   cfg_cap_ctrl_trig,
                   cycle,
                   (ctrl_expected >> 1) & 15,
                   (ctrl_expected >> 5) & 1,
                   (ctrl_expected >> 8) & 15
                   ));
        ctrl_check = 1'b0;
      end

      last_address = {cfg_cap_addr_lane, cfg_cap_addr_word};
      valid = int'(cap_ing_valid) | (int'(cap_cdb_valid) << 1) | (int'(cap_sec_valid) << 2) |
          (int'(cap_mimo_valid) << 8) | (int'(cap_foe_valid) << 9) | (int'(cap_cpr_valid) << 10) |
          (int'(cap_llr_valid) << 11) | (int'(cap_adc_valid) << 12);
      events = int'(st_los) | (int'(ev_lock_lost) << 1) | (int'(inc_cma_restart) << 2) |
          (int'(inc_slip_x != 0 || inc_slip_y != 0) << 3);
      ctrl_write = psel && penable && pready && pwrite && paddr[15:2] == ADDR_CAP_CTRL[15:2] && pstrb[0];
      if ($isunknown({valid, events, cap_start, ctrl_write}))
        mismatch($sformatf("capture inputs unknown in clock %0d", cycle));
      if (cap_start === 1'b1) cap_starts.push_back(cycle);
      row = mon_cap_clock(mon, int'(cycle), int'(ctrl_write), int'(ctrl_write && pwdata[0]),
                          int'(pwdata[4:1]), int'(pwdata[5]), int'(pwdata[11:8]), events, valid);
      if (ctrl_write) begin
        checks++;
        if (pslverr !== 1'(mon_cap_refused(mon)))
          mismatch($sformatf(
                   "CAP_CTRL write %h in clock %0d: PSLVERR %b, model %0d",
                   pwdata,
                   cycle,
                   pslverr,
                   mon_cap_refused(
                       mon
                   )
                   ));
        ctrl_expected = mon_cap_ctrl(mon);
        ctrl_check = 1'b1;
      end
      // the completion pulse comes in the clock at whose end DONE is set
      checks++;
      if (ev_cap_done !== 1'(mon_cap_event(mon)))
        mismatch($sformatf(
                 "capture completion pulse %b in clock %0d, model %0d",
                 ev_cap_done,
                 cycle,
                 mon_cap_event(
                     mon
                 )
                 ));
      if (ev_cap_done === 1'b1) cap_done_events++;
      if (row == 0) cap_fire_clock = cycle;
      if (row == 63) cap_last_clock = cycle;
      if (row >= 0) cap_rows_taken++;
      if (mon_message(mon) != "") begin
        mismatch(mon_message(mon));
      end
    end
  end

endmodule
