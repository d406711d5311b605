module tb_seqtop;

  import ldb_tb_pkg::*;
  import tb_top_pkg::*;

  parameter int LANES = 16;

  // coefficient generation in clocks, cdc_start to cdc_done
  localparam int GEN_CLOCKS = LANES == 16 ? 17 : LANES == 256 ? 53 : 0;

  localparam int S_IDLE = 0;
  localparam int S_SIGNAL = 1;
  localparam int S_SCAN = 2;
  localparam int S_TIMING = 3;
  localparam int S_CMA = 4;
  localparam int S_FREQ = 5;
  localparam int S_RADIUS = 6;
  localparam int S_DD = 7;
  localparam int S_LOCKED = 8;

  localparam logic [15:0] ADDR_SEC0_DISP = ADDR_SEC_BASE + 16'(SEC_OFS_DISP);
  localparam logic [15:0] ADDR_SEC5_SMOOTH = ADDR_SEC_BASE + 5 * SEC_STRIDE + 16'(SEC_OFS_SMOOTH);

  localparam logic [31:0] IRQ_ALL = (32'(1) << IRQ_BITS) - 1;
  localparam int BULK_MAX = 7500 * LANES / 256;
  // register phase of the first step of a section plan in the case
  localparam int PLAN_PHASE = 3;
  localparam int RST_CPR_SLIP = 32'h1C00;
  localparam int RST_PMON_SNR_MIN = 1024;
  localparam int RST_SEQ_TO[7] = '{512, 9000, 6000, 10000, 2000, 5000, 5000};

  // clocks for the chain to empty once the input stops, within STALL_CLOCKS
  localparam int DRAIN_CLOCKS = 600;
  // a beat may still leave the output FIFO this long after LLR enable falls, with the sink always
  // ready and with TREADY high in one clock of three
  localparam int FIFO_CLOCKS = 8;
  localparam int FIFO_CLOCKS_RANDOM = 20;

  `include "ldb_tb_top.svh"

  string name;
  string case_base;
  string scenario;
  int format;
  int record_words;
  // input gaps and sink pattern of the case
  int gap;
  bit ready_random;
  longint clipped_samples;
  longint first_word_cycle;
  longint acq_beats;
  longint lock_cycle[$];
  longint lock_beat[$];
  int lock_words[$];
  int lock_user[$];
  // clock in which irq rose for a lost lock, -1 while the llrs may run
  longint lost_cycle;
  bit irq_before;
  // with BULK_SAT enabled instead of LOCK_LOST, a rise of irq is kept here
  bit irq_bulk_sat;
  longint bulk_irq_cycle;
  // visits of LOCKED that gave no llrs
  int locked_without_llrs;
  // the first word of a record burst that ends the clean llrs of a lock
  int clean_until[int];

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
    if (first_word_cycle < 0) first_word_cycle = cycle + 1;
    if (!rst_n) return;
    clipped_samples += 64'(count_clipped(LANES, xi, xq, yi, yq));
    void'(top_model_step(model, xi, xq, yi, yq));
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
    top_model_write(model, int'(address), int'(data));
  endfunction

  // every beat goes to the model, and a beat marked first starts a lock
  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
    top_model_record_beat(model, BEAT_BUS_MAX'(data));
    tb_auto_pkg::top_model_defer_beat(model, BEAT_BUS_MAX'(data), int'(user));
    if (user[2]) begin
      lock_cycle.push_back(cycle + 1);
      lock_beat.push_back(acq_beats);
      lock_words.push_back(int'(adc_words_sent));
      lock_user.push_back(int'(user));
      lost_cycle = -1;
    end else if (lock_cycle.size() == 0) begin
      fail($sformatf("beat %0d before the first lock", acq_beats));
    end else if (lost_cycle >= 0 && cycle > lost_cycle + (ready_random ? FIFO_CLOCKS_RANDOM : FIFO_CLOCKS)) begin
      fail($sformatf(
           "beat %0d in clock %0d, %0d clocks after the lock was lost",
           acq_beats,
           cycle,
           cycle - lost_cycle
           ));
    end
    acq_beats++;
  endfunction

  // only LOCK_LOST or only BULK_SAT is enabled, so a rise of irq tells which
  always @(posedge clk) begin
    if (rst_n && irq === 1'b1 && !irq_before) begin
      if (irq_bulk_sat) bulk_irq_cycle = cycle;
      else lost_cycle = cycle;
    end
    irq_before = rst_n && irq === 1'b1;
  end

  // model commits: under traffic the token waits for PLACE, which starts in clock 2 without a bank
  // and in the clock after cdc_done with one
  task automatic model_commit();
    top_model_commit(model);
    fork
      begin
        repeat (2) @(posedge clk);
        tb_auto_pkg::top_model_place(model, 0);
        // the generator sees cdc_start a clock late, and its done reaches the register block a
        // clock late
        repeat (GEN_CLOCKS + 3) @(posedge clk);
        tb_auto_pkg::top_model_place(model, 1);
      end
    join_none
  endtask

  task automatic commit();
    logic [31:0] unused;
    logic error;
    apb_transfer(1'b1, ADDR_COMMIT, 32'h1, 4'hF, unused, error);
    check(!error, "COMMIT refused");
    if (!error) model_commit();
  endtask

  task automatic wait_generator();
    logic [31:0] status;
    wait_clocks(4);
    do apb_read(ADDR_STATUS, status); while (status[STATUS_CD_GEN_BUSY_BIT]);
  endtask

  task automatic drain();
    adc_on = 1'b0;
    wait_clocks(DRAIN_CLOCKS);
  endtask

  function automatic int seq_state(input logic [31:0] status);
    return int'(status[STATUS_SEQ_STATE_LSB+:4]);
  endfunction

  function automatic int bulk_range(input int value);
    return value > BULK_MAX ? BULK_MAX : value < -BULK_MAX ? -BULK_MAX : value;
  endfunction

  // counters change a clock after the pulse, so a read waits for a quiet spell
  task automatic expect_reacq(input string where);
    logic [31:0] count;
    while (cycle - tb_acq_pkg::seq_model_reacq_cycle < 4) @(posedge clk);
    apb_read(ADDR_CNT_REACQ, count);
    check(int'(count) == tb_acq_pkg::seq_model_reacq, $sformatf(
          "%s: CNT_REACQ %0d, the model counted %0d", where, count, tb_acq_pkg::seq_model_reacq));
  endtask

  // reset, the case's settings committed in the stall before the first word, then AUTO
  task automatic acq_setup(input bit auto_mode);
    logic [31:0] status;
    tb_acq_pkg::compare_on = 1'b1;
    model = top_model_new(LANES);
    tb_auto_pkg::top_model_defer(model);
    tb_auto_pkg::auto_model_on = 1'b1;
    chain_checks_on = 1'b0;
    boundary_checks_on = 1'b1;
    scoreboard_on = 1'b1;
    reset_block(6);
    wait_clocks(3);
    acq_configure(auto_mode);
  endtask

  task automatic acq_configure(input bit auto_mode);
    logic [31:0] status;
    apb_expect(ADDR_ID, 32'hFFFF_FFFF, RST_ID);
    apb_expect(ADDR_STATUS, 32'hF10, 32'h0);
    load_registers({case_base, ".regs"}, 1);
    commit();
    do apb_read(ADDR_STATUS, status); while (status[STATUS_COMMIT_BUSY_BIT]);
    top_model_commit_now(model);
    apb_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_LOCK_LOST_BIT);
    if (auto_mode) begin
      apb_write(ADDR_CTRL, 32'h1);
      // the sequencer samples CTRL.AUTO, so a read right behind the write still finds IDLE
      wait_clocks(1);
      apb_expect(ADDR_STATUS, 32'hF10, 32'(S_SIGNAL) << STATUS_SEQ_STATE_LSB);
    end
    apb_expect(ADDR_CTRL_EFF, 32'h7E, 32'h0);
  endtask

  // traffic until lock number index shows
  task automatic until_lock(input int index);
    adc_gap_percent = gap;
    ready_mode = ready_random ? READY_RANDOM : READY_ALWAYS;
    adc_on = 1'b1;
    while (lock_cycle.size() <= index && int'(adc_words_sent) < record_words) @(negedge clk);
  endtask

  task automatic until_state(input int state);
    logic [31:0] status;
    adc_gap_percent = gap;
    adc_on = 1'b1;
    do apb_read(ADDR_STATUS, status);
    while (seq_state(status) != state && int'(adc_words_sent) < record_words);
    check(seq_state(status) == state, $sformatf(
          "state %0d not reached within %0d words", state, adc_words_sent));
  endtask

  task automatic until_words(input int count);
    longint target;
    target = adc_words_sent + count;
    adc_gap_percent = gap;
    adc_on = 1'b1;
    while (adc_words_sent < target && int'(adc_words_sent) < record_words) @(negedge clk);
  endtask

  // the model steps a word only once every unit holds its settings, so it meets an event later than the design
  task automatic wait_model_count(input int which, input int count, input int clocks);
    longint start;
    start = cycle;
    adc_gap_percent = gap;
    adc_on = 1'b1;
    while (top_model_count(model, which) != count && cycle < start + clocks) @(negedge clk);
    $display("%s: model count %0d is %0d after %0d clocks", name, which, top_model_count(model, which),
             cycle - start);
  endtask

  task automatic check_lock(input int index);
    logic [31:0] status;
    logic [31:0] irq_status;
    if (lock_cycle.size() <= index) begin
      fail($sformatf("lock %0d not reached within %0d words", index, adc_words_sent));
      return;
    end
    $display("%s: lock %0d at clock %0d, word %0d, TUSER %0d", name, index,
             lock_cycle[index] - first_word_cycle, lock_words[index], lock_user[index]);
    check(lock_user[index][1:0] == 2'(format), $sformatf(
          "first beat of lock %0d has TUSER %0d for format %0d", index, lock_user[index], format));
    apb_read(ADDR_STATUS, status);
    check(status[STATUS_LOCKED_BIT] && seq_state(status) == S_LOCKED, $sformatf(
          "STATUS %h at the first beat of lock %0d", status, index));
    apb_read(ADDR_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_LOCKED_BIT], $sformatf("IRQ_STATUS %h after lock %0d", irq_status, index));
    check(tb_acq_pkg::seq_model_locked == locked_without_llrs + index + 1, $sformatf(
          "the model reached LOCKED %0d times by lock %0d", tb_acq_pkg::seq_model_locked, index));
    expect_reacq($sformatf("lock %0d", index));
  endtask

  // the outcome of a loss of lock, seen at irq
  task automatic check_loss(input int index, input string cause, input int reacq_before,
                            output bit commit_busy);
    logic [31:0] status;
    logic [31:0] data;
    longint deadline;
    deadline = cycle + 20000;
    while (lost_cycle < 0 && cycle < deadline) @(posedge clk);
    check(lost_cycle >= 0, $sformatf("%s: irq did not rise within 20,000 clocks", cause));
    apb_read(ADDR_STATUS, status);
    commit_busy = status[STATUS_COMMIT_BUSY_BIT];
    $display("%s: lock %0d lost by %s at clock %0d, word %0d, STATUS %h", name, index, cause,
             lost_cycle - first_word_cycle, adc_words_sent, status);
    check(!status[STATUS_LOCKED_BIT] && seq_state(status) == S_SIGNAL, $sformatf(
          "%s: STATUS %h after the loss", cause, status));
    apb_expect(ADDR_CTRL_EFF, 32'h2, 32'h0);
    apb_read(ADDR_IRQ_STATUS, data);
    check(data[IRQ_LOCK_LOST_BIT], $sformatf("%s: IRQ_STATUS %h after the loss", cause, data));
    if (cause == "los") check(data[IRQ_LOS_BIT], $sformatf("LOS not flagged, IRQ_STATUS %h", data));
    else check(!data[IRQ_LOS_BIT], $sformatf("%s: LOS flagged, IRQ_STATUS %h", cause, data));
    check(tb_acq_pkg::seq_model_lost == index + 1, $sformatf(
          "%s: the model lost the lock %0d times", cause, tb_acq_pkg::seq_model_lost));
    check(tb_acq_pkg::seq_model_reacq_from[$] == S_LOCKED, $sformatf(
          "%s: the last reacquisition left state %0d", cause, tb_acq_pkg::seq_model_reacq_from[$]));
    expect_reacq(cause);
    check(tb_acq_pkg::seq_model_reacq == reacq_before + 1, $sformatf(
          "%s: %0d reacquisitions counted for one loss",
          cause,
          tb_acq_pkg::seq_model_reacq - reacq_before
          ));
    apb_write(ADDR_IRQ_STATUS, IRQ_ALL);
    apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_LOCK_LOST_BIT, 32'h0);
    check(irq === 1'b0, "irq high after IRQ_STATUS was cleared");
  endtask

  // bit errors of the llrs of one lock, up to the next lock or the last beat
  task automatic check_bits(input int index);
    int errors;
    int bits;
    int llr_words;
    int per_word;
    int guess;
    longint beats;
    real ber_max;
    beats = (index + 1 < lock_beat.size() ? lock_beat[index+1] : acq_beats) - lock_beat[index];
    per_word = LANES * adc_cfg_int("bits_per_symbol", 2);
    llr_words = int'(beats * 6 * LANES / per_word);
    if (clean_until.exists(index) && llr_words > clean_until[index] - lock_words[index])
      llr_words = clean_until[index] - lock_words[index];
    if (llr_words < 300) begin
      $display("%s: lock %0d has %0d llr words, too few to count errors", name, index, llr_words);
      return;
    end
    // the first llr word left the ingress about one chain latency before its beat
    guess = (lock_words[index] - 203) * LANES / 2;
    if (top_model_llr_ber(
            model, int'(lock_beat[index]), 8, llr_words, guess, 2048, errors, bits
        ) != 0)
      fail($sformatf("bit count of lock %0d failed", index));
    ber_max = real'(adc_cfg_int("ber_max_ppm", 1000)) * 1.0e-6;
    check(bits >= 1000 && real'(errors) <= ber_max * real'(bits), $sformatf(
          "lock %0d: %0d bit errors in %0d", index, errors, bits));
    $display("result %s lock %0d: %0d errors in %0d bits", name, index, errors, bits);
  endtask

  // a record burst, a flood of slips, a timing error limit of zero or an SNR limit at its top
  task automatic run_loss();
    string cause;
    int locks;
    int hold;
    int burst;
    int reacq_before;
    bit commit_busy;
    logic [31:0] data;
    if (!$value$plusargs("CAUSE=%s", cause)) $fatal(1, "%s: no +CAUSE", name);
    locks = adc_cfg_int("locks", 2);
    hold  = adc_cfg_int("hold_words", 1000);
    burst = 0;
    acq_setup(1'b1);
    until_lock(0);
    check_lock(0);
    for (int k = 1; k < locks; k++) begin
      reacq_before = tb_acq_pkg::seq_model_reacq;
      case (cause)
        "clip", "los": begin
          int start;
          start = adc_cfg_int($sformatf("burst%0d_start", burst), -1);
          check(start > int'(adc_words_sent), $sformatf(
                "burst %0d at word %0d starts before lock %0d", burst, start, k - 1));
          clean_until[k-1] = start;
          burst++;
        end
        "slip": begin
          // CPR_SLIP is written with the chain empty, so that the model counts the slips of the
          // same words, and the host commit follows the first slips so that the loss finds it
          // in flight
          until_words(hold);
          drain();
          apb_write(ADDR_SEQ_SLIP_MAX, 32'd64);
          apb_write(ADDR_CPR_SLIP, 32'h0);
          apb_write(ADDR_IRQ_STATUS, IRQ_ALL);
          if (adc_cfg_int("add_section", 0) != 0) load_registers({case_base, ".regs"}, 2);
          adc_on = 1'b1;
          if (adc_cfg_int("add_section", 0) != 0) begin
            do apb_read(ADDR_IRQ_STATUS, data); while (!data[IRQ_SLIP_BIT] && lost_cycle < 0);
            commit();
          end
        end
        "tr_err": begin
          until_words(hold);
          apb_write(ADDR_SEQ_TR_ERR_MAX, 32'h0);
        end
        "snr": begin
          until_words(hold);
          apb_write(ADDR_PMON_SNR_MIN, 32'hFFFF);
        end
        default: $fatal(1, "%s: no cause %s", name, cause);
      endcase
      adc_on = 1'b1;
      check_loss(k - 1, cause, reacq_before, commit_busy);
      if (cause == "slip") begin
        logic [31:0] slips_x;
        logic [31:0] slips_y;
        apb_read(ADDR_CNT_SLIP_X, slips_x);
        apb_read(ADDR_CNT_SLIP_Y, slips_y);
        check(slips_x + slips_y > 64, $sformatf("%0d slips counted at the loss", slips_x + slips_y
              ));
      end

      // the cause is removed while the sequencer reacquires
      case (cause)
        "slip": begin
          if (adc_cfg_int("add_section", 0) != 0) begin
            check(commit_busy, "the host commit completed before the lock was lost");
            do
            apb_read(ADDR_STATUS, data);
            while (data[STATUS_COMMIT_BUSY_BIT] && int'(adc_words_sent) < record_words);
            $display("%s: host commit done at word %0d in state %0d", name, adc_words_sent,
                     seq_state(data));
            apb_expect(ADDR_CD_SECSUM, 32'hFFFF, 32'(adc_cfg_int("new_secsum", 0)));
          end
          drain();
          apb_write(ADDR_CPR_SLIP, 32'(RST_CPR_SLIP));
          apb_write(ADDR_SEQ_SLIP_MAX, 32'd16);
        end
        "tr_err": apb_write(ADDR_SEQ_TR_ERR_MAX, 32'(adc_cfg_int("tr_err_max", 32'h2000)));
        "snr": apb_write(ADDR_PMON_SNR_MIN, 32'(RST_PMON_SNR_MIN));
        default: ;
      endcase
      if (cause == "clip") begin
        logic [31:0] clip_count;
        longint total;
        total = 0;
        for (int lane = 0; lane < 4; lane++) begin
          apb_read(ADDR_CNT_CLIP_XI + 16'(4 * lane), clip_count);
          total += longint'(clip_count);
        end
        check(total >= 16 * (adc_cfg_int("clip_freeze", 4) + 1), $sformatf(
              "%0d clipped samples counted for the burst", total));
      end
      until_lock(k);
      check_lock(k);
    end
    check_final();
  endtask

  // each state with a time-out held to a few words in turn, then a lock with the reset values
  task automatic run_timeouts();
    int short_words[7] = '{50, 200, 40, 300, 50, 100, 100};
    acq_setup(1'b1);
    for (int state = S_SIGNAL; state <= S_DD; state++) begin
      int reacq_before;
      logic [15:0] address;
      logic [31:0] irq_status;
      if (state == S_RADIUS && format == 0) continue;
      address = ADDR_SEQ_TO_SIGNAL + 16'(4 * (state - S_SIGNAL));
      reacq_before = tb_acq_pkg::seq_model_reacq;
      apb_write(address, 32'(short_words[state-S_SIGNAL]));
      adc_gap_percent = gap;
      adc_on = 1'b1;
      while (tb_acq_pkg::seq_model_reacq == reacq_before && int'(adc_words_sent) < record_words)
      @(negedge clk);
      apb_write(address, 32'(RST_SEQ_TO[state-S_SIGNAL]));
      check(tb_acq_pkg::seq_model_reacq > reacq_before, $sformatf("no time-out in state %0d", state
            ));
      check(tb_acq_pkg::seq_model_reacq_from[$] == state, $sformatf(
            "time-out %0d left state %0d, expected %0d",
            tb_acq_pkg::seq_model_reacq,
            tb_acq_pkg::seq_model_reacq_from[$],
            state
            ));
      $display("%s: state %0d timed out at word %0d", name, state, adc_words_sent);
      expect_reacq($sformatf("time-out of state %0d", state));
      apb_expect(ADDR_STATUS, 32'h0F10, 32'(S_SIGNAL) << STATUS_SEQ_STATE_LSB);
      apb_read(ADDR_IRQ_STATUS, irq_status);
      check(!irq_status[IRQ_LOCK_LOST_BIT] && irq === 1'b0, $sformatf(
            "time-out of state %0d: IRQ_STATUS %h, irq %b", state, irq_status, irq));
    end
    check(tb_acq_pkg::seq_model_lost == 0, "a time-out raised LOCK_LOST in the model");
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // a commit in the stall that ends the traffic, in every state of automatic mode, then in manual mode
  task automatic stall_commit(input string where, input logic [15:0] address,
                              input logic [31:0] value, input int expected_state);
    logic [31:0] status;
    logic [31:0] active;
    logic [31:0] secsum;
    longint accepted;
    int state_at_commit;
    adc_on = 1'b0;
    wait_clocks(2);
    apb_write(address, value);
    commit();
    accepted = cycle;
    apb_read(ADDR_STATUS, status);
    state_at_commit = seq_state(status);
    do
      apb_read(ADDR_STATUS, status);
    while (status[STATUS_COMMIT_BUSY_BIT] && cycle < accepted + 4000);
    top_model_commit_now(model);
    $display("%s: stalled commit %s in state %0d ended within %0d clocks", name, where,
             state_at_commit, cycle - accepted);
    check(!status[STATUS_COMMIT_BUSY_BIT] && status[STATUS_STALL_BIT], $sformatf(
          "%s: STATUS %h %0d clocks after a stalled commit", where, status, cycle - accepted));
    check(seq_state(status) == expected_state, $sformatf(
          "%s: state %0d after the stall, expected %0d", where, seq_state(status), expected_state));
    apb_read(ADDR_CD_ACTIVE, active);
    apb_read(ADDR_CD_SECSUM, secsum);
    if (expected_state != S_IDLE)
      check(int'($signed(active[15:0])) == bulk_range(
            tb_acq_pkg::seq_model_est - int'($signed(secsum[15:0]))), $sformatf(
            "%s: CD_ACTIVE %0d with CD_SECSUM %0d, the sequencer estimate is %0d",
            where,
            $signed(
                active[15:0]
            ),
            $signed(
                secsum[15:0]
            ),
            tb_acq_pkg::seq_model_est
            ));
  endtask

  task automatic run_stall();
    int states[8] = '{S_SIGNAL, S_SCAN, S_TIMING, S_CMA, S_FREQ, S_RADIUS, S_DD, S_LOCKED};
    int section_disp;
    logic [31:0] data;
    section_disp = adc_cfg_int("section_disp", 50);
    acq_setup(1'b1);
    foreach (states[k]) begin
      int reacq_before;
      if (states[k] == S_RADIUS && format == 0) continue;
      reacq_before = tb_acq_pkg::seq_model_reacq;
      if (states[k] == S_LOCKED) begin
        until_lock(0);
        check_lock(0);
        until_words(300);
      end else begin
        until_state(states[k]);
      end
      // odd steps change the section sum, which needs a new bulk bank
      if (k % 2 == 1) begin
        section_disp = section_disp == 50 ? 40 : 50;
        stall_commit($sformatf("of SEC_DISP %0d", section_disp), ADDR_SEC0_DISP, 32'(section_disp),
                     S_SIGNAL);
      end else begin
        stall_commit("of SEC_SMOOTH", ADDR_SEC5_SMOOTH, 32'(16 * k + 1), S_SIGNAL);
      end
      expect_reacq($sformatf("stall in state %0d", states[k]));
      check(tb_acq_pkg::seq_model_reacq == reacq_before + (states[k] == S_LOCKED), $sformatf(
            "stall in state %0d: %0d reacquisitions counted",
            states[k],
            tb_acq_pkg::seq_model_reacq - reacq_before
            ));
    end
    check_loss(0, "stall", tb_acq_pkg::seq_model_reacq - 1, data[0]);

    // manual mode
    apb_write(ADDR_CTRL, 32'h0);
    wait_clocks(1);
    apb_expect(ADDR_STATUS, 32'h0F10, 32'(S_IDLE) << STATUS_SEQ_STATE_LSB);
    until_words(600);
    stall_commit("of SEC_SMOOTH in manual mode", ADDR_SEC5_SMOOTH, 32'h3, S_IDLE);
    until_words(600);
    stall_commit("of CD_DISP in manual mode", ADDR_CD_DISP, 32'h0000_FF00, S_IDLE);
    apb_expect(ADDR_CD_ACTIVE, 32'hFFFF, 32'h0000_FF00);
    expect_reacq("manual mode");

    apb_write(ADDR_CTRL, 32'h1);
    until_lock(1);
    check_lock(1);
    check_final();
  endtask

  // a format commit late in DD, so that LOCKED comes while its token travels, then a second one
  // back to the format of the record from CMA
  task automatic run_format();
    logic [31:0] status;
    logic [31:0] ctrl_eff;
    logic [31:0] irq_status;
    int other;
    int entry;
    int reacq_before;
    int locked_seen;
    other = format == 0 ? 1 : 0;
    acq_setup(1'b1);
    until_state(S_DD);
    entry = int'(adc_words_sent);
    until_words(adc_cfg_int("format_after", 1950));
    adc_on = 1'b1;
    apb_read(ADDR_STATUS, status);
    check(seq_state(status) == S_DD, $sformatf(
          "state %0d when the format commit starts", seq_state(status)));
    reacq_before = tb_acq_pkg::seq_model_reacq;
    apb_write(ADDR_FORMAT, 32'(other));
    commit();
    $display("%s: format commit %0d words after DD began", name, int'(adc_words_sent) - entry);
    locked_seen = 0;
    do begin
      // CTRL_EFF first: a commit still busy at the later STATUS read was busy at this one
      apb_read(ADDR_CTRL_EFF, ctrl_eff);
      apb_read(ADDR_STATUS, status);
      if (status[STATUS_COMMIT_BUSY_BIT] && status[STATUS_LOCKED_BIT]) begin
        locked_seen++;
        check(!ctrl_eff[CTRL_LLR_EN_BIT], $sformatf(
              "CTRL_EFF %h in LOCKED with the format commit in flight", ctrl_eff));
      end
    end while (status[STATUS_COMMIT_BUSY_BIT] && int'(adc_words_sent) < record_words);
    $display("%s: format commit done at word %0d, %0d reads in LOCKED with it in flight", name,
             adc_words_sent, locked_seen);
    check(locked_seen > 0, "LOCKED did not come while the format commit was in flight");
    locked_without_llrs = tb_acq_pkg::seq_model_locked;
    // the sequencer leaves LOCKED on the end of the commit, so the state is read in a later access
    apb_read(ADDR_STATUS, status);
    check(seq_state(status) == S_CMA, $sformatf(
          "state %0d after the format commit", seq_state(status)));
    check(lock_cycle.size() == 0, "llrs left while the format commit was in flight");
    check(tb_acq_pkg::seq_model_reacq == reacq_before, "the format change counted a reacquisition");
    apb_read(ADDR_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_LOCKED_BIT] && !irq_status[IRQ_LOCK_LOST_BIT], $sformatf(
          "IRQ_STATUS %h after the format change in LOCKED", irq_status));

    until_words(100);
    apb_write(ADDR_FORMAT, 32'(format));
    commit();
    do
      apb_read(ADDR_STATUS, status);
    while (status[STATUS_COMMIT_BUSY_BIT] && int'(adc_words_sent) < record_words);
    check(seq_state(status) == S_CMA, $sformatf(
          "state %0d after the second format commit", seq_state(status)));
    check(tb_acq_pkg::seq_model_reacq == reacq_before,
          "the second format change counted a reacquisition");
    until_lock(0);
    check_lock(0);

    // a format change is refused while the llrs run
    apb_write(ADDR_FORMAT, 32'(other));
    apb_write(ADDR_COMMIT, 32'h1, 1'b1);
    apb_write(ADDR_FORMAT, 32'(format));
    check_final();
  endtask

  // limits lowered late: a CMA time-out below the words already counted, which times out in the
  // second clock after its access phase, since the sequencer samples it, and a timing error limit of
  // zero written in DD, whose run starts only with LOCKED
  task automatic run_late_limits();
    logic [31:0] status;
    logic [31:0] irq_status;
    int reacq_before;
    bit commit_busy;
    acq_setup(1'b1);
    until_state(S_CMA);
    until_words(500);
    reacq_before = tb_acq_pkg::seq_model_reacq;
    apb_write(ADDR_SEQ_TO_CMA, 32'd300);
    wait_clocks(5);
    check(tb_acq_pkg::seq_model_reacq == reacq_before + 1 &&
          tb_acq_pkg::seq_model_reacq_from[$] == S_CMA &&
          tb_acq_pkg::seq_model_reacq_cycle == tb_eff_pkg::apb_write_clock + 3, $sformatf(
          "SEQ_TO_CMA below the count written in clock %0d: %0d time-outs, the last in clock %0d",
          tb_eff_pkg::apb_write_clock, tb_acq_pkg::seq_model_reacq - reacq_before,
          tb_acq_pkg::seq_model_reacq_cycle));
    apb_write(ADDR_SEQ_TO_CMA, 32'(RST_SEQ_TO[S_CMA-S_SIGNAL]));
    expect_reacq("CMA time-out below the count");
    reacq_before = tb_acq_pkg::seq_model_reacq;

    until_state(S_DD);
    until_words(1000);
    apb_write(ADDR_SEQ_TR_ERR_MAX, 32'h0);
    until_lock(0);
    check_lock(0);
    check_loss(0, "tr_err", reacq_before, commit_busy);
    check(lost_cycle - lock_cycle[0] >= 16, $sformatf(
          "LOCKED lost %0d clocks after its first beat, before a run of 16 block samples",
          lost_cycle - lock_cycle[0]));
    apb_write(ADDR_SEQ_TR_ERR_MAX, 32'(adc_cfg_int("tr_err_max", 32'h2000)));
    until_lock(1);
    check_lock(1);
    check_final();
  endtask

  // the input stops at scan_done, so the sequencer bank update is still pending when the stall comes
  task automatic run_bank_stall();
    logic [31:0] status;
    logic [31:0] active;
    logic [31:0] secsum;
    longint stopped;
    int done_before;
    bit busy_at_stop;
    acq_setup(1'b1);
    done_before = tb_acq_pkg::scan_model_done;
    until_state(S_SCAN);
    while (tb_acq_pkg::scan_model_done == done_before && int'(adc_words_sent) < record_words) @(negedge clk);
    adc_on = 1'b0;
    stopped = cycle;
    wait_clocks(40);
    apb_read(ADDR_STATUS, status);
    busy_at_stop = status[STATUS_COMMIT_BUSY_BIT];
    check(busy_at_stop && !status[STATUS_CD_GEN_BUSY_BIT] && seq_state(status) == S_SCAN, $sformatf(
          "STATUS %h 40 clocks after the input stopped at scan_done", status));
    do apb_read(ADDR_STATUS, status);
    while (status[STATUS_COMMIT_BUSY_BIT] && cycle < stopped + 4000);
    $display("%s: bank update ended %0d clocks after the input stopped, STATUS %h", name, cycle - stopped,
             status);
    check(!status[STATUS_COMMIT_BUSY_BIT] && status[STATUS_STALL_BIT] && seq_state(status) == S_SIGNAL,
          $sformatf("STATUS %h after the stall", status));
    apb_read(ADDR_CD_ACTIVE, active);
    apb_read(ADDR_CD_SECSUM, secsum);
    check(int'($signed(active[15:0])) == bulk_range(tb_acq_pkg::seq_model_est - int'($signed(secsum[15:0]))),
          $sformatf("CD_ACTIVE %0d after the stalled bank update, the sequencer estimate is %0d",
                    $signed(active[15:0]), tb_acq_pkg::seq_model_est));
    check(tb_acq_pkg::seq_model_reacq == 0, "the stall in CD_SCAN counted a reacquisition");
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // singularity restarts forced in CMA by the top threshold, written with the chain empty so that
  // the model restarts on the same words; each restart begins the CMA dwell again
  task automatic run_cma_restart();
    logic [31:0] count;
    logic [31:0] irq_status;
    longint limit;
    acq_setup(1'b1);
    until_state(S_CMA);
    until_words(1000);
    drain();
    apb_write(ADDR_MIMO_SING, 32'hFFFF);
    adc_gap_percent = gap;
    adc_on = 1'b1;
    limit = adc_words_sent + 3000;
    do begin
      wait_clocks(50);
      apb_read(ADDR_CNT_CMA_RESTART, count);
    end while (count < 3 && adc_words_sent < limit);
    drain();
    apb_write(ADDR_MIMO_SING, 32'd4096);
    apb_read(ADDR_CNT_CMA_RESTART, count);
    $display("%s: %0d restarts at word %0d", name, count, adc_words_sent);
    check(count >= 3, $sformatf("%0d singularity restarts with the top threshold", count));
    apb_expect(ADDR_STATUS, 32'h0F00, 32'(S_CMA) << STATUS_SEQ_STATE_LSB);
    apb_read(ADDR_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_CMA_RESTART_BIT], $sformatf("IRQ_STATUS %h after the restarts", irq_status));
    until_lock(0);
    check_lock(0);
    check_final();
    apb_read(ADDR_CNT_CMA_RESTART, count);
    check(int'(count) == top_model_count(model, 0), $sformatf(
          "CNT_CMA_RESTART %0d, the model restarted %0d times", count, top_model_count(model, 0)));
  endtask

  // the DD dwell begins again after an SNR-low window and after a burst of slips
  task automatic run_dd_restart();
    logic [31:0] status;
    acq_setup(1'b1);
    until_state(S_DD);
    until_words(1000);
    apb_write(ADDR_PMON_SNR_MIN, 32'hFFFF);
    until_words(700);
    apb_write(ADDR_PMON_SNR_MIN, 32'(RST_PMON_SNR_MIN));
    until_words(1000);
    drain();
    apb_write(ADDR_CPR_SLIP, 32'h0);
    until_words(20);
    drain();
    apb_write(ADDR_CPR_SLIP, 32'(RST_CPR_SLIP));
    apb_read(ADDR_STATUS, status);
    check(seq_state(status) == S_DD, $sformatf("state %0d after the slips in DD", seq_state(status)));
    check(tb_acq_pkg::seq_model_reacq == 0, "a reacquisition in DD");
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // CTRL.AUTO cleared in CD_SCAN and in LOCKED: IDLE without a count or an event, then a new acquisition
  task automatic run_auto_off();
    logic [31:0] irq_status;
    acq_setup(1'b1);
    until_state(S_SCAN);
    until_words(300);
    apb_write(ADDR_CTRL, 32'h0);
    wait_clocks(1);
    apb_expect(ADDR_STATUS, 32'h0F10, 32'(S_IDLE) << STATUS_SEQ_STATE_LSB);
    until_words(300);
    apb_write(ADDR_CTRL, 32'h1);
    until_lock(0);
    check_lock(0);
    until_words(500);
    apb_write(ADDR_CTRL, 32'h0);
    lost_cycle = cycle;
    wait_clocks(1);
    apb_expect(ADDR_STATUS, 32'h0F10, 32'(S_IDLE) << STATUS_SEQ_STATE_LSB);
    apb_expect(ADDR_CTRL_EFF, 32'h7E, 32'h0);
    until_words(300);
    apb_read(ADDR_IRQ_STATUS, irq_status);
    check(!irq_status[IRQ_LOCK_LOST_BIT] && irq === 1'b0, $sformatf(
          "IRQ_STATUS %h, irq %b after AUTO was cleared in LOCKED", irq_status, irq));
    check(tb_acq_pkg::seq_model_reacq == 0 && tb_acq_pkg::seq_model_lost == 0,
          "clearing AUTO counted a reacquisition or a loss");
    expect_reacq("AUTO cleared");
    apb_write(ADDR_CTRL, 32'h1);
    until_lock(1);
    check_lock(1);
    check_final();
  endtask

  // a host commit with a new bank just before scan_done, so that the new estimate restarts the
  // generator; the input stops at the last fine block, so the token waits for the restarted bank
  task automatic run_gen_restart();
    logic [31:0] status;
    longint due;
    longint committed;
    longint gen_end;
    acq_setup(1'b1);
    until_state(S_SCAN);
    until_words(300);
    load_registers({case_base, ".regs"}, 2);
    tb_acq_pkg::scan_model_due = -1;
    while (tb_acq_pkg::scan_model_due < 0 && int'(adc_words_sent) < record_words) @(negedge clk);
    adc_on = 1'b0;
    due = tb_acq_pkg::scan_model_due;
    while (cycle < due - 10) @(posedge clk);
    commit();
    committed = cycle;
    wait_clocks(4);
    do apb_read(ADDR_STATUS, status); while (status[STATUS_CD_GEN_BUSY_BIT] && cycle < committed + 400);
    gen_end = cycle;
    $display("%s: commit %0d clocks before scan_done, generator busy until %0d clocks after it", name,
             due - committed, gen_end - due);
    check(gen_end > due + GEN_CLOCKS, $sformatf(
          "the generator ended %0d clocks after scan_done, so it did not restart", gen_end - due));
    check(status[STATUS_COMMIT_BUSY_BIT] && seq_state(status) == S_SCAN, $sformatf(
          "STATUS %h after the generator", status));
    wait_clocks(200);
    adc_gap_percent = gap;
    adc_on = 1'b1;
    do apb_read(ADDR_STATUS, status);
    while (seq_state(status) == S_SCAN && int'(adc_words_sent) < record_words);
    check(seq_state(status) == S_TIMING, $sformatf("state %0d after CD_SCAN", seq_state(status)));
    apb_expect(ADDR_CD_SECSUM, 32'hFFFF, 32'(adc_cfg_int("new_secsum", 0)));
    apb_expect(ADDR_CD_ACTIVE, 32'hFFFF, 32'(bulk_range(tb_acq_pkg::seq_model_est - adc_cfg_int("new_secsum", 0))));
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // host requests during the sequencer bank update: a shadow write is taken and a COMMIT refused,
  // and the update itself raises no COMMIT_DONE
  task automatic run_bank_busy();
    logic [31:0] status;
    logic [31:0] irq_status;
    longint due;
    acq_setup(1'b1);
    until_state(S_SCAN);
    apb_write(ADDR_IRQ_STATUS, IRQ_ALL);
    tb_acq_pkg::scan_model_due = -1;
    while (tb_acq_pkg::scan_model_due < 0 && int'(adc_words_sent) < record_words) @(negedge clk);
    due = tb_acq_pkg::scan_model_due;
    while (cycle < due + 4) @(posedge clk);
    apb_write(ADDR_SEC5_SMOOTH, 32'h5);
    apb_write(ADDR_COMMIT, 32'h1, 1'b1);
    apb_read(ADDR_STATUS, status);
    $display("%s: COMMIT refused %0d clocks after scan_done, STATUS %h", name, cycle - due, status);
    check(status[STATUS_COMMIT_BUSY_BIT] && seq_state(status) == S_SCAN, $sformatf(
          "STATUS %h during the bank update", status));
    do apb_read(ADDR_STATUS, status);
    while (seq_state(status) == S_SCAN && int'(adc_words_sent) < record_words);
    apb_read(ADDR_IRQ_STATUS, irq_status);
    check(!irq_status[IRQ_COMMIT_DONE_BIT], $sformatf("IRQ_STATUS %h after the bank update", irq_status));
    apb_expect(ADDR_SEC5_SMOOTH, 32'h3FFF_FFFF, 32'h5);
    commit();
    do apb_read(ADDR_STATUS, status); while (status[STATUS_COMMIT_BUSY_BIT]);
    apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_COMMIT_DONE_BIT, 32'(1) << IRQ_COMMIT_DONE_BIT);
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // a reset in traffic while locked, with an access held across the release, then a new acquisition
  task automatic run_reset_locked();
    logic [31:0] data;
    int waited;
    acq_setup(1'b1);
    until_lock(0);
    check_lock(0);
    until_words(500);

    // the reset comes while a beat is offered
    ready_mode = READY_DUTY;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!m_axis_tvalid && waited < 2000);
    check(m_axis_tvalid === 1'b1, "no beat was offered before the reset");
    rst_n = 1'b0;
    #0.5;
    check(m_axis_tvalid === 1'b0 && tr_valid === 1'b0, $sformatf(
          "half a clock after the reset asserted: TVALID %b tr_valid %b", m_axis_tvalid, tr_valid));
    for (int c = 0; c < 6; c++) begin
      @(posedge clk);
      check(pready === 1'b0 && m_axis_tvalid === 1'b0 && tr_valid === 1'b0 && irq === 1'b0, $sformatf(
            "in reset: PREADY %b TVALID %b tr_valid %b irq %b", pready, m_axis_tvalid, tr_valid, irq));
    end
    adc_on = 1'b0;
    @(negedge clk);

    // the old model's comparisons are summed up, then a new model and the counts of the old run forgotten
    model_summary();
    model = top_model_new(LANES);
    tb_auto_pkg::top_model_defer(model);
    tb_acq_pkg::seq_model_reacq = 0;
    tb_acq_pkg::seq_model_lost = 0;
    tb_acq_pkg::seq_model_locked = 0;
    tb_acq_pkg::seq_model_reacq_from.delete();
    lock_cycle.delete();
    lock_beat.delete();
    lock_words.delete();
    lock_user.delete();
    acq_beats = 0;
    clipped_samples = 0;
    lost_cycle = -1;

    // a read held in its access phase across the release completes in the first clock after it
    psel <= 1'b1;
    paddr <= ADDR_STATUS;
    pwrite <= 1'b0;
    pstrb <= 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    rst_n = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 8);
    // two synchronizer stages and two tree stages, then the first clock out of reset, in which the
    // held access is decoded, and the clock of its answer
    check(waited == 6 && pready === 1'b1 && pslverr === 1'b0 && prdata === 32'h0, $sformatf(
          "first access after the release: %0d clocks, STATUS %h, PSLVERR %b", waited, prdata, pslverr));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    apb_expect(ADDR_CTRL, 32'h7F, 32'h0);
    apb_expect(ADDR_CTRL_EFF, 32'h7E, 32'h0);
    apb_expect(ADDR_SCAN_EST, 32'hFFFF, 32'h0);
    apb_expect(ADDR_PMON_SCAN_EST, 32'hFFFF, 32'h0);
    apb_expect(ADDR_CD_ACTIVE, 32'hFFFF, 32'h0);
    apb_expect(ADDR_CNT_REACQ, 32'hFFFF_FFFF, 32'h0);
    apb_expect(ADDR_IRQ_STATUS, IRQ_ALL, 32'h0);
    acq_configure(1'b1);
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // host scans in manual mode, the first started while a bank is written and restarted, then the
  // sequencer's own scan over a running host scan
  task automatic run_host_scan();
    int blocks;
    int done_before;
    int host_estimate;
    bit race_offsets[int];
    logic [31:0] status;
    blocks = adc_cfg_int("scan_log2_blocks", 7);
    acq_setup(1'b0);
    adc_gap_percent = 10;
    ready_mode = READY_ALWAYS;
    run_words(adc_cfg_int("scan_after", 300), 10);

    // bank written under traffic, scan started during the generation
    adc_gap_percent = 10;
    adc_on = 1'b1;
    apb_write(ADDR_CD_DISP, 32'h0000_0064);
    commit();
    apb_write(ADDR_SCAN_CTRL, 32'h1 | (32'(blocks) << 8));
    apb_read(ADDR_STATUS, status);
    check(status[STATUS_CD_GEN_BUSY_BIT], $sformatf(
          "STATUS %h: the scan started after the generation", status));
    done_before = tb_acq_pkg::scan_model_done;
    while (int'(adc_words_sent) < adc_cfg_int(
        "scan_after", 300
    ) + adc_cfg_int(
        "restart_after", 1000
    ))
      @(negedge clk);
    apb_expect(ADDR_SCAN_EST, 32'hFFFF, 32'h0);

    // restart, with bank swaps under traffic while the new scan runs
    apb_write(ADDR_SCAN_CTRL, 32'h1 | (32'(blocks) << 8));
    for (int swap = 0; swap < 3; swap++) begin
      do apb_read(ADDR_STATUS, status); while (status[STATUS_COMMIT_BUSY_BIT]);
      wait_clocks(100);
      apb_write(ADDR_CD_DISP, swap % 2 ? 32'h0000_0064 : 32'h0000_FF9C);
      commit();
    end
    while (tb_acq_pkg::scan_model_done == done_before && int'(adc_words_sent) < record_words)
      @(negedge clk);
    check(tb_acq_pkg::scan_model_done == done_before + 1, "no scan done after the restart");
    wait_clocks(4);
    check(tb_acq_pkg::scan_model_done == done_before + 1, "two scans done for one restart");
    host_estimate = tb_acq_pkg::scan_model_estimate;
    $display("%s: host scan done at word %0d, estimate %0d ps/nm", name, adc_words_sent,
             host_estimate);
    apb_expect(ADDR_SCAN_EST, 32'hFFFF, 32'(host_estimate));
    apb_expect(ADDR_SCAN_COST, 32'hFFFF_FFFF, 32'(tb_acq_pkg::scan_model_cost));
    apb_expect(ADDR_PMON_SCAN_EST, 32'hFFFF, 32'(host_estimate));
    do apb_read(ADDR_STATUS, status); while (status[STATUS_COMMIT_BUSY_BIT]);

    // short host scans with a SCAN_EST write aimed at the clock before, of and after the hardware load,
    // which is made at the edge that ends the second clock after scan_done, because the sequencer
    // registers scan_host_done and the register block samples it; a write lands at the edge that
    // ends its third access clock
    for (int offset = -1; offset <= 1; offset++) begin
      longint due;
      longint access;
      int written;
      int expected;
      written = 16'h0100 + offset;
      tb_acq_pkg::scan_model_due = -1;
      done_before = tb_acq_pkg::scan_model_done;
      apb_write(ADDR_SCAN_CTRL, 32'h1 | (32'd3 << 8));
      while (tb_acq_pkg::scan_model_due < 0 && int'(adc_words_sent) < record_words) @(negedge clk);
      due = tb_acq_pkg::scan_model_due;
      while (cycle < due + offset - 2) @(posedge clk);
      apb_write(ADDR_SCAN_EST, 32'(written));
      @(negedge clk);
      access = tb_eff_pkg::apb_write_clock;
      check(tb_eff_pkg::apb_write_address == ADDR_SCAN_EST, "the SCAN_EST write was not seen");
      while (tb_acq_pkg::scan_model_done == done_before && int'(adc_words_sent) < record_words) @(negedge clk);
      wait_clocks(4);
      expected = access <= due + 2 ? tb_acq_pkg::scan_model_estimate : written;
      $display("%s: SCAN_EST written %0d clocks after scan_done, estimate %0d", name, access - due,
               tb_acq_pkg::scan_model_estimate);
      apb_expect(ADDR_SCAN_EST, 32'hFFFF, 32'(expected));
      race_offsets[int'(access-due-2)] = 1'b1;
      host_estimate = expected;
    end
    check(race_offsets.exists(0) && race_offsets.exists(1), "the SCAN_EST writes missed the load clock");

    // a host scan that automatic mode abandons, and a START that automatic mode ignores
    apb_write(ADDR_SCAN_CTRL, 32'h1 | (32'(blocks) << 8));
    run_words(200, 0);
    adc_on = 1'b1;
    done_before = tb_acq_pkg::scan_model_done;
    apb_write(ADDR_CTRL, 32'h1);
    until_state(S_SCAN);
    until_words(100);
    apb_write(ADDR_SCAN_CTRL, 32'h1 | (32'(blocks) << 8));
    until_state(S_TIMING);
    check(tb_acq_pkg::scan_model_done == done_before + 1, $sformatf(
          "%0d scans done in automatic mode", tb_acq_pkg::scan_model_done - done_before));
    apb_expect(ADDR_SCAN_EST, 32'hFFFF, 32'(host_estimate));
    apb_expect(ADDR_PMON_SCAN_EST, 32'hFFFF, 32'(tb_acq_pkg::scan_model_estimate));
    until_lock(0);
    check_lock(0);
    apb_expect(ADDR_SCAN_EST, 32'hFFFF, 32'(host_estimate));
    check_final();
  endtask

  // errors of the llrs from a commit on, hold_words of traffic after it
  task automatic check_seam(input string where, input longint beat, input longint words_at);
    int errors;
    int bits;
    int later_errors;
    int later_bits;
    int llr_words;
    int per_word;
    real ber_max;
    per_word = LANES * adc_cfg_int("bits_per_symbol", 2);
    llr_words = int'((acq_beats - beat) * 6 * LANES / per_word);
    if (llr_words < 300) begin
      fail($sformatf("%s: %0d llr words after the seam, too few to count errors", where, llr_words));
      return;
    end
    // the first third holds the seam, and each part finds its own lag and quarter turn
    if (top_model_llr_ber(
            model, int'(beat), 8, llr_words / 3, int'(words_at - 203) * LANES / 2, 2048, errors, bits
        ) != 0 || top_model_llr_ber(
            model, int'(beat), llr_words / 3, llr_words, int'(words_at - 203) * LANES / 2, 2048,
            later_errors, later_bits
        ) != 0)
      fail($sformatf("%s: bit count after the seam failed", where));
    ber_max = real'(adc_cfg_int("ber_max_ppm", 1000)) * 1.0e-6;
    check(bits >= 1000 && real'(errors) <= ber_max * real'(bits), $sformatf(
          "%s: %0d bit errors in %0d across the seam", where, errors, bits));
    check(later_bits >= 1000 && real'(later_errors) <= ber_max * real'(later_bits), $sformatf(
          "%s: %0d bit errors in %0d after the seam", where, later_errors, later_bits));
    $display("result %s %s: %0d errors in %0d bits across the seam, %0d in %0d after it", name, where,
             errors, bits, later_errors, later_bits);
  endtask

  // one step of the case's section plan, committed under traffic; the bulk must follow the estimate
  task automatic plan_commit(input int step, output longint beat, output longint words_at);
    logic [31:0] status;
    logic [31:0] active;
    int secsum;
    load_registers({case_base, ".regs"}, PLAN_PHASE + step);
    beat = acq_beats;
    words_at = adc_words_sent;
    commit();
    do
      apb_read(ADDR_STATUS, status);
    while (status[STATUS_COMMIT_BUSY_BIT] && int'(adc_words_sent) < record_words);
    check(!status[STATUS_COMMIT_BUSY_BIT], $sformatf("step %0d: the commit did not complete", step));
    secsum = adc_cfg_int($sformatf("plan%0d_secsum", step), 0);
    apb_expect(ADDR_CD_SECSUM, 32'hFFFF, 32'(secsum));
    apb_read(ADDR_CD_ACTIVE, active);
    check(int'($signed(active[15:0])) == bulk_range(tb_acq_pkg::seq_model_est - secsum), $sformatf(
          "step %0d: CD_ACTIVE %0d with sections %0d, the sequencer estimate is %0d",
          step, $signed(active[15:0]), secsum, tb_acq_pkg::seq_model_est));
    $display("%s: step %0d committed at word %0d, bulk %0d, sections %0d", name, step, words_at,
             $signed(active[15:0]), secsum);
  endtask

  // in LOCKED, the section plan committed step by step; the lock must hold through every seam
  task automatic run_section_plan();
    logic [31:0] status;
    int hold;
    int steps;
    hold  = adc_cfg_int("hold_words", 2500);
    steps = adc_cfg_int("plan_steps", 0);
    if (steps == 0) $fatal(1, "%s: the case has no section plan", name);
    acq_setup(1'b1);
    until_lock(0);
    check_lock(0);
    until_words(hold);
    // the bit count of the lock ends at the first seam, and each seam has its own below
    clean_until[0] = int'(adc_words_sent);
    for (int step = 0; step < steps; step++) begin
      longint beat;
      longint words_at;
      int reacq_before;
      reacq_before = tb_acq_pkg::seq_model_reacq;
      plan_commit(step, beat, words_at);
      until_words(hold);
      apb_read(ADDR_STATUS, status);
      check(status[STATUS_LOCKED_BIT] && seq_state(status) == S_LOCKED && lost_cycle < 0, $sformatf(
            "step %0d: STATUS %h after the commit", step, status));
      check(lock_cycle.size() == 1 && tb_acq_pkg::seq_model_lost == 0, $sformatf(
            "step %0d: %0d locks after the commit", step, lock_cycle.size()));
      check(tb_acq_pkg::seq_model_reacq == reacq_before, $sformatf(
            "step %0d: the commit counted a reacquisition", step));
      expect_reacq($sformatf("step %0d", step));
      check_seam($sformatf("step %0d", step), beat, words_at);
      apb_read(ADDR_CNT_SLIP_X, status);
      $display("%s: step %0d, CNT_SLIP_X %0d", name, step, status);
    end
    check_final();
  endtask

  // a bulk beyond the range at the sequencer bank update, then a host commit back in range
  task automatic run_bulk_sat();
    logic [31:0] data;
    logic [31:0] irq_status;
    logic [31:0] active;
    longint beat;
    longint words_at;
    int secsum;
    acq_setup(1'b1);
    irq_bulk_sat = 1'b1;
    apb_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_BULK_SAT_BIT);
    until_state(S_TIMING);
    until_words(200);
    apb_read(ADDR_CD_SECSUM, data);
    secsum = int'($signed(data[15:0]));
    $display("%s: sequencer estimate %0d ps/nm, sections %0d ps/nm, bulk range %0d", name,
             tb_acq_pkg::seq_model_est, secsum, BULK_MAX);
    check(tb_acq_pkg::seq_model_est - secsum > BULK_MAX, $sformatf(
          "the estimate %0d less the sections %0d is within the range", tb_acq_pkg::seq_model_est,
          secsum));
    apb_expect(ADDR_CD_ACTIVE, 32'hFFFF, 32'(BULK_MAX));
    apb_read(ADDR_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_BULK_SAT_BIT] && irq === 1'b1 && bulk_irq_cycle >= 0, $sformatf(
          "IRQ_STATUS %h, irq %b after the saturated bank update", irq_status, irq));
    wait_model_count(4, 1, 2000);
    check(top_model_count(model, 4) == 1, "the model saw no saturation at the bank update");

    // acquisition goes on with the saturated bulk
    until_lock(0);
    check_lock(0);
    until_words(adc_cfg_int("hold_words", 2500));
    clean_until[0] = int'(adc_words_sent);

    // the host clears the flag, and a commit in range leaves it clear
    apb_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_BULK_SAT_BIT);
    apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_BULK_SAT_BIT, 32'h0);
    check(irq === 1'b0, "irq high after BULK_SAT was cleared");
    plan_commit(0, beat, words_at);
    until_words(adc_cfg_int("hold_words", 2500));
    apb_read(ADDR_IRQ_STATUS, irq_status);
    check(!irq_status[IRQ_BULK_SAT_BIT] && irq === 1'b0, $sformatf(
          "IRQ_STATUS %h, irq %b after the commit in range", irq_status, irq));
    check(top_model_count(model, 4) == 0, "the model saturated the commit in range");
    check(lock_cycle.size() == 1 && tb_acq_pkg::seq_model_lost == 0, "the commit in range lost the lock");
    check_seam("commit in range", beat, words_at);
    check_final();
  endtask

  // SEQ_TO_SCAN written at or below the count, aimed so that CD_SCAN is left in the clock before,
  // the clock of and the clock after scan_done; only the first gives scan_abort
  task automatic run_scan_edge();
    int last_before;
    bit seen[int];
    acq_setup(1'b1);
    for (int offset = -1; offset <= 1; offset++) begin
      longint due;
      longint due_seen;
      longint leave;
      int aborts_before;
      int reacq_before;
      until_state(S_SCAN);
      tb_acq_pkg::scan_model_due = -1;
      while (tb_acq_pkg::scan_model_due < 0 && int'(adc_words_sent) < record_words) @(negedge clk);
      due = tb_acq_pkg::scan_model_due;
      aborts_before = tb_acq_pkg::seq_model_abort;
      reacq_before = tb_acq_pkg::seq_model_reacq;
      // the write lands three clocks after its setup clock
      while (cycle < due + offset - 5) @(posedge clk);
      apb_write(ADDR_SEQ_TO_SCAN, 32'h1);
      @(negedge clk);
      check(tb_eff_pkg::apb_write_address == ADDR_SEQ_TO_SCAN, "the SEQ_TO_SCAN write was not seen");
      // the sequencer samples the value and scan_done, so it leaves in the second clock after the
      // access phase and sees scan_done in the clock after it
      leave = tb_eff_pkg::apb_write_clock + 2;
      due_seen = due + 1;
      apb_write(ADDR_SEQ_TO_SCAN, 32'(RST_SEQ_TO[S_SCAN-S_SIGNAL]));
      wait_clocks(4);
      seen[int'(leave-due_seen)] = 1'b1;
      $display("%s: CD_SCAN left %0d clocks after scan_done, %0d scan_abort", name, leave - due_seen,
               tb_acq_pkg::seq_model_abort - aborts_before);
      check(tb_acq_pkg::seq_model_reacq == reacq_before + 1 &&
            tb_acq_pkg::seq_model_reacq_from[$] == S_SCAN &&
            tb_acq_pkg::seq_model_reacq_cycle == leave + 1, $sformatf(
            "SEQ_TO_SCAN written in clock %0d: %0d time-outs, the last from state %0d in clock %0d",
            leave - 2, tb_acq_pkg::seq_model_reacq - reacq_before,
            tb_acq_pkg::seq_model_reacq_from[$], tb_acq_pkg::seq_model_reacq_cycle));
      check(tb_acq_pkg::seq_model_abort == aborts_before + (leave < due_seen ? 1 : 0), $sformatf(
            "CD_SCAN left %0d clocks after scan_done: %0d scan_abort", leave - due_seen,
            tb_acq_pkg::seq_model_abort - aborts_before));
      if (leave < due_seen)
        check(tb_acq_pkg::seq_model_abort_cycle == leave + 1, $sformatf(
              "scan_abort in clock %0d for a decision in clock %0d", tb_acq_pkg::seq_model_abort_cycle,
              leave));
      expect_reacq($sformatf("CD_SCAN left %0d clocks after scan_done", leave - due_seen));
    end
    check(seen.exists(-1) && seen.exists(0), "the SEQ_TO_SCAN writes missed the clock of scan_done");
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // the state word count holds at 65,535: a SEQ_TO_SIGNAL of 65,535 written after more words than that
  // times out at once
  task automatic run_count_hold();
    logic [31:0] status;
    longint record_sent;
    int reacq_before;
    acq_setup(1'b1);
    apb_write(ADDR_SEQ_TO_SIGNAL, 32'h0);
    record_sent = adc_words_sent;
    adc_source = ADC_LEVEL;
    adc_level = 8'h00;
    reacq_before = tb_acq_pkg::seq_model_reacq;
    run_words(adc_cfg_int("hold_count_words", 70000), gap);
    apb_read(ADDR_STATUS, status);
    check(seq_state(status) == S_SIGNAL && tb_acq_pkg::seq_model_reacq == reacq_before, $sformatf(
          "STATUS %h after %0d words without signal", status, adc_words_sent - record_sent));
    apb_write(ADDR_SEQ_TO_SIGNAL, 32'hFFFF);
    wait_clocks(5);
    check(tb_acq_pkg::seq_model_reacq == reacq_before + 1 &&
          tb_acq_pkg::seq_model_reacq_cycle == tb_eff_pkg::apb_write_clock + 3, $sformatf(
          "SEQ_TO_SIGNAL 65535 after %0d words: %0d time-outs, the last in clock %0d, written in %0d",
          adc_words_sent - record_sent, tb_acq_pkg::seq_model_reacq - reacq_before,
          tb_acq_pkg::seq_model_reacq_cycle, tb_eff_pkg::apb_write_clock));
    expect_reacq("time-out at the held count");
    apb_write(ADDR_SEQ_TO_SIGNAL, 32'(RST_SEQ_TO[0]));

    // the level words are not part of the record, whose symbols the bit count indexes
    adc_words_sent = record_sent;
    adc_source = ADC_CASE;
    until_lock(0);
    check_lock(0);
    check_final();
  endtask

  // the llrs of the last lock, then the counters against the model with the chain empty
  task automatic check_final();
    logic [31:0] data;
    logic [31:0] active;
    logic [31:0] secsum;
    longint clip_total;
    int locks;
    int link;
    int found;
    int tolerance;
    locks = adc_cfg_int("locks", 1);
    until_words(adc_cfg_int("measure_words", 1500));
    apb_read(ADDR_STATUS, data);
    check(data[STATUS_LOCKED_BIT], $sformatf("STATUS %h at the end", data));
    drain();
    check(lock_cycle.size() == locks, $sformatf(
          "%0d locks, the case expects %0d", lock_cycle.size(), locks));
    for (int k = 0; k < lock_cycle.size(); k++) check_bits(k);

    apb_read(ADDR_CD_ACTIVE, active);
    apb_read(ADDR_CD_SECSUM, secsum);
    link = adc_cfg_int("link", 0);
    tolerance = adc_cfg_int("est_tolerance", 50);
    found = int'($signed(active[15:0])) + int'($signed(secsum[15:0]));
    check(found <= link + tolerance && found >= link - tolerance, $sformatf(
          "bulk %0d plus sections %0d is %0d ps/nm, the link has %0d",
          $signed(
              active[15:0]
          ),
          $signed(
              secsum[15:0]
          ),
          found,
          link
          ));
    check(int'($signed(active[15:0])) == bulk_range(
          tb_acq_pkg::seq_model_est - int'($signed(secsum[15:0]))), $sformatf(
          "CD_ACTIVE %0d with CD_SECSUM %0d, the sequencer estimate is %0d",
          $signed(
              active[15:0]
          ),
          $signed(
              secsum[15:0]
          ),
          tb_acq_pkg::seq_model_est
          ));

    expect_reacq("end");
    apb_read(ADDR_CNT_PARTIAL, data);
    check(int'(data) == top_model_count(model, 3), $sformatf(
          "CNT_PARTIAL %0d, the model dropped %0d", data, top_model_count(model, 3)));
    apb_read(ADDR_CNT_SLIP_X, data);
    check(int'(data) == top_model_count(model, 1), $sformatf(
          "CNT_SLIP_X %0d, the model counted %0d", data, top_model_count(model, 1)));
    apb_read(ADDR_CNT_SLIP_Y, data);
    check(int'(data) == top_model_count(model, 2), $sformatf(
          "CNT_SLIP_Y %0d, the model counted %0d", data, top_model_count(model, 2)));
    clip_total = 0;
    for (int lane = 0; lane < 4; lane++) begin
      apb_read(ADDR_CNT_CLIP_XI + 16'(4 * lane), data);
      clip_total += longint'(data);
    end
    check(clip_total == clipped_samples, $sformatf(
          "CNT_CLIP total %0d, %0d clipped samples sent", clip_total, clipped_samples));
    $display(
        "result %s: %0d locks, CNT_REACQ %0d, %0d losses, %0d partial beats, %0d clipped samples",
        name, lock_cycle.size(), tb_acq_pkg::seq_model_reacq, tb_acq_pkg::seq_model_lost,
        top_model_count(model, 3), clipped_samples);
  endtask

  task automatic model_summary();
    int compared;
    compared = tb_auto_pkg::top_model_deferred_count(model, 0);
    $display(
        "model in automatic mode %s: %0d words and beats compared, %0d differ; ing %0d, cdb %0d, dbp %0d, mimo %0d, foe %0d, cpr %0d, beats %0d",
        name, compared, tb_auto_pkg::top_model_deferred_count(model, 1),
        tb_auto_pkg::top_model_deferred_count(model, 10), tb_auto_pkg::top_model_deferred_count(
        model, 11), tb_auto_pkg::top_model_deferred_count(model, 12),
        tb_auto_pkg::top_model_deferred_count(model, 13), tb_auto_pkg::top_model_deferred_count(
        model, 14), tb_auto_pkg::top_model_deferred_count(model, 15),
        tb_auto_pkg::top_model_deferred_count(model, 16));
    $display("model in automatic mode %s: compared TR_ERR of %0d blocks, %0d loop updates", name,
             tb_auto_pkg::top_model_deferred_count(model, 17), tb_auto_pkg::top_model_deferred_count(model, 18));
    checks += compared;
    check(tb_auto_pkg::top_model_deferred_count(model, 17) != 0, "no TR_ERR compared with the model");
    check(
        tb_auto_pkg::top_model_deferred_count(model, 1) == 0, $sformatf(
        "%0d words or beats differ from the model", tb_auto_pkg::top_model_deferred_count(model, 1)
        ));
    check(tb_acq_pkg::pmon_windows_compared > 0, "no monitor window compared with the model");
    check(tb_eff_pkg::eff_regs_checks > 0, "no clock of the effective fields compared");
    for (int field = 0; field < tb_eff_pkg::EFF_FIELDS; field++)
      check(tb_eff_pkg::eff_unit_checks[field] > 0, $sformatf(
            "effective field %0d not compared at its unit", field));
    for (int which = 10; which <= 16; which++)
      check(tb_auto_pkg::top_model_deferred_count(model, which) != 0, $sformatf(
            "nothing compared with the model at boundary %0d", which - 10));
  endtask

  initial begin
    if (!$value$plusargs("NAME=%s", name)) name = "seqtop";
    bench = name;
    if (!$value$plusargs("CASE=%s", case_base)) case_base = {"build/cases/seqtop/", name};
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "loss";
    if (adc_open(case_base) != 0) $fatal(1, "tb_seqtop: cannot read the case %s", case_base);
    if (adc_cfg_int("lanes", 0) != LANES)
      $fatal(
          1,
          "tb_seqtop: case %s is for LANES = %0d, built with %0d",
          case_base,
          adc_cfg_int(
              "lanes", 0
          ),
          LANES
      );
    if (GEN_CLOCKS == 0) $fatal(1, "tb_seqtop: no generation time known for LANES = %0d", LANES);
    if (top_model_load_bits(case_base, adc_cfg_int("bits_per_symbol", 2)) != 0)
      $fatal(1, "tb_seqtop: cannot read %s.bits", case_base);
    format = adc_cfg_int("format", 0);
    gap = adc_cfg_int("gap_percent", 0);
    ready_random = adc_cfg_int("ready_random", 0) != 0;
    ready_mode = ready_random ? READY_RANDOM : READY_ALWAYS;
    record_words = adc_cfg_int("words", 0) - 400;
    watchdog_limit = 64'(adc_cfg_int("words", 0)) * 3 + 200000;
    first_word_cycle = -1;
    lost_cycle = -1;
    irq_before = 1'b0;
    irq_bulk_sat = 1'b0;
    bulk_irq_cycle = -1;
    locked_without_llrs = 0;
    acq_beats = 0;
    clipped_samples = 0;
    ready_period = 3;
    ready_high = adc_cfg_int("bits_per_symbol", 2) / 2;

    case (scenario)
      "loss": run_loss();
      "timeouts": run_timeouts();
      "stall": run_stall();
      "format": run_format();
      "host_scan": run_host_scan();
      "late_limits": run_late_limits();
      "bank_stall": run_bank_stall();
      "cma_restart": run_cma_restart();
      "dd_restart": run_dd_restart();
      "auto_off": run_auto_off();
      "gen_restart": run_gen_restart();
      "bank_busy": run_bank_busy();
      "reset_locked": run_reset_locked();
      "section_plan": run_section_plan();
      "bulk_sat": run_bulk_sat();
      "scan_edge": run_scan_edge();
      "count_hold": run_count_hold();
      default: $fatal(1, "tb_seqtop: no scenario %s", scenario);
    endcase
    model_summary();
    finish_run(name);
  end

endmodule
