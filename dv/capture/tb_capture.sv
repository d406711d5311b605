module tb_capture #(
    parameter int LANES = 16
);

  localparam int WORDS = 64;
  localparam int LEVELS = ($clog2(LANES) + 1) / 2;
  localparam int SMP_BUS = 20 * LANES;
  localparam int SYM_BUS = 12 * LANES;
  localparam int LLR_BUS = 30 * LANES;
  localparam int ADC_BUS = 8 * LANES;
  localparam int WATCHDOG_CLOCKS = 2000000;

  localparam int TAP_LLR = 11;
  localparam int TAP_ADC = 12;

  localparam int TRIG_LOS = 1;
  localparam int TRIG_LOCK = 2;
  localparam int TRIG_CMA = 4;
  localparam int TRIG_SLIP = 8;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.0416 clk = ~clk;

  // host side
  logic cap_start = 1'b0;
  logic [3:0] cfg_tap = '0;
  logic cfg_pol = 1'b0;
  logic [3:0] cfg_trig = '0;
  logic [5:0] cfg_word = '0;
  logic cap_addr_wr = 1'b0;
  logic [15:0] cfg_lane = '0;

  // events
  logic st_los = 1'b0;
  logic ev_lock_lost = 1'b0;
  logic inc_cma_restart = 1'b0;
  logic [8:0] inc_slip_x = '0;
  logic [8:0] inc_slip_y = '0;

  // boundaries
  logic [ADC_BUS-1:0] adc_xi, adc_xq, adc_yi, adc_yq;
  logic adc_valid = 1'b0;
  logic [SMP_BUS-1:0] ing_x, ing_y, cdb_x, cdb_y;
  logic ing_valid = 1'b0;
  logic cdb_valid = 1'b0;
  logic [6*SMP_BUS-1:0] sec_x, sec_y;
  logic [5:0] sec_valid = '0;
  logic [SYM_BUS-1:0] mimo_x, mimo_y, foe_x, foe_y, cpr_x, cpr_y;
  logic mimo_valid = 1'b0;
  logic foe_valid = 1'b0;
  logic cpr_valid = 1'b0;
  logic [LLR_BUS-1:0] llr;
  logic [1:0] llr_format = '0;
  logic llr_valid = 1'b0;

  wire st_cap_busy;
  wire st_cap_done;
  wire [23:0] st_cap_data;
  wire st_cap_ready;
  wire ev_cap_done;

  // tap chain in boundary order, ADC input first and demapper output last
  localparam int CHAIN_TAPS = 13;
  localparam int ROW_W = 24 * LANES;

  wire [3*CHAIN_TAPS-1:0] cap_tap_en;
  wire [ROW_W-1:0] chain_bus[CHAIN_TAPS+1];
  wire chain_valid[CHAIN_TAPS+1];

  assign chain_bus[0] = '0;
  assign chain_valid[0] = 1'b0;

  // the ADC tap takes each lane as an I and Q pair, I in the lower byte, as the word buses are laid out
  logic [2*ADC_BUS-1:0] adc_x_pairs;
  logic [2*ADC_BUS-1:0] adc_y_pairs;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      adc_x_pairs[16*lane+:16] = {adc_xq[8*lane+:8], adc_xi[8*lane+:8]};
      adc_y_pairs[16*lane+:16] = {adc_yq[8*lane+:8], adc_yi[8*lane+:8]};
    end
  end

  ldb_capture_tap #(
      .LANES(LANES),
      .SAMPLE_W(8),
      .ENTRIES(LANES)
  ) u_tap_adc (
      .clk          (clk),
      .cap_x        (adc_x_pairs),
      .cap_y        (adc_y_pairs),
      .cap_valid    (adc_valid),
      .cap_en       (cap_tap_en[0+:3]),
      .cap_bus_in   (chain_bus[0]),
      .cap_valid_in (chain_valid[0]),
      .cap_bus_out  (chain_bus[1]),
      .cap_valid_out(chain_valid[1])
  );

  for (genvar k = 1; k <= 8; k++) begin : g_sample_tap
    wire [SMP_BUS-1:0] x = (k == 1) ? ing_x : (k == 2) ? cdb_x : sec_x[SMP_BUS*(k-3)+:SMP_BUS];
    wire [SMP_BUS-1:0] y = (k == 1) ? ing_y : (k == 2) ? cdb_y : sec_y[SMP_BUS*(k-3)+:SMP_BUS];
    wire valid = (k == 1) ? ing_valid : (k == 2) ? cdb_valid : sec_valid[k-3];

    ldb_capture_tap #(
        .LANES(LANES),
        .SAMPLE_W(10),
        .ENTRIES(LANES)
    ) u_tap (
        .clk          (clk),
        .cap_x        (x),
        .cap_y        (y),
        .cap_valid    (valid),
        .cap_en       (cap_tap_en[3*k+:3]),
        .cap_bus_in   (chain_bus[k]),
        .cap_valid_in (chain_valid[k]),
        .cap_bus_out  (chain_bus[k+1]),
        .cap_valid_out(chain_valid[k+1])
    );
  end

  for (genvar k = 9; k <= 11; k++) begin : g_symbol_tap
    wire [SYM_BUS-1:0] x = (k == 9) ? mimo_x : (k == 10) ? foe_x : cpr_x;
    wire [SYM_BUS-1:0] y = (k == 9) ? mimo_y : (k == 10) ? foe_y : cpr_y;
    wire valid = (k == 9) ? mimo_valid : (k == 10) ? foe_valid : cpr_valid;

    ldb_capture_tap #(
        .LANES(LANES),
        .SAMPLE_W(12),
        .ENTRIES(LANES / 2)
    ) u_tap (
        .clk          (clk),
        .cap_x        (x),
        .cap_y        (y),
        .cap_valid    (valid),
        .cap_en       (cap_tap_en[3*k+:3]),
        .cap_bus_in   (chain_bus[k]),
        .cap_valid_in (chain_valid[k]),
        .cap_bus_out  (chain_bus[k+1]),
        .cap_valid_out(chain_valid[k+1])
    );
  end

  ldb_capture_llr #(
      .LANES(LANES)
  ) u_tap_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .cap_llr       (llr),
      .cap_llr_format(llr_format),
      .cap_valid     (llr_valid),
      .cap_en        (cap_tap_en[36+:3]),
      .cap_bus_in    (chain_bus[12]),
      .cap_valid_in  (chain_valid[12]),
      .cap_bus_out   (chain_bus[13]),
      .cap_valid_out (chain_valid[13])
  );

  ldb_capture #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cap_start        (cap_start),
      .cfg_cap_ctrl_tap (cfg_tap),
      .cfg_cap_ctrl_pol (cfg_pol),
      .cfg_cap_ctrl_trig(cfg_trig),
      .cap_addr_wr      (cap_addr_wr),
      .cfg_cap_addr_word(cfg_word),
      .cfg_cap_addr_lane(cfg_lane),
      .st_los           (st_los),
      .ev_lock_lost     (ev_lock_lost),
      .inc_cma_restart  (inc_cma_restart),
      .inc_slip_x       (inc_slip_x),
      .inc_slip_y       (inc_slip_y),
      .cap_bus          (chain_bus[13]),
      .cap_bus_valid    (chain_valid[13]),
      .cap_tap_en       (cap_tap_en),
      .st_cap_busy      (st_cap_busy),
      .st_cap_done      (st_cap_done),
      .st_cap_data      (st_cap_data),
      .st_cap_ready     (st_cap_ready),
      .ev_cap_done      (ev_cap_done)
  );

  // bookkeeping
  string test_name;
  longint checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_capture: %s (clock %0d)", what, cycle);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "tb_capture: watchdog");
  end

  // stimulus, driven at the falling edge so every clock has one value
  int valid_percent = 60;
  int event_permille = 4;
  bit events_on = 1'b1;
  bit force_lock = 1'b0;

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit rare(input int permille);
    return $urandom_range(999) < permille;
  endfunction

  task automatic fill(output logic [6*SMP_BUS-1:0] bus, input int bits);
    bus = '0;
    for (int bit_index = 0; bit_index < bits; bit_index += 32) bus[bit_index+:32] = $urandom;
  endtask

  always @(negedge clk) begin
    logic [6*SMP_BUS-1:0] value;

    fill(value, ADC_BUS);
    adc_xi <= value[ADC_BUS-1:0];
    fill(value, ADC_BUS);
    adc_xq <= value[ADC_BUS-1:0];
    fill(value, ADC_BUS);
    adc_yi <= value[ADC_BUS-1:0];
    fill(value, ADC_BUS);
    adc_yq <= value[ADC_BUS-1:0];
    fill(value, SMP_BUS);
    ing_x <= value[SMP_BUS-1:0];
    fill(value, SMP_BUS);
    ing_y <= value[SMP_BUS-1:0];
    fill(value, SMP_BUS);
    cdb_x <= value[SMP_BUS-1:0];
    fill(value, SMP_BUS);
    cdb_y <= value[SMP_BUS-1:0];
    fill(value, 6 * SMP_BUS);
    sec_x <= value;
    fill(value, 6 * SMP_BUS);
    sec_y <= value;
    fill(value, SYM_BUS);
    mimo_x <= value[SYM_BUS-1:0];
    fill(value, SYM_BUS);
    mimo_y <= value[SYM_BUS-1:0];
    fill(value, SYM_BUS);
    foe_x <= value[SYM_BUS-1:0];
    fill(value, SYM_BUS);
    foe_y <= value[SYM_BUS-1:0];
    fill(value, SYM_BUS);
    cpr_x <= value[SYM_BUS-1:0];
    fill(value, SYM_BUS);
    cpr_y <= value[SYM_BUS-1:0];
    fill(value, LLR_BUS);
    llr <= value[LLR_BUS-1:0];
    llr_format <= 2'($urandom_range(2));

    adc_valid <= chance(valid_percent);
    ing_valid <= chance(valid_percent);
    cdb_valid <= chance(valid_percent);
    for (int section = 0; section < 6; section++) sec_valid[section] <= chance(valid_percent);
    mimo_valid <= chance(valid_percent);
    foe_valid  <= chance(valid_percent);
    cpr_valid  <= chance(valid_percent);
    llr_valid  <= chance(valid_percent);

    // loss of signal is a level, so it toggles rarely; the other events are pulses
    if (events_on && rare(event_permille)) st_los <= !st_los;
    ev_lock_lost <= (events_on && rare(event_permille)) || force_lock;
    inc_cma_restart <= events_on && rare(event_permille);
    inc_slip_x <= (events_on && rare(event_permille)) ? 9'($urandom_range(1, 3)) : 9'd0;
    inc_slip_y <= (events_on && rare(event_permille)) ? 9'($urandom_range(1, 3)) : 9'd0;
  end

  // model hooks
  wire model_clk = clk;
  wire model_rst_n = rst_n;
  wire model_start = cap_start;
  wire [3:0] model_tap = cfg_tap;
  wire model_pol = cfg_pol;
  wire [3:0] model_trig = cfg_trig;
  wire model_los = st_los;
  wire model_lock = ev_lock_lost;
  wire model_cma = inc_cma_restart;
  wire model_slip = (inc_slip_x != 0) || (inc_slip_y != 0);
  wire model_busy = st_cap_busy;
  wire model_done = st_cap_done;
  wire model_event = ev_cap_done;
  wire [23:0] model_data = st_cap_data;

  wire [LLR_BUS-1:0] model_llr = llr;
  wire [1:0] model_llr_format = llr_format;

  // boundary buses
  function automatic logic [SMP_BUS-1:0] sample_bus(input int tap, input bit pol);
    case (tap)
      0: return pol ? ing_y : ing_x;
      1: return pol ? cdb_y : cdb_x;
      default: return pol ? sec_y[SMP_BUS*(tap-2)+:SMP_BUS] : sec_x[SMP_BUS*(tap-2)+:SMP_BUS];
    endcase
  endfunction

  function automatic logic [SYM_BUS-1:0] symbol_bus(input int tap, input bit pol);
    case (tap)
      8: return pol ? mimo_y : mimo_x;
      9: return pol ? foe_y : foe_x;
      default: return pol ? cpr_y : cpr_x;
    endcase
  endfunction

  function automatic bit boundary_valid(input int tap);
    case (tap)
      0: return ing_valid;
      1: return cdb_valid;
      2, 3, 4, 5, 6, 7: return sec_valid[tap-2];
      8: return mimo_valid;
      9: return foe_valid;
      10: return cpr_valid;
      11: return llr_valid;
      default: return adc_valid;
    endcase
  endfunction

  `include "capture_model.svh"

  // host actions
  task automatic start(input int tap, input bit pol, input int trig);
    @(negedge clk);
    cap_start <= 1'b1;
    @(negedge clk);
    cap_start <= 1'b0;
    cfg_tap   <= 4'(tap);
    cfg_pol   <= pol;
    cfg_trig  <= 4'(trig);
  endtask

  task automatic wait_done(input int limit = 200000);
    int waited = 0;
    while (!(m_done && st_cap_done) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(m_done && st_cap_done, "capture did not complete");
  endtask

  // one entry: the address write strobe in the access clock and the address in the next, as the
  // register block gives them, then ready low for L clocks even for an unchanged address
  task automatic read_entry(input int word, input int lane);
    logic [23:0] expected;
    expected = (lane < LANES) ? m_kept[word][lane] : 24'd0;
    @(negedge clk);
    cap_addr_wr <= 1'b1;
    @(negedge clk);
    cap_addr_wr <= 1'b0;
    cfg_word <= 6'(word);
    cfg_lane <= 16'(lane);
    @(posedge clk);
    for (int level = 0; level < LEVELS; level++) begin
      @(posedge clk);
      check(!st_cap_ready, $sformatf(
            "ready %b %0d clocks after the address", st_cap_ready, level + 1));
    end
    @(posedge clk);
    check(st_cap_ready, "read-out not ready");
    check(st_cap_data === expected, $sformatf(
          "word %0d lane %0d read %h, expected %h", word, lane, st_cap_data, expected));
  endtask

  // ready low from the clock DONE is seen to L clocks after it
  task automatic check_done_latency();
    logic [23:0] expected;
    @(posedge clk);
    while (!st_cap_done) @(posedge clk);
    expected = (cfg_lane < LANES) ? m_kept[cfg_word][cfg_lane] : 24'd0;
    check(!st_cap_ready, "ready in the clock DONE rises");
    for (int level = 0; level < LEVELS; level++) begin
      @(posedge clk);
      check(!st_cap_ready, "ready too early after DONE");
    end
    @(posedge clk);
    check(st_cap_ready && st_cap_data === expected, $sformatf(
          "entry %h ready %b at DONE + L + 1, expected %h", st_cap_data, st_cap_ready, expected));
  endtask

  task automatic read_all(input bit every_lane);
    int lanes_read;
    lanes_read = every_lane ? LANES : 4;
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < lanes_read; lane++) begin
        read_entry(word, every_lane ? lane : $urandom_range(LANES - 1));
      end
    end
    read_entry(5, LANES);
    read_entry(63, 16'hFFFF);
    read_entry(0, LANES - 1);
  endtask

  task automatic capture(input int tap, input bit pol, input int trig, input bit every_lane);
    start(tap, pol, trig);
    check_done_latency();
    check(m_tap == tap && m_pol == pol, "model did not take the tap");
    if (trig != 0) check(m_fire_clock > m_start_clock, "trigger fired before the start");
    read_all(every_lane);
  endtask

  // the stored fields return to zero with the register block
  task automatic pulse_reset(input int clocks);
    @(negedge clk);
    rst_n <= 1'b0;
    cfg_tap <= '0;
    cfg_pol <= 1'b0;
    cfg_trig <= '0;
    repeat (clocks) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_words(input int words);
    while (m_count < words && m_state != M_IDLE) @(posedge clk);
  endtask

  initial begin
    int abandoned_before;

    if (!$value$plusargs("NAME=%s", test_name)) test_name = "capture";

    // a falling edge, so the asynchronous resets act before the first clock
    #0.1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);

    // every tap and both polarizations at once, with gaps
    events_on = 1'b0;
    for (int tap = 0; tap < 16; tap++) begin
      for (int pol = 0; pol < 2; pol++) begin
        valid_percent = $urandom_range(30, 100);
        capture(tap, pol[0], 0, pol == 0 || LANES <= 16);
      end
    end

    $display("tb_capture: triggers at clock %0d", cycle);
    // triggers, one at a time and all together, with every kind of event around
    events_on = 1'b1;
    valid_percent = 70;
    capture(TAP_ADC, 1'b0, TRIG_LOS, 1'b0);
    capture(8, 1'b1, TRIG_LOCK, 1'b0);
    capture(TAP_LLR, 1'b1, TRIG_CMA, 1'b0);
    capture(4, 1'b0, TRIG_SLIP, 1'b0);
    capture(10, 1'b1, TRIG_LOCK | TRIG_SLIP, 1'b0);
    capture(1, 1'b1, 15, 1'b0);

    $display("tb_capture: event in the START clock at clock %0d", cycle);
    // an event in the clock of the START does not fire, one in the next clock does, on a chain
    // settled at the FOE output beforehand
    events_on = 1'b0;
    @(negedge clk);
    cfg_tap  <= 4'd9;
    cfg_pol  <= 1'b0;
    cfg_trig <= 4'(TRIG_LOCK);
    repeat (CAP_SETTLE + 2) @(posedge clk);
    force_lock = 1'b1;
    @(negedge clk);
    cap_start <= 1'b1;
    @(posedge clk);
    force_lock = 1'b0;
    @(negedge clk);
    cap_start <= 1'b0;
    cfg_tap   <= 4'd9;
    cfg_pol   <= 1'b0;
    cfg_trig  <= 4'(TRIG_LOCK);
    repeat (40) @(posedge clk);
    check(m_state == M_ARMED && st_cap_busy, "capture fired on an event in the START clock");
    @(negedge clk);
    cap_start <= 1'b1;
    @(posedge clk);
    force_lock = 1'b1;
    @(negedge clk);
    cap_start <= 1'b0;
    @(posedge clk);
    force_lock = 1'b0;
    check_done_latency();
    check(m_fire_clock == m_start_clock + 1, "event in the clock after START did not fire");
    read_all(1'b0);

    $display("tb_capture: restarts at clock %0d", cycle);
    // a new START while running and while armed restarts; the register block refuses a change of
    // tap or polarization then, so both stay
    valid_percent = 80;
    start(TAP_ADC, 1'b1, 0);
    wait_words(20);
    start(TAP_ADC, 1'b1, 0);
    wait_words(33);
    start(TAP_ADC, 1'b1, 0);
    check_done_latency();
    check(m_tap == TAP_ADC && m_pol, "restart did not keep the tap");
    read_all(1'b1);
    start(3, 1'b0, TRIG_CMA);
    repeat (30) @(posedge clk);
    start(3, 1'b0, 0);
    check_done_latency();
    read_all(1'b0);

    $display("tb_capture: write without START at clock %0d", cycle);
    // TRIG written without START during a capture waits for the next START
    start(2, 1'b0, 0);
    wait_words(10);
    @(negedge clk);
    cfg_trig <= 4'(TRIG_LOS);
    check_done_latency();
    check(m_tap == 2 && !m_pol && m_trig == 0, "a write without START changed the capture");
    read_all(1'b0);

    $display("tb_capture: START at completion at clock %0d", cycle);
    // a START in the clock of the completion wins
    start(7, 1'b1, 0);
    abandoned_before = abandoned;
    while (!(m_event_at >= 0 && cycle == m_event_at)) @(negedge clk);
    cap_start <= 1'b1;
    @(negedge clk);
    cap_start <= 1'b0;
    cfg_trig  <= 4'd0;
    check_done_latency();
    check(m_tap == 7 && abandoned == abandoned_before + 1, "START at the completion did not restart");
    read_all(1'b0);

    $display("tb_capture: reset at clock %0d", cycle);
    // reset in mid-capture, then a capture from reset
    start(8, 1'b0, 0);
    wait_words(30);
    pulse_reset(3);
    repeat (20) @(posedge clk);
    check(!st_cap_busy && !st_cap_done && st_cap_data === 24'd0, "state left after reset");
    start(TAP_LLR, 1'b0, 0);
    check_done_latency();
    read_all(1'b1);

    $display("tb_capture: reset while armed at clock %0d", cycle);
    // reset while armed
    events_on = 1'b0;
    start(0, 1'b1, TRIG_SLIP);
    repeat (30) @(posedge clk);
    pulse_reset(2);
    repeat (10) @(posedge clk);
    check(!st_cap_busy, "armed capture survived reset");
    start(0, 1'b1, 0);
    check_done_latency();
    read_all(1'b0);

    $display("tb_capture: loss of signal held across START at clock %0d", cycle);
    // a loss of signal present at the START is no trigger, its next rising edge is
    @(negedge clk);
    st_los <= 1'b1;
    repeat (5) @(posedge clk);
    start(TAP_ADC, 1'b1, TRIG_LOS);
    repeat (40) @(posedge clk);
    check(m_state == M_ARMED && st_cap_busy, "capture fired on a loss of signal held since the START");
    @(negedge clk);
    st_los <= 1'b0;
    repeat (3) @(negedge clk);
    st_los <= 1'b1;
    check_done_latency();
    read_all(1'b0);
    @(negedge clk);
    st_los <= 1'b0;

    repeat (10) @(posedge clk);
    check(completions == 46, $sformatf("%0d captures completed, 46 expected", completions));
    check(abandoned == 7, $sformatf("%0d captures abandoned, 7 expected", abandoned));
    if (errors == 0 && checks > 0) $display("PASS %s checks=%0d", test_name, checks);
    else $display("FAIL %s errors=%0d checks=%0d", test_name, errors, checks);
    $finish;
  end

endmodule
