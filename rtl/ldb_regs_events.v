`default_nettype none

module ldb_regs_events (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         counter_clear,
    input  wire [  3:0] counter_index,
    input  wire [  9:0] irq_clear,
    input  wire [  8:0] inc_clip_xi,
    input  wire [  8:0] inc_clip_xq,
    input  wire [  8:0] inc_clip_yi,
    input  wire [  8:0] inc_clip_yq,
    input  wire [  8:0] inc_slip_x,
    input  wire [  8:0] inc_slip_y,
    input  wire         inc_overflow,
    input  wire         inc_partial,
    input  wire         inc_reacq,
    input  wire         inc_cma_restart,
    input  wire         inc_mimo_drop,
    input  wire         inc_mimo_repeat,
    input  wire         ev_lock_lost,
    input  wire         ev_locked,
    input  wire         ev_cap_done,
    input  wire         st_los,
    input  wire         commit_done,
    input  wire         bulk_sat,
    output wire [383:0] counter_values,
    output reg  [  9:0] irq_status
);

  // the map is shared with other units, so not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ldb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNTERS = 12;

  reg los_q;

  // counters in map order
  wire [COUNTERS*9-1:0] counter_incs = {
    8'd0,
    inc_mimo_repeat,
    8'd0,
    inc_mimo_drop,
    inc_slip_y,
    inc_slip_x,
    8'd0,
    inc_cma_restart,
    8'd0,
    inc_reacq,
    8'd0,
    inc_partial,
    8'd0,
    inc_overflow,
    inc_clip_yq,
    inc_clip_yi,
    inc_clip_xq,
    inc_clip_xi
  };

  genvar counter;

  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      localparam [3:0] COUNTER_ID = counter;

      ldb_regs_counter #(
          .INC_W(9)
      ) u_counter (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(counter_clear && (counter_index == COUNTER_ID)),
          .inc  (counter_incs[9*counter+:9]),
          .count(counter_values[32*counter+:32])
      );
    end
  endgenerate

  // interrupt status
  wire [IRQ_BITS-1:0] irq_events;

  assign irq_events[IRQ_OVERFLOW_BIT] = inc_overflow;
  assign irq_events[IRQ_LOCK_LOST_BIT] = ev_lock_lost;
  assign irq_events[IRQ_LOS_BIT] = st_los && !los_q;
  assign irq_events[IRQ_CMA_RESTART_BIT] = inc_cma_restart;
  assign irq_events[IRQ_CAP_DONE_BIT] = ev_cap_done;
  assign irq_events[IRQ_SLIP_BIT] = (|inc_slip_x) || (|inc_slip_y);
  assign irq_events[IRQ_LOCKED_BIT] = ev_locked;
  assign irq_events[IRQ_PARTIAL_BIT] = inc_partial;
  assign irq_events[IRQ_COMMIT_DONE_BIT] = commit_done;
  assign irq_events[IRQ_BULK_SAT_BIT] = bulk_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_q      <= 1'b0;
      irq_status <= {IRQ_BITS{1'b0}};
    end else begin
      los_q      <= st_los;
      irq_status <= (irq_status & ~irq_clear) | irq_events;
    end
  end

endmodule

`default_nettype wire
