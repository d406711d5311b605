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
    input logic [ 5:0] ram_row
);

  int rows_written;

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
