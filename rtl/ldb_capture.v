`default_nettype none

module ldb_capture #(
    parameter integer LANES = 256
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cap_start,
    input  wire [           3:0] cfg_cap_ctrl_tap,
    input  wire                  cfg_cap_ctrl_pol,
    input  wire [           3:0] cfg_cap_ctrl_trig,
    input  wire                  cap_addr_wr,
    input  wire [           5:0] cfg_cap_addr_word,
    input  wire [          15:0] cfg_cap_addr_lane,
    input  wire                  st_los,
    input  wire                  ev_lock_lost,
    input  wire                  inc_cma_restart,
    input  wire [           8:0] inc_slip_x,
    input  wire [           8:0] inc_slip_y,
    input  wire [  24*LANES-1:0] cap_bus,
    input  wire                  cap_bus_valid,
    output reg  [          38:0] cap_tap_en,
    output reg                   st_cap_busy,
    output reg                   st_cap_done,
    output wire [          23:0] st_cap_data,
    output wire                  st_cap_ready,
    output wire                  ev_cap_done
);

  `include "ldb_params.vh"
  `include "ldb_cap_params.vh"

  localparam [31:0] LAST_WORD = CAP_WORDS - 1;
  localparam [CAP_ROW_ADDR_W-1:0] LAST_ROW = LAST_WORD[CAP_ROW_ADDR_W-1:0];
  localparam [31:0] SETTLE_LOAD = CAP_SETTLE - 1;
  localparam [31:0] SETTLE_RESET = CAP_SETTLE + 1;
  localparam integer SETTLE_W = 5;
  localparam integer SLIP_GROUPS = 6;

  // A change is seen here one clock after its write, while reset counts from its own first
  // clock, so the two loads differ by two to free the chain CAP_SETTLE clocks after either.
  reg [3:0] tap_q;
  reg pol_q;
  reg [SETTLE_W-1:0] settle_count;

  wire change = (cfg_cap_ctrl_tap != tap_q) || (cfg_cap_ctrl_pol != pol_q);
  wire settled = (settle_count == {SETTLE_W{1'b0}}) && !change;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_q        <= 4'd0;
      pol_q        <= 1'b0;
      settle_count <= SETTLE_RESET[SETTLE_W-1:0];
    end else begin
      tap_q <= cfg_cap_ctrl_tap;
      pol_q <= cfg_cap_ctrl_pol;
      if (change) begin
        settle_count <= SETTLE_LOAD[SETTLE_W-1:0];
      end else if (settle_count != {SETTLE_W{1'b0}}) begin
        settle_count <= settle_count - 1'b1;
      end
    end
  end

  // tap decode
  wire [31:0] tap_code = {28'd0, cfg_cap_ctrl_tap};
  reg [CAP_BOUNDARIES-1:0] tap_boundary;
  reg reserved;
  reg [CAP_DELAY_MAX-1:0] tap_delay;

  always @(*) begin
    tap_boundary = {CAP_BOUNDARIES{1'b0}};
    reserved     = 1'b0;
    tap_delay    = {CAP_DELAY_MAX{1'b0}};
    if (cfg_cap_ctrl_tap == CAP_TAP_ADC) begin
      tap_boundary[CAP_B_ADC] = 1'b1;
      tap_delay[CAP_DELAY_MAX-1] = 1'b1;
    end else if (cfg_cap_ctrl_tap == CAP_TAP_LLR) begin
      tap_boundary[CAP_B_LLR] = 1'b1;
      tap_delay[CAP_DELAY_LLR-1] = 1'b1;
    end else if (cfg_cap_ctrl_tap < CAP_TAP_LLR) begin
      tap_boundary[tap_code+1] = 1'b1;
      tap_delay[CAP_DELAY_MAX-2-tap_code] = 1'b1;
    end else begin
      // reserved codes capture zeros at the words of the ingress input
      reserved = 1'b1;
      tap_delay[CAP_DELAY_MAX-1] = 1'b1;
    end
  end

  integer boundary;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_tap_en <= {CAP_TAP_EN_W{1'b0}};
    end else begin
      for (boundary = 0; boundary < CAP_BOUNDARIES; boundary = boundary + 1) begin
        cap_tap_en[CAP_EN_W*boundary+CAP_EN_X] <= tap_boundary[boundary] && !cfg_cap_ctrl_pol;
        cap_tap_en[CAP_EN_W*boundary+CAP_EN_Y] <= tap_boundary[boundary] && cfg_cap_ctrl_pol;
        cap_tap_en[CAP_EN_W*boundary+CAP_EN_VALID] <= tap_boundary[boundary] ||
            (reserved && (boundary == CAP_B_ADC));
      end
    end
  end

  // control at the boundary
  reg [1:0] state;
  reg [CAP_TRIG_W-1:0] trig;
  reg [CAP_TRIG_SLIP-1:0] event_q;
  reg los_prev;
  reg [CAP_DELAY_MAX-1:0] delay_sel;
  reg [CAP_DELAY_MAX-1:0] open_q;

  reg [SLIP_GROUPS-1:0] slip_q;

  // the slip event is the top trigger bit
  wire [CAP_TRIG_W-1:0] event_seen = {|slip_q, event_q};
  wire fire = (state == CAP_ARMED) && |(event_seen & trig);
  wire start_now = (state == CAP_PENDING) && settled && (cfg_cap_ctrl_trig == {CAP_TRIG_W{1'b0}});
  wire open_now = start_now || fire;

  wire [CAP_TRIG_SLIP-1:0] events;
  assign events[CAP_TRIG_LOS]  = st_los && !los_prev;
  assign events[CAP_TRIG_LOCK] = ev_lock_lost;
  assign events[CAP_TRIG_CMA]  = inc_cma_restart;

  // The slip counts are reduced in groups of three before their register and the groups are
  // joined after it, so the event keeps its clock with one gate at the port.
  wire [17:0] slip_counts = {inc_slip_y, inc_slip_x};
  integer slip_group;

  // control at the ram, d clocks later
  reg window;
  reg [CAP_ROW_ADDR_W-1:0] count;
  reg [CAP_ROW_W-1:0] write_row;
  reg write_valid;

  wire window_open = |(open_q & delay_sel);
  wire take = window && write_valid;
  wire take_last = take && (count == LAST_ROW);
  wire complete = take_last && !cap_start;

  always @(posedge clk) begin
    write_row <= cap_bus;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= CAP_IDLE;
      trig        <= {CAP_TRIG_W{1'b0}};
      event_q     <= {CAP_TRIG_SLIP{1'b0}};
      slip_q      <= {SLIP_GROUPS{1'b0}};
      los_prev    <= 1'b0;
      delay_sel   <= {CAP_DELAY_MAX{1'b0}};
      open_q      <= {CAP_DELAY_MAX{1'b0}};
      window      <= 1'b0;
      count       <= {CAP_ROW_ADDR_W{1'b0}};
      write_valid <= 1'b0;
      st_cap_busy <= 1'b0;
      st_cap_done <= 1'b0;
    end else begin
      los_prev    <= st_los;
      event_q     <= events;
      for (slip_group = 0; slip_group < SLIP_GROUPS; slip_group = slip_group + 1) begin
        slip_q[slip_group] <= |slip_counts[3*slip_group+:3];
      end
      write_valid <= cap_bus_valid;

      if (cap_start) begin
        state  <= CAP_PENDING;
        open_q <= {CAP_DELAY_MAX{1'b0}};
      end else begin
        open_q <= {open_q[CAP_DELAY_MAX-2:0], open_now};
        case (state)
          CAP_PENDING:
          if (settled) begin
            state     <= (cfg_cap_ctrl_trig == {CAP_TRIG_W{1'b0}}) ? CAP_RUN : CAP_ARMED;
            trig      <= cfg_cap_ctrl_trig;
            delay_sel <= tap_delay;
          end
          CAP_ARMED: if (fire) state <= CAP_RUN;
          CAP_RUN:   if (complete) state <= CAP_IDLE;
          default:   ;
        endcase
      end

      // words of the capture on the bus
      if (cap_start) begin
        window <= 1'b0;
        count  <= {CAP_ROW_ADDR_W{1'b0}};
      end else if (window_open) begin
        window <= 1'b1;
      end else if (take_last) begin
        window <= 1'b0;
      end else if (take) begin
        count <= count + 1'b1;
      end

      // status
      if (cap_start) begin
        st_cap_busy <= 1'b1;
        st_cap_done <= 1'b0;
      end else if (complete) begin
        st_cap_busy <= 1'b0;
        st_cap_done <= 1'b1;
      end
    end
  end

  assign ev_cap_done = complete;

  // buffer
  wire [CAP_ROW_W-1:0] read_row;
  wire read_fetch;

  ldb_ram_sp #(
      .DEPTH(CAP_WORDS),
      .WIDTH(CAP_ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (take || read_fetch),
      .we   (take),
      .addr (take ? count : cfg_cap_addr_word),
      .wdata(write_row),
      .rdata(read_row)
  );

  // read-out
  ldb_capture_read #(
      .LANES(LANES)
  ) u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .cap_read (st_cap_done),
      .cap_write(cap_addr_wr),
      .cap_word (cfg_cap_addr_word),
      .cap_lane (cfg_cap_addr_lane),
      .cap_rdata(read_row),
      .cap_entry(st_cap_data),
      .cap_ready(st_cap_ready),
      .cap_fetch(read_fetch)
  );

endmodule

`default_nettype wire
