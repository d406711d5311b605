// golden model of the capture page; the including module provides the model_ signals, the
// adc buses, sample_bus, symbol_bus, boundary_valid, check and cycle, and with CAPTURE_APB defined
// also model_write, model_write_tap, model_write_pol and model_error of a CAP_CTRL write

typedef enum int {
  M_IDLE,
  M_PENDING,
  M_ARMED,
  M_RUN
} model_state_t;

localparam int CAP_SETTLE = 18;

model_state_t m_state = M_IDLE;
int m_tap;
bit m_pol;
int m_trig;
longint m_from;
int m_count;
longint m_start_clock = -1;
longint m_fire_clock = -1;
longint m_event_at = -1;
longint m_done_at = -1;
longint m_settle_from = 0;
longint m_arm_from = 0;
bit m_after_reset = 1'b1;
logic [3:0] m_prev_tap = '0;
logic m_prev_pol = 1'b0;
int refusals = 0;
bit m_busy = 1'b0;
bit m_done = 1'b0;
bit m_los_prev = 1'b0;
bit m_held = 1'b0;
int completions = 0;
int abandoned = 0;
logic [23:0] m_rows[WORDS][LANES];
logic [23:0] m_kept[WORDS][LANES];

// expected entries of the boundaries, from their signals in this clock
function automatic logic [11:0] extend8(input logic [7:0] value);
  return {{4{value[7]}}, value};
endfunction

function automatic logic [11:0] extend10(input logic [9:0] value);
  return {{2{value[9]}}, value};
endfunction

function automatic logic [23:0] expected_entry(input int tap, input bit pol, input int lane);
  logic [SMP_BUS-1:0] samples;
  logic [SYM_BUS-1:0] symbols;
  logic [19:0] four;
  int per_symbol, llrs, first, index;

  if (tap == TAP_ADC) begin
    return pol ? {extend8(adc_yq[8*lane+:8]), extend8(adc_yi[8*lane+:8])} :
        {extend8(adc_xq[8*lane+:8]), extend8(adc_xi[8*lane+:8])};
  end else if (tap <= 7) begin
    samples = sample_bus(tap, pol);
    return {extend10(samples[20*lane+10+:10]), extend10(samples[20*lane+:10])};
  end else if (tap <= 10) begin
    symbols = symbol_bus(tap, pol);
    return (lane < LANES / 2) ? symbols[24*lane+:24] : 24'd0;
  end else if (tap == TAP_LLR) begin
    per_symbol = (model_llr_format == 2'd0) ? 2 : (model_llr_format == 2'd1) ? 4 : 6;
    llrs = per_symbol * LANES / 2;
    first = pol ? llrs : 0;
    four = '0;
    for (int slot = 0; slot < 4; slot++) begin
      index = 4 * lane + slot;
      if (index < llrs) four[5*slot+:5] = model_llr[5*(first+index)+:5];
    end
    return {4'd0, four};
  end
  return 24'd0;
endfunction

// clocks from a word on the boundary to its RAM write
function automatic int tap_delay(input int tap);
  case (tap)
    0: return 13;
    1: return 12;
    2, 3, 4, 5, 6, 7: return 13 - tap;
    8: return 5;
    9: return 4;
    10: return 3;
    11: return 4;
    default: return 14;
  endcase
endfunction

function automatic bit event_hit(input int trig);
  bit [3:0] events;
  events[0] = model_los && !m_los_prev;
  events[1] = model_lock;
  events[2] = model_cma;
  events[3] = model_slip;
  return (events & 4'(trig)) != 0;
endfunction

always @(posedge model_clk) begin
  longint k;
  k = cycle;

  if (!model_rst_n) begin
    check(!model_busy && !model_done && !model_event, "status not clear in reset");
    if (m_busy) abandoned++;
    m_state = M_IDLE;
    m_busy = 1'b0;
    m_done = 1'b0;
    m_held = 1'b0;
    m_event_at = -1;
    m_done_at = -1;
    m_los_prev = 1'b0;
    m_after_reset = 1'b1;
    m_prev_tap = '0;
    m_prev_pol = 1'b0;
  end else begin
    // outputs of this clock
    check(model_busy === m_busy, $sformatf("BUSY %b, expected %b", model_busy, m_busy));
    check(model_done === m_done, $sformatf("DONE %b, expected %b", model_done, m_done));
    check(model_event === (k == m_event_at && !model_start), $sformatf(
          "ev_cap_done %b, expected at clock %0d", model_event, m_event_at));
    if (!m_held) check(model_data === 24'd0, "CAP_DATA not zero without a capture");
`ifdef CAPTURE_APB
    if (model_write) begin
      check(model_error === (m_busy && (model_write_tap != model_tap || model_write_pol != model_pol)),
            $sformatf("CAP_CTRL write with BUSY %b: PSLVERR %b", m_busy, model_error));
      if (model_error) refusals++;
    end
`endif

    // Reset counts as a change in its first clock. The stored fields show a change from the clock
    // after its write, so the chain settles from that write plus CAP_SETTLE.
    if (m_after_reset) m_settle_from = k + CAP_SETTLE;
    else if (model_tap != m_prev_tap || model_pol != m_prev_pol) m_settle_from = k - 1 + CAP_SETTLE;
    m_after_reset = 1'b0;
    m_prev_tap = model_tap;
    m_prev_pol = model_pol;

    // state for the next clock
    if (model_start) begin
      if (m_busy) abandoned++;
      m_state = M_PENDING;
      m_start_clock = k;
      m_fire_clock = -1;
      m_count = 0;
      m_event_at = -1;
      m_done_at = -1;
      m_busy = 1'b1;
      m_done = 1'b0;
    end else begin
      case (m_state)
        M_PENDING: begin
          longint ready;
          m_tap = int'(model_tap);
          m_pol = model_pol;
          m_trig = int'(model_trig);
          ready = (m_settle_from > m_start_clock) ? m_settle_from : m_start_clock;
          m_arm_from = ready + 1;
          if (m_trig == 0) begin
            m_state = M_RUN;
            m_from  = ready + 2;
          end else if (k >= m_arm_from && event_hit(m_trig)) begin
            m_state = M_RUN;
            m_fire_clock = k;
            m_from = k + 2;
          end else begin
            m_state = M_ARMED;
          end
        end
        M_ARMED:
        if (k >= m_arm_from && event_hit(m_trig)) begin
          m_state = M_RUN;
          m_fire_clock = k;
          m_from = k + 2;
        end
        M_RUN:
        if (k >= m_from && boundary_valid(m_tap)) begin
          for (int lane = 0; lane < LANES; lane++)
          m_rows[m_count][lane] = expected_entry(m_tap, m_pol, lane);
          m_count++;
          if (m_count == WORDS) begin
            m_state = M_IDLE;
            m_event_at = k + tap_delay(m_tap);
            m_done_at = k + tap_delay(m_tap) + 1;
          end
        end
        default: ;
      endcase

      if (k + 1 == m_done_at) begin
        m_busy = 1'b0;
        m_done = 1'b1;
        m_held = 1'b1;
        m_kept = m_rows;
        completions++;
      end
    end
    m_los_prev = model_los;
  end
end
