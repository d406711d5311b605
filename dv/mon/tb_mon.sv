module tb_mon;

  import ldb_tb_pkg::*;
  import tb_top_pkg::*;
  import tb_mon_pkg::*;

  parameter int LANES = 16;

  localparam int SYMS = LANES / 2;
  localparam int LOG2_SYMS = $clog2(SYMS);
  localparam int LOAD_AT = 6 + LOG2_SYMS;
  localparam int LEVELS = (LANES <= 16) ? 2 : (LANES <= 64) ? 3 : 4;
  localparam logic [31:0] CAP_ADDRESS = 32'h0000_0507;
  localparam int CAP_SETTLE = 18;

  `include "ldb_tb_top.svh"
  `include "tb_top_commit.svh"

  string name;
  string case_base;
  string scenario;
  bit model_on;
  int host_scan_est;
  bit [31:0] pair_hold[2];
  longint ctrl_write_clocks[$];
  longint last_addr_write;
  longint start_write_clocks[$];
  int race_hits;
  int pair_reads;

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
    if (!model_on || !rst_n) return;
    void'(top_model_step(model, xi, xq, yi, yq));
    mon_step(mon, xi, xq, yi, yq);
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
    top_model_write(model, int'(address), int'(data));
    if (address == ADDR_SCAN_EST) host_scan_est = int'($signed(data[15:0]));
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
    if (!scoreboard_on || !chain_checks_on) return;
    if (top_model_check_beat(model, BEAT_BUS_MAX'(data), int'(user)) != 0)
      fail($sformatf("beat %0d: %s", beats_taken - 1, top_model_message(model)));
    checks++;
  endfunction

  // set-up

  task automatic reset_models();
    top_model_reset(model);
    mon_reset(mon);
    tb_mon_pkg::clear();
    pair_hold = '{0, 0};
    ctrl_write_clocks.delete();
    start_write_clocks.delete();
    last_addr_write = -1;
  endtask

  // the input waits while the generator writes a bank, so the token lands on the model's word
  task automatic commit_in_traffic(input int gaps);
    logic [31:0] status;
    logic [31:0] unused;
    logic error;
    adc_on = 1'b0;
    apb_transfer(1'b1, ADDR_COMMIT, 32'h1, 4'hF, unused, error);
    checks++;
    if (error) fail("COMMIT refused");
    else top_model_commit(model);
    wait_clocks(4);
    do apb_read(ADDR_STATUS, status); while (status[1]);
    adc_gap_percent = gaps;
    adc_on = 1'b1;
    do apb_read(ADDR_STATUS, status); while (status[0]);
  endtask

  // manual mode, every loop of the case on, before the first word
  task automatic setup_manual();
    int tr_start;
    tr_start = adc_cfg_int("tr_start", 32'h6000);
    apb_write(ADDR_STALL_CLOCKS, 32'hFFFF);
    apb_expect(ADDR_PARAMS, 32'h0000_01FF, 32'(LANES));
    load_registers({case_base, ".regs"}, 1);
    tr_write_value   = tr_start;
    tr_write_pending = 1'b1;
    apb_write(ADDR_TR_PHASE, 32'(tr_start));
    wait_clocks(3);
    if (tr_write_pending) fail("no tr_valid after the TR_PHASE write");
    tr_write_pending = 1'b0;
    apb_write(ADDR_FOE_FREQ, 32'h0);
    if (adc_cfg_int("mimo_init", 0) != 0) begin
      logic [31:0] data;
      apb_read(ADDR_MIMO_CTRL, data);
      apb_write(ADDR_MIMO_CTRL, data | 32'h100);
    end
    commit_in_stall();
    apb_write(ADDR_CTRL, 32'(adc_cfg_int("ctrl", 32'h3E)));
  endtask

  // automatic mode from reset, the input still off
  task automatic setup_auto();
    logic [31:0] status;
    chain_checks_on  = 1'b0;
    pmon_from_design = 1'b1;
    mon_strict_taps(mon, (1 << TAP_ING) | (1 << TAP_ADC));
    tb_acq_pkg::compare_on = 1'b1;
    load_registers({case_base, ".regs"}, 1);
    apb_write(ADDR_COMMIT, 32'h1);
    do apb_read(ADDR_STATUS, status); while (status[0]);
    top_model_commit_now(model);
    apb_write(ADDR_CTRL, 32'h1);
  endtask

  task automatic drain();
    adc_on = 1'b0;
    wait_clocks(600);
  endtask

  // performance monitor reads

  task automatic pmon_write_ctrl(input int log2_symbols);
    apb_write(ADDR_PMON_CTRL, 32'(log2_symbols));
    ctrl_write_clocks.push_back(cycle);
  endtask

  // the signal word first, which holds the error word of its window
  task automatic pmon_read_pair(input int pol, output bit race);
    logic [31:0] sig;
    logic [31:0] err;
    longint a;
    bit [31:0] expected_sig;
    bit [31:0] expected_err;
    apb_read(pol ? ADDR_PMON_SIG_Y : ADDR_PMON_SIG_X, sig);
    // the read is decoded in the clock before it completes, from status sampled a clock earlier
    a = cycle - 2;
    expected_sig = pmon_visible(a, 2 * pol);
    pair_hold[pol] = pmon_visible(a, 2 * pol + 1);
    apb_read(pol ? ADDR_PMON_ERR_Y : ADDR_PMON_ERR_X, err);
    expected_err = pair_hold[pol];
    check(sig === expected_sig && err === expected_err, $sformatf(
          "%s pair read in clock %0d: %0d %0d, model %0d %0d",
          pol ? "Y" : "X",
          a,
          sig,
          err,
          expected_sig,
          expected_err
          ));
    // the load of clock a is known by now, two clocks after the signal read
    race = 1'b0;
    foreach (pmon_loads[i]) if (pmon_loads[i].clock == a + 1) race = 1'b1;
    pair_reads++;
  endtask

  task automatic pmon_read_all();
    bit race;
    pmon_read_pair(0, race);
    pmon_read_pair(1, race);
  endtask

  // readbacks of the dispersion and the frequency on a drained chain
  task automatic readbacks();
    apb_expect(ADDR_CD_ACTIVE, 32'hFFFF, 32'(mon_readback(mon, 0)));
    apb_expect(ADDR_CD_SECSUM, 32'hFFFF, 32'(mon_readback(mon, 1)));
    apb_expect(ADDR_PMON_SCAN_EST, 32'hFFFF, 32'(host_scan_est));
    apb_expect(ADDR_FOE_FREQ, 32'hFF_FFFF, 32'(mon_readback(mon, 2)));
    apb_expect(ADDR_FOE_EST, 32'hFF_FFFF, 32'(mon_readback(mon, 3)));
  endtask

  task automatic wait_windows(input longint count, input int limit);
    longint target;
    int waited;
    target = pmon_windows + count;
    waited = 0;
    while (pmon_windows < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (pmon_windows < target)
      $fatal(1, "%s: %0d windows of %0d after %0d clocks", name, pmon_windows, target, waited);
  endtask

  // capture

  task automatic cap_start(input int tap, input int pol, input int trig);
    apb_write(ADDR_CAP_CTRL, 32'(1 | (tap << 1) | (pol << 5) | (trig << 8)));
    start_write_clocks.push_back(cycle);
  endtask

  task automatic cap_status(output logic [31:0] data);
    int view;
    apb_read(ADDR_CAP_STATUS, data);
    // the read is decoded in the clock before it completes, from status sampled a clock earlier
    view = mon_cap_view(mon, int'(cycle) - 2);
    if (view >= 0)
      check(data[1:0] === 2'(view), $sformatf(
            "CAP_STATUS %h in clock %0d, model busy %0d done %0d",
            data,
            cycle,
            view & 1,
            (view >> 1) & 1
            ));
  endtask

  task automatic cap_wait_done(input int limit);
    logic [31:0] data;
    int polls;
    polls = 0;
    do begin
      cap_status(data);
      polls++;
    end while (data[1:0] !== 2'b10 && polls < limit);
    checks++;
    if (data[1:0] !== 2'b10)
      $fatal(1, "%s: capture not done after %0d polls: %h", name, polls, data);
  endtask

  // a CAP_DATA read while busy is refused with zero data
  task automatic cap_read_refused();
    logic [31:0] data;
    apb_read(ADDR_CAP_DATA, data, 1'b1);
    check(data === 32'h0, $sformatf("CAP_DATA %h with PSLVERR", data));
  endtask

  task automatic cap_read_entry(input int word, input int lane);
    logic [31:0] data;
    logic error;
    longint written;
    longint access;
    longint ready;
    int expected;
    int model_error;
    apb_write(ADDR_CAP_ADDR, 32'(word | (lane << 8)));
    written = cycle;
    apb_transfer(1'b0, ADDR_CAP_DATA, 32'h0, 4'h0, data, error);
    // the access phase starts two clocks after the write, and a held entry is ready L clocks later
    access = written + 2;
    ready  = access;
    if (mon_cap_done_clock(mon) >= 0) begin
      ready = written + 2 + LEVELS;
      if (64'(mon_cap_done_clock(mon)) + 1 + LEVELS > ready)
        ready = 64'(mon_cap_done_clock(mon)) + 1 + LEVELS;
    end
    // the register block answers two clocks later, because it samples the ready flag and registers
    // its answer, and an access without a wait has two wait states
    ready += 2;
    expected = mon_cap_read(mon, word, lane, model_error);
    check(error === 1'(model_error) && data === 32'(expected) && cycle == ready, $sformatf(
          "CAP_DATA word %0d lane %0d: %h PSLVERR %b in clock %0d, model %h PSLVERR %0d in clock %0d",
          word,
          lane,
          data,
          error,
          cycle,
          expected,
          model_error,
          ready
          ));
  endtask

  // every entry of every row and one lane past the word, so that each read changes the address
  task automatic cap_read_out();
    for (int word = 0; word < 64; word++)
      for (int lane = LANES; lane >= 0; lane--) cap_read_entry(word, lane);
  endtask

  // one capture at once, read out with the input off
  task automatic cap_immediate(input int tap, input int pol, input int gaps);
    longint done_before;
    done_before = cap_done_events;
    cap_start(tap, pol, 0);
    cap_read_refused();
    adc_gap_percent = gaps;
    adc_on = 1'b1;
    cap_wait_done(4000);
    adc_on = 1'b0;
    wait_clocks(4);
    check(cap_done_events == done_before + 1, $sformatf(
          "%0d completion events for one capture", cap_done_events - done_before));
    $display("capture tap %0d pol %0d: first word %0d at clock %0d", tap, pol, mon_cap_index(mon, 0
             ), cap_fire_clock);
    cap_read_out();
  endtask

  // scenarios

  task automatic run_pmon();
    int gaps;
    int log2_symbols;
    logic [31:0] unused;
    logic error;
    gaps = adc_cfg_int("gap", 0);
    log2_symbols = adc_cfg_int("log2_symbols", LOG2_SYMS + 3);
    setup_manual();
    apb_write(ADDR_SCAN_EST, 32'h0000_FC18);
    apb_expect(ADDR_PMON_ERR_X, 32'hFFFF_FFFF, 32'h0);
    apb_expect(ADDR_PMON_ERR_Y, 32'hFFFF_FFFF, 32'h0);
    pmon_read_all();
    pmon_write_ctrl(log2_symbols);

    adc_gap_percent = gaps;
    adc_on = 1'b1;
    for (int k = 0; k < 12; k++) begin
      wait_windows(1, 20000);
      wait_clocks($urandom_range(20));
      pmon_read_all();
    end

    // a new length restarts the window, a write without the low strobe does not
    pmon_write_ctrl(log2_symbols + 1);
    wait_clocks($urandom_range(30));
    apb_transfer(1'b1, ADDR_PMON_CTRL, 32'(log2_symbols), 4'b0010, unused, error);
    check(!error, "PMON_CTRL write without the low strobe refused");
    for (int k = 0; k < 6; k++) begin
      wait_windows(1, 20000);
      pmon_read_all();
    end

    // the commit token starts a window, and so does the shortest window
    adc_on = 1'b0;
    load_registers({case_base, ".regs"}, 2);
    commit_in_traffic(gaps);
    for (int k = 0; k < 4; k++) begin
      wait_windows(1, 20000);
      pmon_read_all();
    end
    pmon_write_ctrl(0);
    wait_windows(20, 20000);
    pmon_read_all();
    pmon_write_ctrl(log2_symbols);
    wait_windows(3, 20000);

    drain();
    pmon_read_all();
    readbacks();
    apb_expect(ADDR_PMON_CTRL, 32'h1F, 32'(log2_symbols));
  endtask

  // reads aimed at the clock before the registers load, one clock earlier and one later
  task automatic run_pmon_race();
    int offsets[3] = '{-1, 0, 1};
    int log2_symbols;
    int pol;
    bit race;
    log2_symbols = LOG2_SYMS + 2;
    setup_manual();
    pmon_write_ctrl(log2_symbols);
    adc_gap_percent = 0;
    adc_on = 1'b1;
    wait_windows(2, 4000);
    for (int k = 0; k < 24; k++) begin
      longint ended;
      longint target;
      ended = pmon_window_end;
      while (pmon_window_end == ended) @(posedge clk);
      ended  = pmon_window_end;
      // an access in clock A starts right after the edge of clock A-2
      target = ended + LOAD_AT + offsets[k%3];
      while (cycle < target - 2) @(posedge clk);
      pol = (k / 3) % 2;
      pmon_read_pair(pol, race);
      if (offsets[k%3] == 0) begin
        check(race, $sformatf("read aimed at clock %0d did not meet the load", target));
        race_hits += race;
      end
    end
    drain();
    pmon_read_all();
  endtask

  // automatic mode: a raised PMON_SNR_MIN makes the locked sequencer let go
  task automatic run_snr_low();
    logic [31:0] data;
    logic [31:0] reacq;
    int limit;
    int log2_symbols;
    log2_symbols = adc_cfg_int("log2_symbols", 8);
    limit = adc_cfg_int("words", 0) - 400;
    setup_auto();
    pmon_write_ctrl(log2_symbols);
    apb_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_CAP_DONE_BIT);
    cap_start(TAP_ING, 1, TRIG_LOCK_LOST);
    adc_gap_percent = 0;
    adc_on = 1'b1;
    do begin
      wait_clocks(200);
      apb_read(ADDR_STATUS, data);
    end while (!data[STATUS_LOCKED_BIT] && int'(adc_words_sent) < limit);
    check(data[STATUS_LOCKED_BIT], $sformatf("no lock within %0d words", adc_words_sent));
    $display("locked after %0d words", adc_words_sent);
    wait_windows(4, 20000);
    pmon_read_all();
    check(!pmon_flag, "SNR-low flag set at the reset threshold after lock");
    apb_read(ADDR_CNT_REACQ, reacq);
    apb_expect(ADDR_PMON_SCAN_EST, 32'hFFFF, 32'(tb_acq_pkg::scan_model_estimate));
    cap_status(data);
    check(data[1:0] == 2'b01, "capture not armed while locked");

    apb_write(ADDR_PMON_SNR_MIN, 32'hFFFF);
    do begin
      wait_clocks(50);
      apb_read(ADDR_STATUS, data);
    end while (data[STATUS_LOCKED_BIT] && int'(adc_words_sent) < limit);
    check(!data[STATUS_LOCKED_BIT], "lock held with PMON_SNR_MIN at its top");
    check(pmon_flag, "SNR-low flag clear after the lock was lost");
    apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_LOCK_LOST_BIT, 32'(1) << IRQ_LOCK_LOST_BIT);
    apb_expect(ADDR_CNT_REACQ, 32'hFFFF_FFFF, reacq + 1);
    pmon_read_all();

    cap_wait_done(4000);
    check(irq === 1'b1, "irq low with CAP_DONE enabled");
    apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_CAP_DONE_BIT, 32'(1) << IRQ_CAP_DONE_BIT);
    drain();
    cap_read_out();
  endtask

  // every tap in turn, both polarizations over the set
  task automatic run_cap_taps();
    int taps[] = '{
        TAP_ADC,
        TAP_ING,
        TAP_CDB,
        2,
        3,
        4,
        5,
        6,
        7,
        TAP_MIMO,
        TAP_FOE,
        TAP_CPR,
        TAP_LLR
    };
    int both;
    both = adc_cfg_int("both_pols", 1);
    setup_manual();
    apb_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_CAP_DONE_BIT);
    apb_expect(ADDR_CAP_DATA, 32'hFFFF_FFFF, 32'h0);
    run_words(400, 20);
    foreach (taps[i]) begin
      if (adc_cfg_int("tap_mask", 16'h1FFF) >> taps[i] & 1) begin
        cap_immediate(taps[i], i % 2, 20);
        if (both) cap_immediate(taps[i], 1 - i % 2, 0);
      end
    end
    check(irq === 1'b1, "irq low after the captures");
    apb_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_CAP_DONE_BIT);
    apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_CAP_DONE_BIT, 32'h0);
    // a reserved tap captures zero words at the ADC valid
    cap_immediate(14, 0, 10);
  endtask

  // an armed capture fired by the event of the case
  task automatic run_cap_trigger();
    int trig;
    int tap;
    int limit;
    logic [31:0] data;
    trig  = adc_cfg_int("trig", TRIG_LOS);
    tap   = adc_cfg_int("tap", TAP_CDB);
    limit = adc_cfg_int("words", 0) - 200;
    setup_manual();
    // armed while the loss of signal is already high, so that only the next rise fires it
    if (adc_cfg_int("arm_in_los", 0) != 0) begin
      adc_gap_percent = 10;
      adc_on = 1'b1;
      do apb_read(ADDR_STATUS, data); while (!data[STATUS_LOS_BIT] && int'(adc_words_sent) < limit);
      check(data[STATUS_LOS_BIT], "no loss of signal to arm in");
    end
    cap_start(tap, adc_cfg_int("pol", 0), trig);
    if (adc_cfg_int("arm_in_los", 0) != 0) begin
      wait_clocks(200);
      cap_status(data);
      check(data[1:0] == 2'b01, $sformatf("CAP_STATUS %h while the loss of signal holds", data));
    end
    adc_gap_percent = 10;
    adc_on = 1'b1;
    do begin
      wait_clocks(100);
      apb_read(ADDR_CAP_STATUS, data);
    end while (data[1:0] != 2'b10 && int'(adc_words_sent) < limit);
    adc_on = 1'b0;
    checks++;
    if (data[1:0] != 2'b10) $fatal(1, "%s: no capture by word %0d", name, adc_words_sent);
    wait_clocks(4);
    $display("trigger %0d: first word %0d of tap %0d at clock %0d", trig, mon_cap_index(mon, 0),
             tap, cap_fire_clock);
    cap_read_out();
    apb_read(ADDR_IRQ_STATUS, data);
    case (trig)
      TRIG_LOS: check(data[IRQ_LOS_BIT], "capture fired with no loss of signal flagged");
      TRIG_CMA_RESTART: begin
        check(top_model_count(model, 0) > 0, "the model took no CMA restart");
        apb_expect(ADDR_CNT_CMA_RESTART, 32'hFFFF_FFFF, 32'(top_model_count(model, 0)));
      end
      TRIG_SLIP: begin
        check(top_model_count(model, 1) + top_model_count(model, 2) > 0,
              "the model counted no slip");
        apb_expect(ADDR_CNT_SLIP_X, 32'hFFFF_FFFF, 32'(top_model_count(model, 1)));
        apb_expect(ADDR_CNT_SLIP_Y, 32'hFFFF_FFFF, 32'(top_model_count(model, 2)));
      end
      default:  ;
    endcase
  endtask

  // a reset cuts a capture, then a new one completes
  task automatic run_cap_reset();
    logic [31:0] data;
    setup_manual();
    run_words(300, 20);
    cap_start(TAP_CPR, 1, 0);
    adc_gap_percent = 40;
    adc_on = 1'b1;
    while (cap_rows_taken < 20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    model_on = 1'b0;
    wait_clocks(4);
    adc_on = 1'b0;
    @(negedge clk);
    reset_models();
    adc_restart();
    model_on = 1'b1;
    rst_n = 1'b1;
    wait_clocks(4);
    apb_expect(ADDR_CAP_STATUS, 32'h3, 32'h0);
    apb_expect(ADDR_STATUS, 32'h3000, 32'h0);
    apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_CAP_DONE_BIT, 32'h0);
    apb_expect(ADDR_CAP_CTRL, 32'hFFFF_FFFF, 32'h0);
    apb_expect(ADDR_CAP_ADDR, 32'hFFFF_FFFF, 32'h0);
    pmon_read_all();
    apb_write(ADDR_CAP_ADDR, 32'h0000_0305);
    apb_read(ADDR_CAP_DATA, data);
    check(data === 32'h0, $sformatf("CAP_DATA %h after a reset cut the capture", data));
    setup_manual();
    run_words(300, 20);
    cap_immediate(TAP_SEC0 + 2, 0, 30);

    // a START in the first clock after reset, at the reset TAP and POL and with a change
    cap_start_at_release(1'b0, TAP_ING, 0);
    cap_start_at_release(1'b1, TAP_ADC, 1);
  endtask

  // A CAP_CTRL START is held in its access phase across the release, so that it completes in the
  // first clock after reset. Reset counts as a change of tap, so the capture waits for the chain to
  // settle. The input is off in that clock, because the model cannot tell which clock it is.
  task automatic cap_start_at_release(input bit with_traffic, input int tap, input int pol);
    longint done_before;
    longint written;
    int waited;
    adc_gap_percent = 20;
    adc_on = with_traffic;
    wait_clocks(600);
    @(negedge clk);
    rst_n = 1'b0;
    model_on = 1'b0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= ADDR_CAP_CTRL;
    pwdata <= 32'(1 | (tap << 1) | (pol << 5));
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    wait_clocks(4);
    adc_on = 1'b0;
    @(negedge clk);
    reset_models();
    adc_restart();
    model_on = 1'b1;
    rst_n = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 20);
    written = cycle;
    checks++;
    if (pready !== 1'b1 || pslverr !== 1'b0)
      fail($sformatf("START held across the release: PREADY %b PSLVERR %b", pready, pslverr));
    else start_write_clocks.push_back(written);
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    done_before = cap_done_events;
    adc_on = 1'b1;
    cap_wait_done(4000);
    adc_on = 1'b0;
    wait_clocks(4);
    check(cap_done_events == done_before + 1, $sformatf(
          "%0d completion events for the START after reset", cap_done_events - done_before));
    // the START held through the release is decoded in the first clock out of reset, the reset's
    // change, and completes in the next clock
    check(cap_fire_clock >= written - 1 + CAP_SETTLE + 2, $sformatf(
          "first word taken in clock %0d, the START came in the first clock after reset, %0d", cap_fire_clock,
          written - 1));
    $display("capture tap %0d pol %0d started in the first clock after reset%s: first word %0d at clock %0d",
             tap, pol, with_traffic ? " in traffic" : "", mon_cap_index(mon, 0), cap_fire_clock);
    cap_read_out();
  endtask

  // a START during a capture abandons it, a change of tap or polarization is refused and TRIG
  // waits for the next START
  task automatic run_cap_restart();
    logic [31:0] data;
    longint done_before;
    setup_manual();
    run_words(300, 20);
    done_before = cap_done_events;
    cap_start(TAP_MIMO, 0, 0);
    adc_gap_percent = 30;
    adc_on = 1'b1;
    while (cap_rows_taken < 10) @(posedge clk);
    apb_write(ADDR_CAP_CTRL, 32'((TAP_FOE << 1) | (1 << 5)), 1'b1);
    apb_expect(ADDR_CAP_CTRL, 32'hFFE, 32'(TAP_MIMO << 1));
    apb_write(ADDR_CAP_CTRL, 32'((TAP_MIMO << 1) | (TRIG_CMA_RESTART << 8)));
    apb_expect(ADDR_CAP_CTRL, 32'hFFE, 32'((TAP_MIMO << 1) | (TRIG_CMA_RESTART << 8)));
    apb_write(ADDR_CAP_ADDR, 32'h0000_0203);
    cap_read_refused();

    // a START while running that arms, then a START while armed
    cap_start(TAP_MIMO, 0, TRIG_CMA_RESTART);
    wait_clocks(30);
    cap_status(data);
    check(data[1:0] == 2'b01, $sformatf("CAP_STATUS %h while armed", data));
    cap_start(TAP_MIMO, 0, 0);
    wait_clocks(40);
    apb_write(ADDR_CAP_CTRL, 32'(1 | (TAP_LLR << 1) | (1 << 5)), 1'b1);
    cap_start(TAP_MIMO, 0, 0);
    cap_wait_done(4000);
    adc_on = 1'b0;
    wait_clocks(4);
    check(cap_done_events == done_before + 1, $sformatf(
          "%0d completion events for four starts", cap_done_events - done_before));
    cap_read_out();

    // START on a held capture clears DONE and captures again
    cap_immediate(TAP_CPR, 0, 10);
    apb_write(ADDR_CAP_ADDR, CAP_ADDRESS);
    for (int offset = 3; offset <= 4; offset++) begin
      cap_aimed_read(ADDR_CAP_STATUS, offset);
      cap_aimed_read(ADDR_IRQ_STATUS, offset);
      cap_aimed_read(ADDR_CAP_DATA, offset);
    end
  endtask

  // A tap change with START in the same write or in the next access, between the deepest and the
  // shallowest tap. The stream runs through the change, so words of the old tap are on the chain.
  task automatic cap_change_start(input int tap, input int pol, input bit next_access);
    longint done_before;
    longint written;
    done_before = cap_done_events;
    adc_gap_percent = 0;
    adc_on = 1'b1;
    wait_clocks(400);
    if (next_access) begin
      apb_write(ADDR_CAP_CTRL, 32'((tap << 1) | (pol << 5)));
      written = cycle;
    end
    cap_start(tap, pol, 0);
    if (!next_access) written = start_write_clocks[$];
    cap_wait_done(4000);
    adc_on = 1'b0;
    wait_clocks(4);
    check(cap_done_events == done_before + 1, $sformatf(
          "%0d completion events for one capture", cap_done_events - done_before));
    check(cap_fire_clock >= written + CAP_SETTLE + 2, $sformatf(
          "first word of tap %0d taken in clock %0d, the change was written in clock %0d", tap,
          cap_fire_clock, written));
    $display("capture tap %0d pol %0d after a change: first word %0d at clock %0d", tap, pol,
             mon_cap_index(mon, 0), cap_fire_clock);
    cap_read_out();
  endtask

  task automatic run_cap_settle();
    logic [31:0] data;
    longint done_before;
    setup_manual();
    run_words(400, 0);
    cap_immediate(TAP_ADC, 0, 0);
    cap_change_start(TAP_CPR, 1, 1'b0);
    cap_change_start(TAP_ADC, 0, 1'b1);
    cap_change_start(TAP_CPR, 0, 1'b1);
    cap_change_start(TAP_ADC, 1, 1'b0);

    // changes refused while armed and while running, with and without START
    done_before = cap_done_events;
    adc_gap_percent = 20;
    adc_on = 1'b1;
    cap_start(TAP_FOE, 1, TRIG_LOCK_LOST);
    wait_clocks(30);
    cap_status(data);
    check(data[1:0] == 2'b01, $sformatf("CAP_STATUS %h while armed", data));
    apb_write(ADDR_CAP_CTRL, 32'((TAP_FOE << 1) | (TRIG_LOCK_LOST << 8)), 1'b1);
    apb_write(ADDR_CAP_CTRL, 32'(1 | (TAP_CPR << 1) | (1 << 5)), 1'b1);
    apb_expect(ADDR_CAP_CTRL, 32'hFFE, 32'((TAP_FOE << 1) | (1 << 5) | (TRIG_LOCK_LOST << 8)));
    cap_status(data);
    check(data[1:0] == 2'b01, $sformatf("CAP_STATUS %h after refused changes", data));
    cap_start(TAP_FOE, 1, 0);
    while (cap_rows_taken < 10) @(posedge clk);
    apb_write(ADDR_CAP_CTRL, 32'((TAP_MIMO << 1) | (1 << 5)), 1'b1);
    apb_write(ADDR_CAP_CTRL, 32'(1 | (TAP_FOE << 1)), 1'b1);
    cap_status(data);
    check(data[1:0] == 2'b01, $sformatf("CAP_STATUS %h after refused changes", data));
    cap_wait_done(4000);
    adc_on = 1'b0;
    wait_clocks(4);
    check(cap_done_events == done_before + 1, $sformatf(
          "%0d completion events for two starts", cap_done_events - done_before));
    apb_expect(ADDR_CAP_CTRL, 32'hFFE, 32'((TAP_FOE << 1) | (1 << 5)));
    cap_read_out();
  endtask

  // a CAP_ADDR write of the value it holds still starts a new read-out
  task automatic run_cap_addr();
    setup_manual();
    run_words(300, 20);
    cap_immediate(TAP_FOE, 1, 20);
    for (int k = 0; k < 8; k++) begin
      cap_read_entry(k, k + 1);
      cap_read_entry(k, k + 1);
    end
  endtask

  // reads aimed at the clocks around completion at the CPR output, c+3 and c+4 after the 64th word in
  // clock c
  task automatic cap_aimed_read(input logic [15:0] address, input int offset);
    logic [31:0] data;
    longint last;
    longint target;
    apb_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_CAP_DONE_BIT);
    last = cap_last_clock;
    cap_start(TAP_CPR, 0, 0);
    adc_gap_percent = 0;
    adc_on = 1'b1;
    while (cap_last_clock == last) @(posedge clk);
    // The read sees the status of its first access clock and completes two clocks after the
    // aimed clock, because of its two wait states.
    target = cap_last_clock + offset;
    while (cycle < target - 2) @(posedge clk);
    if (address == ADDR_CAP_STATUS) cap_status(data);
    else if (address == ADDR_CAP_DATA) begin
      logic error;
      int   expected;
      int   model_error;
      int   view;
      // refused while busy, else held until L+1 clocks after DONE rises
      apb_transfer(1'b0, ADDR_CAP_DATA, 32'h0, 4'h0, data, error);
      expected = mon_cap_read(mon, int'(CAP_ADDRESS[5:0]), int'(CAP_ADDRESS[23:8]), model_error);
      // the refusal is decided on the BUSY of the first access clock
      view = mon_cap_view(mon, int'(cycle) - 2);
      if (view >= 0 && (view & 1) != 0) begin
        model_error = 1;
        expected = 0;
      end
      if (!model_error && 64'(mon_cap_done_clock(mon)) + 1 + LEVELS > target)
        target = 64'(mon_cap_done_clock(mon)) + 1 + LEVELS;
      check(error === 1'(model_error) && data === 32'(expected), $sformatf(
            "CAP_DATA %h PSLVERR %b %0d clocks after the 64th word, model %h PSLVERR %0d",
            data,
            error,
            offset,
            expected,
            model_error
            ));
    end else apb_read(address, data);
    adc_on = 1'b0;
    check(cycle == target + 2, $sformatf("read aimed at clock %0d came in %0d", target + 2, cycle));
    if (address == ADDR_IRQ_STATUS)
      check(data[IRQ_CAP_DONE_BIT] == (offset >= 4), $sformatf(
            "IRQ_STATUS %h %0d clocks after the 64th word", data, offset));
    cap_wait_done(100);
  endtask

  task automatic final_checks();
    // every model word of every tap went through the capture inputs
    drain();
    check(pmon_mon_clocks > 0, "the monitor checker never ran");
    if (scenario != "pmon" && scenario != "pmon_race")
      check(cap_mon_clocks > 0, "the capture checker never ran");
    for (int tap = 0; tap <= TAP_ADC; tap++) begin
      if (cap_mon_clocks == 0) break;
      if (!chain_checks_on && tap != TAP_ING && tap != TAP_ADC) continue;
      check(mon_pending(mon, tap) == 0, $sformatf(
            "tap %0d: %0d model words never reached the capture input", tap, mon_pending(mon, tap)
            ));
    end
    if (chain_checks_on)
      for (int which = 0; which <= Q_TR; which++)
        check(top_model_pending(model, which) == 0, $sformatf(
              "model queue %0d holds %0d entries after the drain",
              which,
              top_model_pending(
                  model, which
              )
              ));
    check(pmon_ctrl_pulses.size() == ctrl_write_clocks.size(), $sformatf(
          "%0d PMON_CTRL restarts for %0d writes", pmon_ctrl_pulses.size(), ctrl_write_clocks.size()
          ));
    foreach (ctrl_write_clocks[i])
      if (i < pmon_ctrl_pulses.size())
        check(pmon_ctrl_pulses[i] == ctrl_write_clocks[i], $sformatf(
              "PMON_CTRL restart in clock %0d, written in %0d",
              pmon_ctrl_pulses[i],
              ctrl_write_clocks[i]
              ));
    check(cap_starts.size() == start_write_clocks.size(), $sformatf(
          "%0d capture starts for %0d START writes", cap_starts.size(), start_write_clocks.size()));
    foreach (start_write_clocks[i])
      if (i < cap_starts.size())
        check(cap_starts[i] == start_write_clocks[i], $sformatf(
              "capture start in clock %0d, written in %0d", cap_starts[i], start_write_clocks[i]));
    $display(
        "result %s: %0d windows, %0d SNR-low changes, %0d pair reads, %0d reads on the load clock, %0d captures",
        name, pmon_windows, pmon_flag_changes, pair_reads, race_hits, cap_starts.size());
  endtask

  initial begin
    if (!$value$plusargs("NAME=%s", name)) name = "mon";
    bench = name;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "pmon";
    if (!$value$plusargs("CASE=%s", case_base)) case_base = {"build/cases/mon/", name};
    if (adc_open(case_base) != 0) $fatal(1, "tb_mon: cannot read the case %s", case_base);
    if (adc_cfg_int("lanes", 0) != LANES)
      $fatal(
          1,
          "tb_mon: case %s is for LANES = %0d, built with %0d",
          case_base,
          adc_cfg_int(
              "lanes", 0
          ),
          LANES
      );
    watchdog_limit = 64'(adc_cfg_int("words", 0)) * 4 + 2000000;
    model = top_model_new(LANES);
    mon = mon_new(LANES, model);
    pair_reads = 0;
    race_hits = 0;
    host_scan_est = 0;
    chain_checks_on = 1'b1;
    pmon_from_design = 1'b0;
    // the sequencer and scan monitors follow the design from reset
    tb_acq_pkg::compare_on = scenario == "snr_low";
    model_on = 1'b1;
    scoreboard_on = 1'b1;
    reset_block(6);
    reset_models();
    wait_clocks(3);

    case (scenario)
      "pmon": run_pmon();
      "pmon_race": run_pmon_race();
      "snr_low": run_snr_low();
      "cap_taps": run_cap_taps();
      "cap_trigger": run_cap_trigger();
      "cap_reset": run_cap_reset();
      "cap_restart": run_cap_restart();
      "cap_addr": run_cap_addr();
      "cap_settle": run_cap_settle();
      default: $fatal(1, "tb_mon: no scenario %s", scenario);
    endcase
    final_checks();
    finish_run(name);
  end

endmodule
