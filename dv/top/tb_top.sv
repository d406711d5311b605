module tb_top;

  import ldb_tb_pkg::*;
  import tb_top_pkg::*;

  parameter int LANES = 16;

  // the two synchronizer stages and the two stages of the reset tree
  localparam int RESET_EDGES = 4;

  localparam logic [15:0] A_UNMAPPED = 16'h3000;

  // coefficient generation in clocks, cdc_start to cdc_done
  localparam int GEN_CLOCKS = LANES == 16 ? 17 : LANES == 256 ? 53 : 0;

  `include "ldb_tb_top.svh"
  `include "tb_top_commit.svh"

  // test state
  string name;
  string case_base;
  bit model_on;
  int segment;
  longint clipped_samples;
  longint accept_cycle[$];
  int accept_segment[$];
  longint latency_min;
  longint latency_max;
  longint latency_samples;
  longint segment_clocks;
  longint segment_beats;
  longint segment_words;
  bit sparse_sink;
  longint dropped_beats;
  bit irq_watch;
  int irq_drops;
  bit acq_on;
  longint first_word_cycle;
  longint lock_beat_cycle[$];
  longint lock_beat_index[$];
  int lock_beat_words[$];
  int lock_beat_user[$];
  longint acq_beats;

  localparam int FLOAT_MISSING = -1000000;

  function automatic void adc_word_sent(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
    int beats;
    if (first_word_cycle < 0) first_word_cycle = cycle + 1;
    if (segment == 2) segment_words++;
    if (!model_on || !rst_n) return;
    clipped_samples += 64'(count_clipped(LANES, xi, xq, yi, yq));
    beats = top_model_step(model, xi, xq, yi, yq);
    for (int b = 0; b < beats; b++) begin
      accept_cycle.push_back(cycle + 1);
      accept_segment.push_back(segment);
    end
  endfunction

  function automatic void register_written(input logic [15:0] address, input logic [31:0] data);
    top_model_write(model, int'(address), int'(data));
  endfunction

  function automatic void beat_taken(input logic [BEAT_W-1:0] data, input logic [2:0] user);
    longint entered;
    int from_segment;
    if (!scoreboard_on || !chain_checks_on) return;
    if (flow_checks_on && !sparse_sink && flow_gap != 0)
      fail($sformatf("beat %0d: the output fifo model drops %0d beats ahead of it", beats_taken - 1, flow_gap));
    if (sparse_sink) begin
      int dropped;
      if (top_model_check_beat_dropping(model, BEAT_BUS_MAX'(data), int'(user), dropped) != 0)
        fail($sformatf("beat %0d: %s", beats_taken - 1, top_model_message(model)));
      checks++;
      if (flow_checks_on && dropped != flow_gap)
        fail($sformatf("beat %0d follows %0d dropped model beats, the output fifo model drops %0d",
                       beats_taken - 1, dropped, flow_gap));
      dropped_beats += dropped;
      repeat (dropped) begin
        if (accept_cycle.size() != 0) begin
          void'(accept_cycle.pop_front());
          void'(accept_segment.pop_front());
        end
      end
    end else if (top_model_check_beat(model, BEAT_BUS_MAX'(data), int'(user)) != 0) begin
      fail($sformatf("beat %0d: %s", beats_taken - 1, top_model_message(model)));
    end
    checks++;
    if (segment == 2) segment_beats++;
    if (accept_cycle.size() == 0) begin
      fail("beat with no accepted word behind it");
      return;
    end
    entered = accept_cycle.pop_front();
    from_segment = accept_segment.pop_front();
    // the word was taken at the edge ending clock entered, the beat at this edge
    if (from_segment == 2 && ready_mode == READY_ALWAYS) begin
      latency_samples++;
      if (cycle + 1 - entered < latency_min) latency_min = cycle + 1 - entered;
      if (cycle + 1 - entered > latency_max) latency_max = cycle + 1 - entered;
    end
  endfunction

  // automatic mode: beats are kept for the bit count, and each beat marked first starts a lock
  always @(posedge clk) begin
    if (acq_on && rst_n && m_axis_tvalid && m_axis_tready) begin
      top_model_record_beat(model, BEAT_BUS_MAX'(m_axis_tdata));
      if (tb_auto_pkg::auto_model_on)
        tb_auto_pkg::top_model_defer_beat(model, BEAT_BUS_MAX'(m_axis_tdata), int'(m_axis_tuser));
      if (m_axis_tuser[2]) begin
        lock_beat_cycle.push_back(cycle + 1);
        lock_beat_index.push_back(acq_beats);
        lock_beat_words.push_back(int'(adc_words_sent));
        lock_beat_user.push_back(int'(m_axis_tuser));
      end
      acq_beats++;
    end
  end

  // automatic mode without the model: the design's symbols are kept for the SNR
  always @(posedge clk) begin
    if (acq_on && rst_n && !tb_auto_pkg::auto_model_on && dut.u_mon.cpr_valid_out)
      top_model_record_word(model, WORD_BUS_MAX'(dut.u_mon.cpr_x_out), WORD_BUS_MAX'(dut.u_mon.cpr_y_out));
  end

  always @(negedge clk) if (adc_on && segment == 2) segment_clocks++;

  // section writes accepted since the last accepted COMMIT, which the shadow bank holds ahead of the
  // bank in use
  bit section_edit_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      section_edit_open <= 1'b0;
    end else if (psel && penable && pready && pwrite && !pslverr) begin
      if (paddr == ADDR_COMMIT && pstrb[0] && pwdata[0]) section_edit_open <= 1'b0;
      else if (paddr >= ADDR_SEC_BASE && paddr < ADDR_SEC_BASE + 16'(DBP_SECTIONS) * SEC_STRIDE)
        section_edit_open <= 1'b1;
    end
  end

  // With OVERFLOW alone enabled, irq rises in the fourth clock after the clock that drops a beat:
  // inc_overflow follows the drop, IRQ_STATUS takes the sampled event a clock later, and irq is
  // registered from IRQ_STATUS.
  int irq_drops_late[2];

  always @(posedge clk) begin
    if (irq_watch) begin
      checks++;
      if (irq !== (irq_drops_late[1] != 0))
        fail($sformatf("irq %b in cycle %0d after %0d beats dropped", irq, cycle, irq_drops_late[1]));
    end
    irq_drops_late[1] = irq_drops_late[0];
    irq_drops_late[0] = irq_drops;
    irq_drops = flow_drops;
  end

  task automatic run_segment(input int count, input int gaps, input int ready);
    ready_mode = ready;
    run_words(count, gaps);
  endtask

  task automatic wait_generator();
    logic [31:0] status;
    wait_clocks(4);
    do apb_read(ADDR_STATUS, status); while (status[1]);
  endtask

  task automatic commit();
    logic [31:0] unused;
    logic error;
    apb_transfer(1'b1, ADDR_COMMIT, 32'h1, 4'hF, unused, error);
    checks++;
    if (error) fail("COMMIT refused");
    else model_commit();
  endtask

  // Called at the edge that accepts COMMIT. Under traffic the token waits for PLACE, which starts
  // in clock 2 without a bank and in the clock after cdc_done with one, so the model is told both.
  task automatic model_commit();
    top_model_commit(model);
    if (tb_auto_pkg::auto_model_on) begin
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
    end
  endtask

  // the token leaves the packer only while words flow behind it
  task automatic wait_commit_done(input int gaps);
    logic [31:0] status;
    adc_gap_percent = gaps;
    adc_on = 1'b1;
    do apb_read(ADDR_STATUS, status); while (status[0]);
    adc_on = 1'b0;
  endtask

  // everything before the first word, so direct settings need no alignment with the words
  task automatic start_phase(input int tr_start);
    logic [31:0] data;
    int ctrl;
    ctrl = adc_cfg_int("ctrl", 32'h3E);
    // the set-up takes several hundred clocks without a word, which must not count as a stall
    apb_write(ADDR_STALL_CLOCKS, 32'hFFFF);
    apb_expect(ADDR_ID, 32'hFFFF_FFFF, RST_ID);
    apb_expect(ADDR_PARAMS, 32'h0000_01FF, 32'(LANES));
    load_registers({case_base, ".regs"}, 1);

    tr_write_value   = tr_start;
    tr_write_pending = 1'b1;
    apb_write(ADDR_TR_PHASE, 32'(tr_start));
    wait_clocks(3);
    if (tr_write_pending) fail("no tr_valid after the TR_PHASE write");
    tr_write_pending = 1'b0;

    // the taps start from the centre spike that reset loads, so INIT is optional
    apb_write(ADDR_FOE_FREQ, 32'h0);
    if (adc_cfg_int("mimo_init", 0) != 0) begin
      apb_read(ADDR_MIMO_CTRL, data);
      apb_write(ADDR_MIMO_CTRL, data | 32'h100);
    end
    if (adc_cfg_int("format", 0) != 0) begin
      commit_in_stall();
    end else begin
      commit();

      // requests that meet a pending commit
      apb_write(ADDR_CPR_WIN, 32'h7, 1'b1);
      apb_write(ADDR_COMMIT, 32'h1, 1'b1);
      apb_write(ADDR_FORMAT, 32'h3, 1'b1);
      apb_write(ADDR_ID, 32'h0, 1'b1);
      apb_write(A_UNMAPPED, 32'h0, 1'b1);
      apb_read(A_UNMAPPED, data, 1'b1);
      apb_expect(ADDR_STATUS, 32'h1, 32'h1);
    end
    wait_generator();

    // llr, timing, frequency and phase loops on, cma
    apb_write(ADDR_CTRL, 32'(ctrl));
    apb_expect(ADDR_CTRL_EFF, 32'h7E, 32'(ctrl));
  endtask

  task automatic reset_in_traffic(input bit with_traffic);
    int waited;
    if (with_traffic) begin
      adc_on = 1'b1;
      adc_gap_percent = 20;
      wait_clocks(3);

      // assert the reset while a beat is offered, which must be withdrawn at once
      ready_mode = READY_DUTY;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!m_axis_tvalid && waited < 2000);
      if (!m_axis_tvalid) fail("no beat was offered before the reset");
    end else begin
      // idle: the chain drains and the sink stays ready
      ready_mode = READY_ALWAYS;
      wait_clocks(600);
      @(negedge clk);
    end
    rst_n = 1'b0;
    model_on = 1'b0;
    #0.5;
    checks++;
    if (m_axis_tvalid !== 1'b0 || tr_valid !== 1'b0)
      fail($sformatf(
           "half a clock after the reset asserted: TVALID %b tr_valid %b", m_axis_tvalid, tr_valid
           ));
    for (int c = 0; c < 6; c++) begin
      @(posedge clk);
      checks++;
      if (pready !== 1'b0 || m_axis_tvalid !== 1'b0 || tr_valid !== 1'b0 || irq !== 1'b0)
        fail(
            $sformatf(
            "in reset: PREADY %b TVALID %b tr_valid %b irq %b", pready, m_axis_tvalid, tr_valid, irq
            ));
    end
    adc_on = 1'b0;
    @(negedge clk);
    top_model_reset(model);
    adc_restart();
    accept_cycle.delete();
    accept_segment.delete();

    // a read held in its access phase across the release completes in the first clock after it
    psel   <= 1'b1;
    paddr  <= ADDR_ID;
    pwrite <= 1'b0;
    pstrb  <= 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    rst_n  = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 8);
    // the synchronizer and the tree, then the first clock out of reset and its wait state
    checks++;
    if (waited != RESET_EDGES + 2 || !pready)
      fail($sformatf("first access after the release took %0d clocks", waited));
    else if (prdata !== RST_ID || pslverr !== 1'b0)
      fail($sformatf("first access after reset: %h PSLVERR %b", prdata, pslverr));
    if (tr_phase !== 16'h0) fail($sformatf("tr_phase %h after reset", tr_phase));
    $display("reset release%s: first access completed %0d clocks after rst_n rose",
             with_traffic ? " in traffic" : " when idle", waited);
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    model_on = 1'b1;
  endtask

  // reset, idle or in mid-traffic, with a STALL_CLOCKS write or a COMMIT held across it and words in
  // every clock. The release comes a quarter clock after a rising edge, so the synchronizer and the
  // reset tree take the next four edges and the fifth ends the first clock out of reset, in which
  // the access is decoded and the word driven at the falling edge before it is the first one
  // accepted. The access completes in the clock after it.
  task automatic reset_first_clock(input bit with_traffic, input bit with_commit);
    longint beats_before;
    int waited;
    logic [31:0] unused;
    logic error;
    logic [15:0] held_address;
    logic [31:0] held_data;

    held_address = with_commit ? ADDR_COMMIT : ADDR_STALL_CLOCKS;
    held_data = with_commit ? 32'h1 : 32'hFFFF;

    if (with_traffic) begin
      adc_on = 1'b1;
      adc_gap_percent = 20;
      ready_mode = READY_DUTY;

      // a commit of a new bulk value, whose token is still in flight when the reset comes
      apb_write(ADDR_CD_DISP, 32'(LANES * 12));
      apb_transfer(1'b1, ADDR_COMMIT, 32'h1, 4'hF, unused, error);
      check(error === 1'b0, "COMMIT refused before the reset");
      apb_expect(ADDR_STATUS, 32'h1, 32'h1);
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!m_axis_tvalid && waited < 2000);
      if (!m_axis_tvalid) fail("no beat was offered before the reset");
    end else begin
      ready_mode = READY_ALWAYS;
      wait_clocks(600);
    end

    @(posedge clk);
    #0.25;
    rst_n = 1'b0;
    model_on = 1'b0;
    adc_gap_percent = 0;
    ready_mode = READY_ALWAYS;
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= held_address;
    pwdata <= held_data;
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;

    // nothing is taken or offered in reset, also with every request raised
    for (int c = 0; c < 6; c++) begin
      @(posedge clk);
      checks++;
      if (pready !== 1'b0 || m_axis_tvalid !== 1'b0 || tr_valid !== 1'b0 || irq !== 1'b0)
        fail($sformatf("in reset: PREADY %b TVALID %b tr_valid %b irq %b", pready, m_axis_tvalid,
                       tr_valid, irq));
    end
    adc_on = 1'b0;
    top_model_reset(model);
    adc_restart();
    accept_cycle.delete();
    accept_segment.delete();
    adc_on = with_traffic;

    #0.25;
    rst_n = 1'b1;
    for (int c = 0; c < RESET_EDGES; c++) begin
      @(posedge clk);
      checks++;
      if (pready !== 1'b0 || m_axis_tvalid !== 1'b0 || tr_valid !== 1'b0)
        fail($sformatf("reset clock %0d after the release: PREADY %b TVALID %b tr_valid %b",
                       c + 1, pready, m_axis_tvalid, tr_valid));
    end
    #0.25;
    model_on = 1'b1;
    adc_on = 1'b1;
    @(posedge clk);
    checks++;
    if (pready !== 1'b0)
      fail("first clock out of reset: PREADY high without its wait state");
    @(posedge clk);
    checks++;
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== 32'h0)
      fail($sformatf("second clock out of reset: PREADY %b PSLVERR %b PRDATA %h", pready, pslverr,
                     prdata));
    else if (with_commit) begin
      // The model takes the next even word it is given, so it is told at the start of PLACE, two
      // clocks after the accepting edge, because the reset values need no bank.
      fork
        begin
          repeat (2) @(posedge clk);
          model_commit();
        end
      join_none
    end else register_written(ADDR_STALL_CLOCKS, 32'hFFFF);
    checks++;
    if (tr_phase !== 16'h0) fail($sformatf("tr_phase %h after reset", tr_phase));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    $display("reset release%s: %s and word in the first clock out of reset",
             with_traffic ? " in traffic" : " when idle", with_commit ? "COMMIT" : "write");

    // traffic at the reset settings, compared at every unit boundary
    run_segment(adc_cfg_int("words", 0) / 8, 20, READY_RANDOM);
    adc_on = 1'b0;
    if (!with_commit) apb_expect(ADDR_STALL_CLOCKS, 32'hFFFF, 32'hFFFF);
    apb_expect(ADDR_STATUS, 32'h3, 32'h0);
    wait_clocks(600);
    // the timing loop is off at the reset settings, so these blocks never give an update
    dut.u_mon.odd_cycle.delete();

    // then the case settings, with LLRs compared beat by beat
    beats_before = beats_taken;
    start_phase(adc_cfg_int("tr_start", 32'h6000));
    run_segment(adc_cfg_int("words", 0) / 2, 20, READY_RANDOM);
    wait_clocks(600);
    for (int which = 0; which <= Q_TR; which++) begin
      checks++;
      if (top_model_pending(model, which) != 0)
        fail($sformatf("model queue %0d still holds %0d entries after the drain", which,
                       top_model_pending(model, which)));
    end
    checks++;
    if (beats_taken == beats_before) fail("no beat after the reset");
    $display("result %s: %0d beats after the reset", name, beats_taken - beats_before);
  endtask

  // effective SNR of the CPR output of design and model over the measured words, every LLR compared
  task automatic any_format_figures();
    real snr[2];
    int symbol_errors[2];
    int symbols[2];
    int turns[2];
    int distinct[2];
    int words;
    int measure_words;
    words = adc_cfg_int("words", 0);
    measure_words = adc_cfg_int("measure_words", words / 4);
    for (int which = 0; which < 2; which++) begin
      checks++;
      if (top_model_analyse_any(model, which, words - measure_words - 32, words - 32,
                                adc_cfg_int("format", 0), snr[which], symbol_errors[which],
                                symbols[which], turns[which], distinct[which]) != 0)
        fail("analysis of the output failed");
    end
    $display("result %s: design SNR %0.2f dB, %0d symbol errors in %0d, %0d quarter turns; model SNR %0.2f dB; %s",
             name, snr[0], symbol_errors[0], symbols[0], turns[0], snr[1], float_figure());
    checks++;
    if (snr[0] != snr[1] || symbol_errors[0] != symbol_errors[1] || turns[0] != turns[1])
      fail("design and model figures differ");

    // convergence of the model's output against the sent symbols, where the case gives limits
    if (adc_cfg_int("min_snr_db10", -1) >= 0) begin
      checks++;
      if (snr[1] * 10.0 < real'(adc_cfg_int("min_snr_db10", -1)) ||
          longint'(symbol_errors[1]) * 1000000 > longint'(adc_cfg_int("max_ser_ppm", 1000)) * symbols[1])
        fail($sformatf("the chain did not converge: model SNR %0.2f dB with %0d symbol errors in %0d",
                       snr[1], symbol_errors[1], symbols[1]));
    end
  endtask

  // Latency against the target, only with every section on. The section registers read back the
  // shadow bank, which is the bank in use once COMMIT_BUSY is clear and no section write has been
  // accepted since the last COMMIT.
  task automatic judge_latency();
    logic [31:0] data;
    int bypassed;
    longint limit;
    limit = LATENCY_TARGET_CLOCKS + ADC_REGISTER_CLOCKS;

    apb_read(ADDR_STATUS, data);
    checks++;
    if (data[STATUS_COMMIT_BUSY_BIT] || section_edit_open) begin
      fail($sformatf("latency not judged: the sections in use are unknown (STATUS %h, section write after the last COMMIT %b)",
                     data, section_edit_open));
      return;
    end
    bypassed = 0;
    for (int section = 0; section < DBP_SECTIONS; section++) begin
      apb_read(ADDR_SEC_BASE + 16'(section) * SEC_STRIDE + 16'(SEC_OFS_CTRL), data);
      if (data[SEC_CTRL_BYPASS_BIT]) bypassed++;
    end
    if (bypassed != 0) begin
      $display("result %s: latency not judged against the target, %0d of %0d sections bypassed", name,
               bypassed, DBP_SECTIONS);
      return;
    end

    checks++;
    if (latency_samples == 0) begin
      $display("result %s: latency not judged against the target, no beat measured with all sections on",
               name);
      fail("no latency measured with all sections on");
    end else begin
      $display("result %s: latency judged against the target with all %0d sections on, %0d..%0d clocks from the ADC port, limit %0d (%0d from the ingress input plus %0d)",
               name, DBP_SECTIONS, latency_min, latency_max, limit, LATENCY_TARGET_CLOCKS,
               ADC_REGISTER_CLOCKS);
      if (latency_max > limit)
        fail($sformatf("latency %0d clocks from the ADC port exceeds the limit of %0d", latency_max, limit));
    end
  endtask

  task automatic report_and_check();
    real snr_design, snr_model;
    int err_design, err_model, bits_design, bits_model;
    int measure_words;
    int total_words;
    int result;
    logic [31:0] data;
    longint clip_count;

    // drain, then every model word must have been seen
    wait_clocks(600);
    if (sparse_sink) dropped_beats += top_model_drop_pending_beats(model);
    checks++;
    if (dropped_beats != flow_drops)
      fail($sformatf("%0d model beats dropped, the output fifo model drops %0d", dropped_beats, flow_drops));
    for (int which = 0; which <= Q_TR; which++) begin
      checks++;
      if (top_model_pending(model, which) != 0)
        fail($sformatf(
             "model queue %0d still holds %0d entries after the drain",
             which,
             top_model_pending(
                 model, which
             )
             ));
    end

    apb_expect(ADDR_CNT_OVERFLOW, 32'hFFFF_FFFF, 32'(dropped_beats));
    if (sparse_sink) begin
      $display("result %s: %0d beats dropped under the sparse sink", name, dropped_beats);
      checks++;
      if (dropped_beats == 0) fail("the sparse sink dropped no beat");
      apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_OVERFLOW_BIT, 32'(1) << IRQ_OVERFLOW_BIT);
      checks++;
      if (irq !== 1'b1) fail("irq low with IRQ_STATUS.OVERFLOW set and enabled");
      irq_watch = 1'b0;
      apb_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_OVERFLOW_BIT);
      apb_expect(ADDR_IRQ_STATUS, 32'(1) << IRQ_OVERFLOW_BIT, 32'h0);
      apb_write(ADDR_IRQ_ENABLE, 32'h0);
    end
    apb_expect(ADDR_CNT_PARTIAL, 32'hFFFF_FFFF, 32'h0);
    apb_expect(ADDR_STATUS, 32'h1, 32'h0);
    apb_expect(ADDR_IRQ_STATUS, 32'h100, 32'h100);
    clip_count = 0;
    for (int lane = 0; lane < 4; lane++) begin
      apb_read(ADDR_CNT_CLIP_XI + 16'(4 * lane), data);
      clip_count += 64'(data);
    end
    checks++;
    if (clip_count != clipped_samples)
      fail($sformatf(
           "clip counters sum to %0d, the accepted words hold %0d", clip_count, clipped_samples));

    // the LLR analysis knows the QPSK labels only, the symbol analysis every format
    if (adc_cfg_int("bits_per_symbol", 2) != 2) begin
      any_format_figures();
      checks++;
      if (latency_max - latency_min > 1) fail("latency varies by more than the block parity");
      judge_latency();
      return;
    end

    total_words = adc_cfg_int("words", 0);
    measure_words = adc_cfg_int("measure_words", total_words / 4);
    // dropped beats leave holes in the design stream, whose beats were compared one by one
    if (dropped_beats == 0) begin
      result = top_model_analyse(
          model,
          0,
          total_words - measure_words - 32,
          total_words - 32,
          snr_design,
          err_design,
          bits_design
      );
      if (result != 0) fail("analysis of the design output failed");
    end
    result = top_model_analyse(
        model,
        1,
        total_words - measure_words - 32,
        total_words - 32,
        snr_model,
        err_model,
        bits_model
    );
    if (result != 0) fail("analysis of the model output failed");
    if (dropped_beats != 0) begin
      snr_design = snr_model;
      err_design = err_model;
      bits_design = bits_model;
      $display("result %s: design stream has dropped beats, figures of the model only", name);
    end

    $display("result %s: design SNR %0.2f dB, BER %0d/%0d; model SNR %0.2f dB, BER %0d/%0d; %s", name,
             snr_design, err_design, bits_design, snr_model, err_model, bits_model, float_figure());
    $display(
        "result %s: latency ADC word to TVALID %0d..%0d clocks; %0d words in %0d clocks, %0d beats taken",
        name, latency_min, latency_max, segment_words, segment_clocks, segment_beats);
    checks++;
    if (snr_design != snr_model || err_design != err_model) fail("design and model figures differ");
    if (adc_cfg_int("converge", 1) != 0 && (snr_design < 10.0 || err_design * 1000 > bits_design))
      fail($sformatf(
           "chain did not converge: SNR %0.2f dB, %0d errors in %0d bits",
           snr_design,
           err_design,
           bits_design
           ));
    // a beat that ends on the second word of a bulk cd block leaves one clock later
    if (latency_max - latency_min > 1) fail("latency varies by more than the block parity");
    judge_latency();
  endtask

  // SNR of the float chain on the same record, written by the case generator
  function automatic string float_figure();
    int centi_db;
    centi_db = adc_cfg_int("float_snr_cdb", FLOAT_MISSING);
    if (adc_cfg_int("float_diverged", 0) != 0) return "the float chain diverges on this record";
    checks++;
    if (centi_db == FLOAT_MISSING) begin
      fail("the case holds no float chain SNR");
      return "float chain SNR missing";
    end
    return $sformatf("float chain SNR %0.2f dB (%0d slips)", real'(centi_db) / 100.0,
                     adc_cfg_int("float_slips", 0));
  endfunction

  // counter against the model and, when the case gives one, against the expected count
  task automatic expect_count(input logic [15:0] address, input int model_count, input int expected,
                              input string what);
    logic [31:0] data;
    apb_read(address, data);
    checks++;
    if (data != 32'(model_count))
      fail($sformatf("%s counter reads %0d, the model counted %0d", what, data, model_count));
    if (expected >= 0) begin
      checks++;
      if (model_count != expected)
        fail($sformatf("%s: %0d counted, the case expects %0d", what, model_count, expected));
    end
  endtask

  // direct writes wait for a drained chain, because the model takes them at once
  task automatic drained_write(input logic [15:0] address, input logic [31:0] data);
    wait_clocks(800);
    apb_write(address, data);
  endtask

  // FOE_FREQ and FOE_TRACK_SUM against the model, on a drained chain
  task automatic expect_foe_status();
    apb_expect(ADDR_FOE_FREQ, 32'h00FF_FFFF, 32'(top_model_foe_status(model, 0)));
    apb_expect(ADDR_FOE_TRACK_SUM, 32'h0FFF_FFFF, 32'(top_model_foe_status(model, 1)));
  endtask

  // FREEZE is set and cleared in manual mode, and the format is committed and returned in input
  // stalls with the MIMO taps held, each at an ADC word count of the case
  task automatic tracking_events(input int words);
    int freeze_from;
    int freeze_to;
    int format_from;
    int format_to;
    int frozen_word;
    int frozen_freq;
    int foe_ctrl;
    int ctrl;
    int gaps;
    gaps = adc_cfg_int("track_gaps", 20);
    freeze_from = adc_cfg_int("freeze_from", -1);
    freeze_to = adc_cfg_int("freeze_to", -1);
    format_from = adc_cfg_int("format_from", -1);
    format_to = adc_cfg_int("format_to", -1);
    foe_ctrl = adc_cfg_int("dd_foe_ctrl", 32'h2_0404);
    ctrl = adc_cfg_int("ctrl_dd", 32'h7E);
    frozen_word = -1;
    for (int event_index = 0; event_index < 4; event_index++) begin
      int at;
      at = (event_index == 0) ? freeze_from : (event_index == 1) ? freeze_to :
           (event_index == 2) ? format_from : format_to;
      if (at < 0) continue;
      run_segment(at - int'(adc_words_sent), gaps, READY_ALWAYS);
      case (event_index)
        0: begin
          drained_write(ADDR_FOE_CTRL, 32'(foe_ctrl | (1 << FOE_CTRL_FREEZE_BIT)));
          expect_foe_status();
          // the update of the last word before the write is first used by the first frozen word
          frozen_word = top_model_foe_status(model, 2);
        end
        1: begin
          drained_write(ADDR_FOE_CTRL, 32'(foe_ctrl));
          expect_foe_status();
          frozen_freq = top_model_freq(model, frozen_word);
          for (int w = frozen_word + 1; w < top_model_foe_status(model, 2); w++) begin
            checks++;
            if (top_model_freq(model, w) != frozen_freq)
              fail($sformatf("FOE word %0d uses frequency %0d while frozen at %0d", w,
                             top_model_freq(model, w), frozen_freq));
          end
          $display("%s: frequency held at %0d over FOE words %0d to %0d", name, frozen_freq,
                   frozen_word, top_model_foe_status(model, 2) - 1);
        end
        2: begin
          drained_write(ADDR_CTRL, 32'(ctrl & ~32'h62));
          apb_write(ADDR_FORMAT, 32'(adc_cfg_int("format_code", 0)));
          commit_in_stall();
        end
        default: begin
          drained_write(ADDR_FORMAT, 32'(adc_cfg_int("format", 0)));
          commit_in_stall();
          apb_write(ADDR_CTRL, 32'(ctrl));
        end
      endcase
    end
    run_segment(words - int'(adc_words_sent), gaps, READY_ALWAYS);
  endtask

  // NCO frequency of every FOE word of each checked stretch against the case's expectation
  task automatic check_tracking();
    int stretches;
    int tolerance;
    stretches = adc_cfg_int("track_checks", 0);
    tolerance = adc_cfg_int("track_tol", 0);
    for (int i = 0; i < stretches; i++) begin
      int first;
      int last;
      int expected;
      int slope;
      int worst;
      int worst_word;
      first = adc_cfg_int($sformatf("track_first%0d", i), 0);
      last = adc_cfg_int($sformatf("track_last%0d", i), -1);
      expected = adc_cfg_int($sformatf("track_expect%0d", i), 0);
      slope = adc_cfg_int($sformatf("track_slope%0d", i), 0);
      worst = 0;
      worst_word = first;
      for (int w = first; w <= last; w++) begin
        int freq;
        int deviation;
        freq = top_model_freq(model, w);
        checks++;
        if (freq == 32'sh8000_0000) begin
          fail($sformatf("no frequency of FOE word %0d", w));
          break;
        end
        deviation = freq - (expected + int'((longint'(slope) * (w - first)) / 1000));
        if (deviation < 0) deviation = -deviation;
        if (deviation > worst) begin
          worst = deviation;
          worst_word = w;
        end
      end
      $display("result %s tracking %0d: FOE words %0d to %0d, frequency within %0d LSB (%0.2f MHz) of %0d, worst at word %0d",
               name, i, first, last, worst, real'(worst) * 61440.0 / 16777216.0, expected, worst_word);
      if (worst > tolerance)
        fail($sformatf("tracking stretch %0d: the frequency strays %0d LSB from the expected, %0d allowed", i,
                       worst, tolerance));
    end
  endtask

  // loop cases: blind start, optional decision-directed step on a drained chain, then the figures
  task automatic loops_case(input int tr_start, output real design_snr);
    int words;
    int dd_at;
    int measure_words;
    int format;
    real snr[2];
    int symbol_errors[2];
    int symbols[2];
    int turns[2];
    int distinct[2];
    int expected_restarts;
    int expected_slips;
    int expected_turns;
    int slips_before;
    logic [31:0] data;

    words = adc_cfg_int("words", 0);
    dd_at = adc_cfg_int("dd_at", 0);
    format = adc_cfg_int("format", 0);
    measure_words = adc_cfg_int("measure_words", words / 4);
    expected_restarts = adc_cfg_int("expect_restarts", -1);
    expected_slips = adc_cfg_int("expect_slips", -1);
    expected_turns = adc_cfg_int("expect_turns", -1);

    // a new FORMAT holds LLR_EN low until its token has left, so LLRs start on a drained chain
    start_phase(tr_start);
    segment = 1;
    wait_commit_done(20);
    wait_clocks(800);
    apb_write(ADDR_CTRL, 32'(adc_cfg_int("ctrl", 32'h3E) | 2));
    if (dd_at > 0) begin
      run_segment(dd_at, 20, READY_ALWAYS);
      wait_clocks(800);
      load_registers({case_base, ".regs"}, 3);
      apb_write(ADDR_CTRL, 32'(adc_cfg_int("ctrl_dd", 32'h7E)));
    end

    // the case's slip count covers the words after the tracking step, not the acquisition
    slips_before = top_model_count(model, 1) + top_model_count(model, 2);
    segment = 2;

    // a singular start restarts at the first check, within the case's word count
    if (adc_cfg_int("restart_by", 0) > 0) begin
      run_segment(adc_cfg_int("restart_by", 0) - int'(adc_words_sent), 20, READY_ALWAYS);
      apb_read(ADDR_CNT_CMA_RESTART, data);
      checks++;
      if (data == 0) fail($sformatf("no CMA restart within %0d words", adc_cfg_int("restart_by", 0)));
    end
    tracking_events(words);

    wait_clocks(600);
    for (int which = 0; which <= Q_TR; which++) begin
      checks++;
      if (top_model_pending(model, which) != 0)
        fail($sformatf("model queue %0d still holds %0d entries after the drain", which,
                       top_model_pending(model, which)));
    end

    // the sink stays ready, because the chain model has no output FIFO to overflow
    apb_expect(ADDR_CNT_OVERFLOW, 32'hFFFF_FFFF, 32'h0);
    expect_foe_status();
    check_tracking();
    expect_count(ADDR_CNT_CMA_RESTART, top_model_count(model, 0), expected_restarts, "CMA restart");
    expect_count(ADDR_CNT_SLIP_X, top_model_count(model, 1), -1, "slip X");
    expect_count(ADDR_CNT_SLIP_Y, top_model_count(model, 2), -1, "slip Y");
    if (expected_slips >= 0) begin
      checks++;
      if (top_model_count(model, 1) + top_model_count(model, 2) - slips_before != expected_slips)
        fail($sformatf("%0d slips counted on X and Y after the tracking step, the case expects %0d",
                       top_model_count(model, 1) + top_model_count(model, 2) - slips_before,
                       expected_slips));
    end
    if (adc_cfg_int("min_slips", -1) >= 0) begin
      checks++;
      $display("result %s: %0d slips counted on X and Y after the tracking step", name,
               top_model_count(model, 1) + top_model_count(model, 2) - slips_before);
      if (top_model_count(model, 1) + top_model_count(model, 2) - slips_before < adc_cfg_int("min_slips", -1))
        fail($sformatf("%0d slips counted on X and Y after the tracking step, the case expects at least %0d",
                       top_model_count(model, 1) + top_model_count(model, 2) - slips_before,
                       adc_cfg_int("min_slips", -1)));
    end
    apb_read(ADDR_IRQ_STATUS, data);
    checks++;
    if (data[3] !== (top_model_count(model, 0) != 0) ||
        data[5] !== (top_model_count(model, 1) + top_model_count(model, 2) != 0))
      fail($sformatf("IRQ_STATUS %h against %0d restarts and %0d slips", data,
                     top_model_count(model, 0), top_model_count(model, 1) + top_model_count(model, 2)));

    for (int which = 0; which < 2; which++)
      if (top_model_analyse_any(model, which, words - measure_words - 32, words - 32, format, snr[which],
                                symbol_errors[which], symbols[which], turns[which], distinct[which]) != 0)
        fail("analysis of the output failed");
    $display("result %s: design SNR %0.2f dB, %0d symbol errors in %0d, %0d quarter turns; model SNR %0.2f dB; %s",
             name, snr[0], symbol_errors[0], symbols[0], turns[0], snr[1], float_figure());
    design_snr = snr[0];
    checks++;
    if (snr[0] != snr[1] || symbol_errors[0] != symbol_errors[1] || turns[0] != turns[1])
      fail("design and model figures differ");
    checks++;
    if (distinct[0] == 0) fail("both outputs carry the same polarization");

    // each output against its own sent polarization, when the case gives a limit per output
    for (int pol = 0; pol < 2; pol++) begin
      $display("result %s output %s: sent polarization %s, lag %0d symbols, %0d symbol errors in %0d", name,
               pol ? "Y" : "X", top_model_pol_figure(model, 0, pol, 2) ? "Y" : "X",
               top_model_pol_figure(model, 0, pol, 3), top_model_pol_figure(model, 0, pol, 0),
               top_model_pol_figure(model, 0, pol, 1));
      if (adc_cfg_int("max_ser_ppm_pol", -1) >= 0) begin
        checks++;
        if (top_model_pol_figure(model, 0, pol, 1) == 0 ||
            longint'(top_model_pol_figure(model, 0, pol, 0)) * 1000000 >
            longint'(adc_cfg_int("max_ser_ppm_pol", -1)) * top_model_pol_figure(model, 0, pol, 1))
          fail($sformatf("output %s has %0d symbol errors in %0d against sent polarization %s",
                         pol ? "Y" : "X", top_model_pol_figure(model, 0, pol, 0),
                         top_model_pol_figure(model, 0, pol, 1),
                         top_model_pol_figure(model, 0, pol, 2) ? "Y" : "X"));
      end
    end
    checks++;
    if (snr[0] * 10.0 < real'(adc_cfg_int("min_snr_db10", 100)) ||
        longint'(symbol_errors[0]) * 1000000 > longint'(adc_cfg_int("max_ser_ppm", 1000)) * symbols[0])
      fail($sformatf("SNR %0.2f dB with %0d symbol errors in %0d is below the case's limits", snr[0],
                     symbol_errors[0], symbols[0]));
    if (expected_turns >= 0) begin
      checks++;
      if (turns[0] != expected_turns)
        fail($sformatf("output turned %0d times, the case expects %0d", turns[0], expected_turns));
    end
    judge_latency();
  endtask

  // The reference record runs first and the case record after a reset, each against its own model.
  // Both records carry the same symbols and noise, so the SNR change is that of the rotation alone.
  task automatic jones_case(input int tr_start, input string reference_base);
    string own_base;
    real reference_snr;
    real rotated_snr;
    real change;
    int limit_cdb;

    own_base = case_base;
    open_case(reference_base);
    loops_case(tr_start, reference_snr);

    open_case(own_base);
    model = top_model_new(LANES);
    adc_words_sent = 0;
    accept_cycle.delete();
    accept_segment.delete();
    reset_block(6);
    loops_case(tr_start, rotated_snr);

    change = rotated_snr - reference_snr;
    limit_cdb = adc_cfg_int("jones_limit_cdb", 0);
    $display("jones %s: reference SNR %0.3f dB, rotated SNR %0.3f dB, change %0.3f dB, limit %0.2f dB", name,
             reference_snr, rotated_snr, change, real'(limit_cdb) / 100.0);
    checks++;
    if (limit_cdb <= 0) fail("the case gives no SNR change limit");
    else if (change * 100.0 >= real'(limit_cdb) || change * 100.0 <= -real'(limit_cdb))
      fail($sformatf("the rotation moves the SNR by %0.3f dB", change));
  endtask

  task automatic open_case(input string base);
    case_base = base;
    if (adc_open(base) != 0) $fatal(1, "tb_top: cannot read the case %s", base);
    if (top_model_load_bits(base, adc_cfg_int("bits_per_symbol", 2)) != 0)
      $fatal(1, "tb_top: cannot read %s.bits", base);
  endtask

  // automatic mode, from reset to AUTO with the input still off
  task automatic acq_setup(input bit host_commit);
    logic [31:0] status;
    chain_checks_on = 1'b0;
    tb_acq_pkg::compare_on = 1'b1;
    acq_on = 1'b1;
    model = top_model_new(LANES);
    // +MODEL_AUTO compares every boundary and beat, the model taking each unit's settings from the
    // sequencer model
    if ($test$plusargs("MODEL_AUTO")) begin
      if (GEN_CLOCKS == 0) $fatal(1, "tb_top: no generation time known for LANES = %0d", LANES);
      tb_auto_pkg::top_model_defer(model);
      tb_auto_pkg::auto_model_on = 1'b1;
      boundary_checks_on = 1'b1;
    end
    model_on = 1'b1;
    scoreboard_on = 1'b1;
    reset_block(6);
    wait_clocks(3);
    apb_expect(ADDR_ID, 32'hFFFF_FFFF, RST_ID);
    apb_expect(ADDR_STATUS, 32'hF10, 32'h0);
    load_registers({case_base, ".regs"}, 1);
    if (host_commit) begin
      commit();

      // no word yet, so the stall completes the commit
      do apb_read(ADDR_STATUS, status); while (status[0]);
      top_model_commit_now(model);
    end else begin
      // the case writes RW registers only, so the shadow CD fields still read their reset values
      apb_expect(ADDR_CD_TRIM, 32'h1F, 32'h0);
      apb_expect(ADDR_CD_EDGE, 32'h7FF, 32'(2 * LANES));
      apb_expect(ADDR_CD_ACTIVE, 32'hFFFF, 32'h0);
      apb_expect(ADDR_STATUS, 32'h1, 32'h0);
    end
    apb_write(ADDR_CTRL, 32'h1);
    // the sequencer samples CTRL.AUTO, so a read right behind the write still finds IDLE
    wait_clocks(1);
    apb_expect(ADDR_STATUS, 32'hF10, 32'h100);
    apb_expect(ADDR_CTRL_EFF, 32'h7E, 32'h0);
  endtask

  // traffic without gaps until lock number index shows, or until the word limit
  task automatic acq_until_lock(input int index, input int limit);
    adc_gap_percent = 0;
    ready_mode = READY_ALWAYS;
    adc_on = 1'b1;
    while (lock_beat_cycle.size() <= index && int'(adc_words_sent) < limit) @(negedge clk);
  endtask

  task automatic acq_check_status(input bit locked);
    logic [31:0] data;
    apb_read(ADDR_STATUS, data);
    checks++;
    if (data[4] !== locked || (locked && data[11:8] !== 4'd8))
      fail($sformatf("STATUS %h, expected LOCKED %0b", data, locked));
  endtask

  // bulk plus section sum against the link, and the bit errors of the llrs since the last lock
  task automatic acq_check_result(input int lock);
    logic [31:0] active, secsum, reacq, cost;
    int link, found, tolerance, errors, bits, guess, llr_words, per_word, first;
    real ber, ber_max;

    apb_read(ADDR_CD_ACTIVE, active);
    apb_read(ADDR_CD_SECSUM, secsum);
    apb_read(ADDR_CNT_REACQ, reacq);
    apb_read(ADDR_SCAN_COST, cost);
    link = adc_cfg_int("link", 0);
    tolerance = adc_cfg_int("est_tolerance", 50);
    found = int'($signed(active[15:0])) + int'($signed(secsum[15:0]));
    checks++;
    if (found > link + tolerance || found < link - tolerance)
      fail($sformatf("bulk %0d plus sections %0d is %0d ps/nm, the link has %0d", $signed(active[15:0]),
                     $signed(secsum[15:0]), found, link));

    per_word = LANES * adc_cfg_int("bits_per_symbol", 2);
    llr_words = int'((acq_beats - lock_beat_index[lock]) * 6 * LANES / per_word);
    first = 8;
    // The first llr word left the ingress about one chain latency before its beat. The guess
    // can be some tens of clocks off, so the lag is searched over at least 128 words.
    guess = (lock_beat_words[lock] - (LANES == 256 ? 214 : 200) - 3) * LANES / 2;
    if (top_model_llr_ber(model, int'(lock_beat_index[lock]), first, llr_words, guess,
                          LANES < 32 ? 2048 : 64 * LANES, errors, bits) != 0)
      fail("bit count of the llrs failed");
    ber = bits ? real'(errors) / real'(bits) : 1.0;
    ber_max = real'(adc_cfg_int("ber_max_ppm", 1000)) * 1.0e-6;
    checks++;
    if (bits < 1000 || ber > ber_max)
      fail($sformatf("lock %0d: %0d bit errors in %0d", lock, errors, bits));
    $display("result %s lock %0d: bulk %0d ps/nm, sections %0d ps/nm, scan cost %0d, CNT_REACQ %0d, %0d errors in %0d bits",
             name, lock, $signed(active[15:0]), $signed(secsum[15:0]), cost, reacq, errors, bits);
  endtask

  // a stall in the present sequencer state with a commit pending, which commit_now must end
  task automatic acq_stall_commit(input int state, input int value);
    logic [31:0] status;
    int waited;
    adc_on = 1'b0;
    wait_clocks(2);
    apb_write(ADDR_SEC_BASE + 5 * SEC_STRIDE + 16'(SEC_OFS_SMOOTH), 32'(value));
    commit();
    waited = 0;
    do begin
      apb_read(ADDR_STATUS, status);
      waited += 4;
    end while (status[0] && waited < 70000);
    checks++;
    if (status[0] || !status[5])
      fail($sformatf("state %0d: STATUS %h after a stalled commit, %0d clocks", state, status, waited));
    top_model_commit_now(model);
    $display("stalled commit in state %0d ended after about %0d clocks", state, waited);
  endtask

  // effective SNR of the CPR output over the last measured words, of the design and of the model where it runs
  // in automatic mode
  task automatic acq_figures(input int measure);
    real snr[2];
    int symbol_errors[2];
    int symbols[2];
    int turns[2];
    int distinct[2];
    int sources;
    int last;
    sources = tb_auto_pkg::auto_model_on ? 2 : 1;
    last = top_model_record_words(model, 0);
    if (sources == 2 && top_model_record_words(model, 1) < last) last = top_model_record_words(model, 1);
    last -= 32;
    for (int which = 0; which < sources; which++) begin
      checks++;
      if (top_model_analyse_any(model, which, last - measure, last, adc_cfg_int("format", 0), snr[which],
                                symbol_errors[which], symbols[which], turns[which], distinct[which]) != 0)
        fail("analysis of the output failed");
    end
    if (sources == 1) begin
      $display("result %s: design SNR %0.2f dB, %0d symbol errors in %0d, %0d quarter turns; no model in automatic mode",
               name, snr[0], symbol_errors[0], symbols[0], turns[0]);
      return;
    end
    $display("result %s: design SNR %0.2f dB, %0d symbol errors in %0d, %0d quarter turns; model SNR %0.2f dB",
             name, snr[0], symbol_errors[0], symbols[0], turns[0], snr[1]);
    checks++;
    if (snr[0] != snr[1] || symbol_errors[0] != symbol_errors[1] || turns[0] != turns[1])
      fail("design and model figures differ");
  endtask

  task automatic acq_model_summary();
    int compared;
    int waiting[9];
    compared = tb_auto_pkg::top_model_deferred_count(model, 0);
    for (int which = 0; which < 9; which++) waiting[which] = tb_auto_pkg::top_model_deferred_count(model, which);
    $display("model in automatic mode %s: %0d words and beats compared, %0d differ; still waiting %0d inputs, design words %0d %0d %0d %0d %0d %0d, beats %0d",
             name, compared, waiting[1], waiting[2], waiting[3], waiting[4], waiting[5], waiting[6],
             waiting[7], waiting[8], tb_auto_pkg::top_model_deferred_count(model, 9));
    $display("model in automatic mode %s: compared ing %0d, cdb %0d, dbp %0d, mimo %0d, foe %0d, cpr %0d, beats %0d",
             name, tb_auto_pkg::top_model_deferred_count(model, 10), tb_auto_pkg::top_model_deferred_count(model, 11),
             tb_auto_pkg::top_model_deferred_count(model, 12), tb_auto_pkg::top_model_deferred_count(model, 13),
             tb_auto_pkg::top_model_deferred_count(model, 14), tb_auto_pkg::top_model_deferred_count(model, 15),
             tb_auto_pkg::top_model_deferred_count(model, 16));
    $display("model in automatic mode %s: compared TR_ERR of %0d blocks, %0d loop updates",
             name, tb_auto_pkg::top_model_deferred_count(model, 17), tb_auto_pkg::top_model_deferred_count(model, 18));
    checks += compared;
    if (waiting[1] != 0) fail($sformatf("%0d words or beats differ from the model", waiting[1]));
    checks++;
    if (tb_acq_pkg::pmon_windows_compared == 0) fail("no monitor window compared with the model");
    checks++;
    if (tb_eff_pkg::eff_regs_checks == 0) fail("no clock of the effective fields compared");
    for (int field = 0; field < tb_eff_pkg::EFF_FIELDS; field++) begin
      checks++;
      if (tb_eff_pkg::eff_unit_checks[field] == 0)
        fail($sformatf("effective field %0d not compared at its unit", field));
    end
    for (int which = 10; which <= 18; which++) begin
      checks++;
      if (tb_auto_pkg::top_model_deferred_count(model, which) == 0)
        fail(which <= 16 ? $sformatf("nothing compared with the model at boundary %0d", which - 10) :
             which == 17 ? "no TR_ERR compared with the model" : "no loop update compared with the model");
    end
  endtask

  task automatic run_acquisition();
    string scenario;
    int record_words;
    int measure;
    int target;
    int locks;
    logic [31:0] data;
    bit error;
    bit host_commit;
    int reacq_max;

    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "acquire";
    record_words = adc_cfg_int("words", 0) - 400;
    measure = adc_cfg_int("measure_words", 1500);
    target = adc_cfg_int("target_clocks", 0);
    locks = adc_cfg_int("locks", 1);
    host_commit = adc_cfg_int("host_commit", 1) != 0;
    reacq_max = adc_cfg_int("reacq_max", -1);
    acq_setup(host_commit);

    if (scenario == "format") begin
      // a format commit before lock restarts the sequencer at CMA
      adc_on = 1'b1;
      do apb_read(ADDR_STATUS, data); while (data[11:8] != 4'd4 && int'(adc_words_sent) < record_words);
      adc_on = 1'b0;
      load_registers({case_base, ".regs"}, 2);
      commit();
      wait_generator();
      apb_expect(ADDR_CTRL_EFF, 32'h2, 32'h0);
    end

    if (scenario == "stall") begin
      int states[7] = '{1, 2, 3, 4, 5, 7, 8};
      foreach (states[k]) begin
        adc_on = 1'b1;
        do apb_read(ADDR_STATUS, data); while (data[11:8] != 4'(states[k]) && int'(adc_words_sent) < record_words);
        acq_stall_commit(states[k], 16 * k + 1);
      end
    end

    acq_until_lock(0, record_words - measure);
    checks++;
    if (lock_beat_cycle.size() == 0) begin
      fail($sformatf("no lock within %0d words", int'(adc_words_sent)));
    end else begin
      longint clocks;
      clocks = lock_beat_cycle[0] - first_word_cycle;
      $display("acquisition %s: %0d clocks from the first valid word to the first LLR beat (target %0d)", name,
               clocks, target);
      if (lock_beat_user[0][1:0] != adc_cfg_int("format", 0))
        fail($sformatf("first beat TUSER %0d", lock_beat_user[0]));
      if (target > 0 && clocks > target)
        fail($sformatf("acquisition took %0d clocks, the target is %0d", clocks, target));
    end

    // loss and reacquisition: later locks come after the bursts of the case
    for (int lock = 1; lock < locks; lock++) begin
      if (scenario == "commit_reacq" && lock == 1) begin
        do apb_read(ADDR_STATUS, data); while (data[4] && int'(adc_words_sent) < record_words);
        adc_on = 1'b0;
        load_registers({case_base, ".regs"}, 2);
        commit();
        wait_generator();
        apb_expect(ADDR_STATUS, 32'h1, 32'h1);
      end
      // a commit under traffic late in the scan, so that the bank request finds it in flight
      if (scenario == "commit_scan" && lock == 1) begin
        logic [31:0] unused;
        logic error;
        int scan_entry;
        do apb_read(ADDR_STATUS, data); while (data[4] && int'(adc_words_sent) < record_words);
        do apb_read(ADDR_STATUS, data); while (data[11:8] != 4'd2 && int'(adc_words_sent) < record_words);
        scan_entry = int'(adc_words_sent);
        while (int'(adc_words_sent) < scan_entry + adc_cfg_int("commit_after", 0)) @(negedge clk);
        load_registers({case_base, ".regs"}, 2);
        apb_transfer(1'b1, ADDR_COMMIT, 32'h1, 4'hF, unused, error);
        checks++;
        if (error) fail("COMMIT refused in CD_SCAN");
        else model_commit();
        apb_read(ADDR_STATUS, data);
        $display("acquisition %s: commit in sequencer state %0d at word %0d", name, data[11:8],
                 adc_words_sent);
        do apb_read(ADDR_STATUS, data); while (data[0] && int'(adc_words_sent) < record_words);
        $display("acquisition %s: commit done in sequencer state %0d at word %0d", name, data[11:8],
                 adc_words_sent);
      end
      acq_until_lock(lock, record_words - measure);
      checks++;
      if (lock_beat_cycle.size() <= lock)
        fail($sformatf("lock %0d not reached within %0d words", lock, int'(adc_words_sent)));
      else
        $display("acquisition %s: lock %0d at clock %0d", name, lock, lock_beat_cycle[lock] - first_word_cycle);
    end

    // a section added while locked: the bulk follows the estimate and the lock holds
    if (scenario == "section_change") begin
      logic [31:0] active, secsum;
      int expected;
      run_segment(measure, 0, READY_ALWAYS);
      load_registers({case_base, ".regs"}, 2);
      commit();
      wait_generator();
      wait_commit_done(0);
      apb_read(ADDR_CD_ACTIVE, active);
      apb_read(ADDR_CD_SECSUM, secsum);
      expected = tb_acq_pkg::scan_model_estimate - adc_cfg_int("new_secsum", 0);
      checks++;
      if (int'($signed(active[15:0])) != expected)
        fail($sformatf("CD_ACTIVE %0d after the section commit, expected %0d", $signed(active[15:0]),
                       expected));
      acq_check_status(1'b1);
      apb_expect(ADDR_CNT_REACQ, 32'hFFFF_FFFF, 32'h0);
    end

    // llrs of the last lock, then the status while the input still runs
    run_segment(measure, 0, READY_ALWAYS);
    adc_on = 1'b1;
    acq_check_status(1'b1);
    apb_read(ADDR_IRQ_STATUS, data);
    checks++;
    if (!data[6] || (locks > 1 && !data[1]))
      fail($sformatf("IRQ_STATUS %h after %0d locks", data, locks));
    if (scenario == "los") begin
      checks++;
      if (!data[2]) fail("no loss of signal was flagged");
    end
    if (!host_commit) begin
      checks++;
      if (data[IRQ_COMMIT_DONE_BIT]) fail($sformatf("IRQ_STATUS %h: a commit completed in a case without one", data));
    end
    if (reacq_max >= 0) begin
      apb_read(ADDR_CNT_REACQ, data);
      checks++;
      if (data > 32'(reacq_max)) fail($sformatf("CNT_REACQ %0d, the case allows %0d", data, reacq_max));
    end
    if (scenario == "format") begin
      // a format change while LLRs are on is refused
      apb_write(ADDR_FORMAT, 32'((adc_cfg_int("format", 0) + 1) % 3));
      apb_write(ADDR_COMMIT, 32'h1, 1'b1);
      apb_write(ADDR_FORMAT, 32'(adc_cfg_int("format", 0)));
    end
    adc_on = 1'b0;
    if (lock_beat_cycle.size() > 0) acq_check_result(lock_beat_cycle.size() - 1);
    acq_figures(measure);
    checks++;
    if (lock_beat_cycle.size() != locks)
      fail($sformatf("%0d locks, the case expects %0d", lock_beat_cycle.size(), locks));
  endtask

  // every register of the map read after reset against the reset values of the specification, then each
  // reset value written back and the map read again
  longint regmap_start;

  task automatic regmap_pass(input string path, input bit write);
    int file;
    int address;
    int mask;
    int value;
    int rule;
    int count;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_top: cannot open %s", path);
    count = 0;
    while ($fscanf(file, "%h %h %h %d", address, mask, value, rule) == 4) begin
      // STATUS.STALL is set once STALL_CLOCKS (1,024 after reset) clocks have passed without a word,
      // which a pass of two-wait-state accesses reaches, and is left open near that clock
      if (!write && address == int'(ADDR_STATUS)) begin
        if (cycle - regmap_start >= 1100) value |= 1 << STATUS_STALL_BIT;
        else if (cycle - regmap_start > 1000) mask &= ~(1 << STATUS_STALL_BIT);
      end
      if (!write) apb_expect(16'(address), 32'(mask), 32'(value));
      else if (rule == 1) apb_write(16'(address), 32'(value));
      else if (rule == 2) apb_write(16'(address), 32'(value), 1'b1);
      count++;
    end
    $fclose(file);
    if (count == 0) fail($sformatf("no register in %s", path));
  endtask

  task automatic regmap_case(input string path);
    model = top_model_new(LANES);
    reset_block(6);
    regmap_start = cycle;
    wait_clocks(3);
    regmap_pass(path, 1'b0);
    regmap_pass(path, 1'b1);
    regmap_pass(path, 1'b0);
  endtask

  // Section changes committed as the input stops, each input stall ending the commit through
  // commit_now and the input resuming at once. The pause before the change grows by a clock at each
  // commit, so that commit_now meets the last blocks of the timing detector at every distance.
  task automatic stall_section_commits(input int count);
    localparam logic [15:0] SEC0_DISP = ADDR_SEC_BASE + 16'(SEC_OFS_DISP);
    logic [31:0] status;
    logic [31:0] disp;
    longint accepted;
    int pulses;
    pulses = dut.u_mon.commit_now_count;
    apb_read(SEC0_DISP, disp);
    apb_write(ADDR_STALL_CLOCKS, 32'd2);
    for (int k = 0; k < count; k++) begin
      adc_on = 1'b0;
      wait_clocks(k % 16);
      apb_write(SEC0_DISP, 32'(16'(int'($signed(disp[15:0])) + (k % 2 ? 0 : 40))));
      commit();
      accepted = cycle;
      do apb_read(ADDR_STATUS, status); while (status[STATUS_COMMIT_BUSY_BIT] && cycle < accepted + 200);
      checks++;
      if (status[STATUS_COMMIT_BUSY_BIT] || dut.u_mon.commit_now_count != pulses + k + 1)
        fail($sformatf("stall %0d: STATUS %h, %0d commit_now pulses", k, status,
                       dut.u_mon.commit_now_count - pulses));
      if (top_model_commit_now_blocks(model, dut.u_mon.commit_now_blocks) != 0)
        fail($sformatf("stall %0d: the model cannot redo %0d blocks", k, dut.u_mon.commit_now_blocks));
      $display("%s: stalled section commit %0d done %0d clocks after COMMIT, %0d blocks behind commit_now",
               name, k, cycle - accepted, dut.u_mon.commit_now_blocks);
      run_segment(300, 0, READY_RANDOM);
    end
    apb_write(ADDR_STALL_CLOCKS, 32'hFFFF);
  endtask

  initial begin
    string reference_base;
    real snr_design;
    int words;
    int phase_a_words;
    int tr_start;
    int swap_at;
    int swaps;
    int swap_gap;
    int stall_sections;
    string reset_first;

    if (!$value$plusargs("NAME=%s", name)) name = "top_qpsk";
    bench = name;
    if (!$value$plusargs("CASE=%s", case_base)) case_base = {"build/cases/top/", name};
    if ($test$plusargs("REGMAP")) begin
      regmap_case(case_base);
      finish_run(name);
    end
    if (adc_open(case_base) != 0) $fatal(1, "tb_top: cannot read the case %s", case_base);
    if (adc_cfg_int("lanes", 0) != LANES)
      $fatal(
          1,
          "tb_top: case %s is for LANES = %0d, built with %0d",
          case_base,
          adc_cfg_int(
              "lanes", 0
          ),
          LANES
      );
    if (top_model_load_bits(case_base, adc_cfg_int("bits_per_symbol", 2)) != 0)
      $fatal(1, "tb_top: cannot read %s.bits", case_base);
    dropped_beats = 0;
    sparse_sink = 1'b0;
    acq_on = 1'b0;
    first_word_cycle = -1;
    acq_beats = 0;
    // every sink pattern keeps the duty that the interface asks of the format
    ready_period = 3;
    ready_high = adc_cfg_int("bits_per_symbol", 2) / 2;
    if ($test$plusargs("ACQ")) begin
      watchdog_limit = 64'(adc_cfg_int("words", 0)) * 3 + 200000;
      run_acquisition();
      if (tb_auto_pkg::auto_model_on) acq_model_summary();
      finish_run(name);
    end
    words = adc_cfg_int("words", 0);
    phase_a_words = adc_cfg_int("reset_words", 400);
    tr_start = adc_cfg_int("tr_start", 32'h6000);
    watchdog_limit = 64'(words + phase_a_words) * 4 + 200000;
    latency_min = 64'h7FFF_FFFF;
    latency_max = 0;
    latency_samples = 0;
    model = top_model_new(LANES);
    model_on = 1'b1;

    scoreboard_on = 1'b1;
    flow_checks_on = 1'b1;
    reset_block(6);
    if ($value$plusargs("REFERENCE=%s", reference_base)) begin
      watchdog_limit = 2 * watchdog_limit;
      jones_case(tr_start, reference_base);
      finish_run(name);
    end
    if (adc_cfg_int("loops", 0) != 0) begin
      loops_case(tr_start, snr_design);
      finish_run(name);
    end
    start_phase(tr_start);
    segment = 0;
    run_segment(phase_a_words, 30, READY_RANDOM);
    if ($value$plusargs("RESET_FIRST=%s", reset_first)) begin
      reset_first_clock(reset_first == "busy" || reset_first == "commit_busy",
                        reset_first == "commit_idle" || reset_first == "commit_busy");
      finish_run(name);
    end
    reset_in_traffic(1'b1);
    if (adc_cfg_int("reset_idle", 0) != 0) reset_in_traffic(1'b0);

    // the case proper
    adc_words_sent = 0;
    clipped_samples = 0;
    start_phase(tr_start);
    swap_at = words / 3;
    segment = 1;
    run_segment(swap_at, 30, READY_RANDOM);

    // decision-directed step with tracking, on a drained chain before the first swap
    if (adc_cfg_int("swap_dd", 0) != 0) begin
      wait_clocks(800);
      load_registers({case_base, ".regs"}, 3);
      apb_write(ADDR_CTRL, 32'(adc_cfg_int("ctrl_dd", 32'h7E)));
    end

    // new banks for the bulk filter and the sections under traffic, alternating between the two plans
    swaps = adc_cfg_int("swaps", 1);
    swap_gap = adc_cfg_int("swap_gap", 30);
    for (int swap = 0; swap < swaps; swap++) begin
      wait_commit_done(swap_gap);
      load_registers({case_base, ".regs"}, (swap % 2 == 0) ? 2 : 1);
      commit();
      wait_generator();
      run_segment(words / (6 * swaps), 15, READY_RANDOM);
    end
    if ($value$plusargs("STALL_SECTIONS=%d", stall_sections))
      stall_section_commits(stall_sections);

    segment = 2;
    run_segment(words / 6, 0, READY_ALWAYS);
    wait_clocks(500);

    // the sink at the smallest duty the format allows, or sparse for the overflow count
    segment = 3;
    sparse_sink = adc_cfg_int("ready_test", 0) != 0;
    if (sparse_sink) begin
      ready_percent = 40;
      apb_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_OVERFLOW_BIT);
      irq_watch = 1'b1;
      run_segment(words / 6, 0, READY_SPARSE);
    end else begin
      run_segment(words / 6, 0, READY_DUTY);
    end
    segment = 4;
    run_segment(words - int'(adc_words_sent), 10, READY_RANDOM);

    report_and_check();
    finish_run(name);
  end

`ifndef LDB_NETLIST
  bind ldb_rst_sync ldb_rst_chk #(
      .COPIES(COPIES),
      .DEPTH (DEPTH)
  ) u_rst_chk (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );
`endif

endmodule
