module ldb_capture_chk #(
    parameter int WORDS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cap_start,
    input logic        st_cap_busy,
    input logic        st_cap_done,
    input logic        st_cap_ready,
    input logic [23:0] st_cap_data,
    input logic        ev_cap_done,
    input logic        ram_write,
    input logic [ 5:0] ram_row,
    input logic [ 3:0] cfg_cap_ctrl_tap,
    input logic        cfg_cap_ctrl_pol,
    input logic [ 3:0] cfg_cap_ctrl_trig,
    input logic        fire,
    input logic [ 3:0] fired_events
);

  int rows_written;

  // taps started and the events that fired an armed capture
  covergroup cg_capture @(posedge clk);
    cp_tap: coverpoint cfg_cap_ctrl_tap iff (rst_n && cap_start) {
      bins adc = {12};
      bins ingress = {0};
      bins bulk_cd = {1};
      bins sections[] = {[2:7]};
      bins mimo = {8};
      bins foe = {9};
      bins cpr = {10};
      bins llr = {11};
      bins reserved = {[13:15]};
    }
    cp_pol: coverpoint cfg_cap_ctrl_pol iff (rst_n && cap_start);
    cp_trigger: coverpoint cfg_cap_ctrl_trig iff (rst_n && cap_start) {
      bins immediate = {0};
      bins single[] = {1, 2, 4, 8};
      bins several = {3, [5:7], [9:15]};
    }
    cp_fired: coverpoint fired_events iff (rst_n && fire) {
      wildcard bins los = {4'b???1};
      wildcard bins lock_lost = {4'b??1?};
      wildcard bins cma_restart = {4'b?1??};
      wildcard bins slip = {4'b1???};
    }
  endgroup

  cg_capture capture_cover = new;

  // status
  busy_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(st_cap_busy && st_cap_done))
  else $error("ldb_capture_chk: BUSY and DONE together");

  start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cap_start |=> st_cap_busy && !st_cap_done)
  else $error("ldb_capture_chk: START did not set BUSY and clear DONE");

  event_sets_done :
  assert property (@(posedge clk) disable iff (!rst_n) ev_cap_done |=> st_cap_done && !st_cap_busy)
  else $error("ldb_capture_chk: CAP_DONE event without DONE");

  done_only_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(st_cap_done) |-> $past(ev_cap_done))
  else $error("ldb_capture_chk: DONE rose without a CAP_DONE event");

  busy_ends_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(st_cap_busy) |-> $past(ev_cap_done))
  else $error("ldb_capture_chk: BUSY fell without completion");

  event_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ev_cap_done |-> st_cap_busy && !cap_start)
  else $error("ldb_capture_chk: CAP_DONE event outside a capture");

  // buffer writes
  write_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> st_cap_busy)
  else $error("ldb_capture_chk: RAM written outside a capture");

  ready_only_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) st_cap_ready && !st_cap_busy |-> st_cap_done)
  else $error("ldb_capture_chk: read-out ready with no capture held");

  no_unknown_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {st_cap_busy, st_cap_done, st_cap_ready, ev_cap_done, st_cap_data}
  ))
  else $error("ldb_capture_chk: unknown output");

  // rows are written once each, in order, from row 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_written <= 0;
    end else if (cap_start) begin
      rows_written <= 0;
    end else if (ram_write) begin
      if (int'(ram_row) != rows_written)
        $error("ldb_capture_chk: row %0d written, row %0d expected", ram_row, rows_written);
      if (ev_cap_done && rows_written != WORDS - 1)
        $error("ldb_capture_chk: completion after %0d rows", rows_written + 1);
      rows_written <= rows_written + 1;
    end else if (ev_cap_done) begin
      $error("ldb_capture_chk: completion without its last row");
    end
  end

endmodule
