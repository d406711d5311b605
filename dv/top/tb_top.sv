module tb_top;

  import tb_top_pkg::*;

  parameter int LANES = 16;

  localparam int ADC_W = 8 * LANES;
  localparam int BEAT_W = 30 * LANES;

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_PARAMS = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0014;
  localparam logic [15:0] A_STALL_CLOCKS = 16'h001C;
  localparam logic [15:0] A_CTRL_EFF = 16'h0020;
  localparam logic [15:0] A_CNT_CLIP = 16'h0080;
  localparam logic [15:0] A_CNT_OVERFLOW = 16'h0090;
  localparam logic [15:0] A_CNT_PARTIAL = 16'h0094;
  localparam logic [15:0] A_CNT_CMA_RESTART = 16'h009C;
  localparam logic [15:0] A_CNT_SLIP_X = 16'h00A0;
  localparam logic [15:0] A_CNT_SLIP_Y = 16'h00A4;
  localparam logic [15:0] A_CNT_REACQ = 16'h0098;
  localparam logic [15:0] A_ING_LOS = 16'h0108;
  localparam logic [15:0] A_CD_ACTIVE = 16'h0210;
  localparam logic [15:0] A_CD_SECSUM = 16'h0214;
  localparam logic [15:0] A_SCAN_COST = 16'h024C;
  localparam logic [15:0] A_SEC_SMOOTH_5 = 16'h068C;
  localparam logic [15:0] A_TR_PHASE = 16'h0224;
  localparam logic [15:0] A_MIMO_CTRL = 16'h0800;
  localparam logic [15:0] A_FOE_FREQ = 16'h0904;
  localparam logic [15:0] A_CPR_WIN = 16'h0A00;
  localparam logic [15:0] A_FORMAT = 16'h0B00;
  localparam logic [15:0] A_UNMAPPED = 16'h3000;

  localparam logic [31:0] BLOCK_ID = 32'h4C44_4250;

  // sink patterns
  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_MIN_DUTY = 2;

  logic clk;
  logic rst_n;
  logic adc_valid;
  logic [ADC_W-1:0] adc_xi;
  logic [ADC_W-1:0] adc_xq;
  logic [ADC_W-1:0] adc_yi;
  logic [ADC_W-1:0] adc_yq;
  wire [15:0] tr_phase;
  wire tr_valid;
  wire m_axis_tvalid;
  logic m_axis_tready;
  wire [BEAT_W-1:0] m_axis_tdata;
  wire [2:0] m_axis_tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // test state
  string name;
  string case_base;
  longint cycle;
  longint watchdog_limit;
  bit traffic_on;
  bit model_on;
  int gap_percent;
  int ready_mode;
  int ready_low_run;
  int words_sent;
  int segment;
  longint clipped_samples;
  longint beats_taken;
  longint accept_cycle[$];
  int accept_segment[$];
  longint latency_min;
  longint latency_max;
  longint segment_clocks;
  longint segment_beats;
  longint segment_words;
  bit acq_on;
  longint first_word_cycle;
  longint lock_beat_cycle[$];
  longint lock_beat_index[$];
  int lock_beat_words[$];
  int lock_beat_user[$];
  longint acq_beats;

  task automatic clear_state();
    watchdog_limit = 64'd1000000;
    checks = 0;
    errors = 0;
    scoreboard_on = 1'b0;
    tr_write_pending = 1'b0;
    cycle = 0;
    traffic_on = 1'b0;
    model_on = 1'b0;
    gap_percent = 0;
    ready_mode = READY_ALWAYS;
    ready_low_run = 0;
    words_sent = 0;
    segment = 0;
    clipped_samples = 0;
    beats_taken = 0;
    segment_clocks = 0;
    segment_beats = 0;
    segment_words = 0;
    acq_on = 1'b0;
    first_word_cycle = -1;
    acq_beats = 0;
    clk = 1'b0;
    rst_n = 1'b1;
    adc_valid = 1'b0;
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
    m_axis_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endtask

  always #1.0416 clk = ~clk;

  ldb_top #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .tr_phase     (tr_phase),
      .tr_valid     (tr_valid),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // a synchronizer that powers up at zero gives the registers no reset edge, so
  // they clear only at the first clock, which the checkers therefore skip
  logic checker_clk;
  logic checkers_on;

  initial begin
    checkers_on = 1'b0;
    @(posedge clk);
    @(negedge clk);
    checkers_on = 1'b1;
  end

  assign checker_clk = clk & checkers_on;

  ldb_apb_chk u_apb_chk (
      .clk    (checker_clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  ldb_axis_chk #(
      .DATA_W(BEAT_W),
      .USER_W(3)
  ) u_axis_chk (
      .clk   (checker_clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "tb_top: watchdog after %0d clocks", cycle);
  end

  // adc driver
  always @(negedge clk) begin
    bit [ADC_BUS_MAX-1:0] xi, xq, yi, yq;
    bit send;
    send = traffic_on && ($urandom_range(99) >= gap_percent);
    if (traffic_on && segment == 2) begin
      segment_clocks++;
      if (send) segment_words++;
    end
    if (send) begin
      adc_next(int'(tr_phase), xi, xq, yi, yq);
      adc_xi <= xi[ADC_W-1:0];
      adc_xq <= xq[ADC_W-1:0];
      adc_yi <= yi[ADC_W-1:0];
      adc_yq <= yq[ADC_W-1:0];
      adc_valid <= 1'b1;
      if (first_word_cycle < 0) first_word_cycle = cycle + 1;
      words_sent++;
      if (model_on && rst_n) begin
        int beats;
        clipped_samples += 64'(count_clipped(xi, xq, yi, yq));
        beats = top_model_step(model, xi, xq, yi, yq);
        for (int b = 0; b < beats; b++) begin
          accept_cycle.push_back(cycle + 1);
          accept_segment.push_back(segment);
        end
      end
    end else begin
      adc_valid <= 1'b0;
    end
  end

  function automatic int count_clipped(
      input bit [ADC_BUS_MAX-1:0] xi, input bit [ADC_BUS_MAX-1:0] xq,
      input bit [ADC_BUS_MAX-1:0] yi, input bit [ADC_BUS_MAX-1:0] yq);
    int count = 0;
    for (int l = 0; l < LANES; l++) begin
      if (xi[8*l+:8] == 8'h7F || xi[8*l+:8] == 8'h80) count++;
      if (xq[8*l+:8] == 8'h7F || xq[8*l+:8] == 8'h80) count++;
      if (yi[8*l+:8] == 8'h7F || yi[8*l+:8] == 8'h80) count++;
      if (yq[8*l+:8] == 8'h7F || yq[8*l+:8] == 8'h80) count++;
    end
    return count;
  endfunction

  // sink, never more than two clocks without TREADY
  always @(negedge clk) begin
    bit ready;
    case (ready_mode)
      READY_ALWAYS: ready = 1'b1;
      READY_MIN_DUTY: ready = (cycle % 3) == 0;
      default: ready = ($urandom_range(1) == 1) || (ready_low_run >= 2);
    endcase
    ready_low_run = ready ? 0 : ready_low_run + 1;
    m_axis_tready <= ready;
  end

  always @(posedge clk) begin
    if (scoreboard_on && chain_checks_on && rst_n && m_axis_tvalid && m_axis_tready) begin
      if (top_model_check_beat(model, BEAT_BUS_MAX'(m_axis_tdata), int'(m_axis_tuser)) != 0)
        fail($sformatf("beat %0d: %s", beats_taken, top_model_message(model)));
      checks++;
      beats_taken++;
      if (segment == 2) segment_beats++;
      if (accept_cycle.size() == 0) begin
        fail("beat with no accepted word behind it");
      end else begin
        longint entered;
        int from_segment;
        entered = accept_cycle.pop_front();
        from_segment = accept_segment.pop_front();
        // the word was taken at the edge ending clock entered, the beat at this edge
        if (from_segment == 2 && ready_mode == READY_ALWAYS) begin
          if (cycle + 1 - entered < latency_min) latency_min = cycle + 1 - entered;
          if (cycle + 1 - entered > latency_max) latency_max = cycle + 1 - entered;
        end
      end
    end
  end

  // automatic mode: beats are kept for the bit count, and each beat marked first starts a lock
  always @(posedge clk) begin
    if (acq_on && rst_n && m_axis_tvalid && m_axis_tready) begin
      top_model_record_beat(model, BEAT_BUS_MAX'(m_axis_tdata));
      if (m_axis_tuser[2]) begin
        lock_beat_cycle.push_back(cycle + 1);
        lock_beat_index.push_back(acq_beats);
        lock_beat_words.push_back(words_sent);
        lock_beat_user.push_back(int'(m_axis_tuser));
      end
      acq_beats++;
    end
  end

  // apb driver
  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output bit error);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : 32'h0;
    pstrb <= write ? 4'hF : 4'h0;
    pprot <= 3'(($urandom_range(7)));
    @(negedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, address, data, unused, error);
    checks++;
    if (error !== expect_error)
      fail($sformatf("write %h to %h: PSLVERR %0b, expected %0b", data, address, error, expect_error
           ));
    if (!error) top_model_write(model, int'(address), int'(data));
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb_access(1'b0, address, 32'h0, data, error);
    checks++;
    if (error !== expect_error)
      fail($sformatf("read of %h: PSLVERR %0b, expected %0b", address, error, expect_error));
    if ($isunknown(data)) fail($sformatf("read of %h returned unknown bits", address));
  endtask

  task automatic apb_expect(input logic [15:0] address, input logic [31:0] mask,
                            input logic [31:0] value);
    logic [31:0] data;
    apb_read(address, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("register %h reads %h, expected %h under mask %h", address, data, value, mask
           ));
  endtask

  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_words(input int count, input int gaps, input int ready);
    int target;
    gap_percent = gaps;
    ready_mode = ready;
    target = words_sent + count;
    traffic_on = 1'b1;
    while (words_sent < target) @(negedge clk);
    traffic_on = 1'b0;
  endtask

  task automatic wait_generator();
    logic [31:0] status;
    wait_clocks(4);
    do apb_read(A_STATUS, status); while (status[1]);
  endtask

  // register plan of the case, lines "phase address data"
  task automatic load_registers(input int phase);
    int file;
    int line_phase;
    int address;
    int data;
    file = $fopen({case_base, ".regs"}, "r");
    if (file == 0) $fatal(1, "tb_top: cannot open %s.regs", case_base);
    while ($fscanf(
        file, "%d %h %h", line_phase, address, data
    ) == 3)
      if (line_phase == phase) apb_write(16'(address), 32'(data));
    $fclose(file);
  endtask

  task automatic commit();
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, A_COMMIT, 32'h1, unused, error);
    checks++;
    if (error) fail("COMMIT refused");
    else top_model_commit(model);
  endtask

  // the token leaves the packer only while words flow behind it
  task automatic wait_commit_done(input int gaps);
    logic [31:0] status;
    gap_percent = gaps;
    traffic_on  = 1'b1;
    do apb_read(A_STATUS, status); while (status[0]);
    traffic_on = 1'b0;
  endtask

  // everything before the first word, so direct settings need no alignment with the words
  task automatic start_phase(input int tr_start);
    logic [31:0] data;
    int ctrl;
    ctrl = adc_cfg_int("ctrl", 32'h3E);
    // the set-up takes several hundred clocks without a word, which must not count as a stall
    apb_write(A_STALL_CLOCKS, 32'hFFFF);
    apb_expect(A_ID, 32'hFFFF_FFFF, BLOCK_ID);
    apb_expect(A_PARAMS, 32'h0000_01FF, 32'(LANES));
    load_registers(1);

    tr_write_value   = tr_start;
    tr_write_pending = 1'b1;
    apb_write(A_TR_PHASE, 32'(tr_start));
    wait_clocks(2);
    if (tr_write_pending) fail("no tr_valid after the TR_PHASE write");
    tr_write_pending = 1'b0;

    // the taps start from the centre spike that reset loads, so INIT is optional
    apb_write(A_FOE_FREQ, 32'h0);
    if (adc_cfg_int("mimo_init", 0) != 0) begin
      apb_read(A_MIMO_CTRL, data);
      apb_write(A_MIMO_CTRL, data | 32'h100);
    end
    commit();

    // requests that meet a pending commit
    apb_write(A_CPR_WIN, 32'h7, 1'b1);
    apb_write(A_COMMIT, 32'h1, 1'b1);
    apb_write(A_FORMAT, 32'h3, 1'b1);
    apb_write(A_ID, 32'h0, 1'b1);
    apb_write(A_UNMAPPED, 32'h0, 1'b1);
    apb_read(A_UNMAPPED, data, 1'b1);
    apb_expect(A_STATUS, 32'h1, 32'h1);
    wait_generator();

    // llr, timing, frequency and phase loops on, cma
    apb_write(A_CTRL, 32'(ctrl));
    apb_expect(A_CTRL_EFF, 32'h7E, 32'(ctrl));
  endtask

  task automatic reset_in_traffic();
    int waited;
    traffic_on  = 1'b1;
    gap_percent = 20;
    wait_clocks(3);

    // assert the reset while a beat is offered, which must be withdrawn at once
    ready_mode = READY_MIN_DUTY;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!m_axis_tvalid && waited < 2000);
    if (!m_axis_tvalid) fail("no beat was offered before the reset");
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
    traffic_on = 1'b0;
    @(negedge clk);
    top_model_reset(model);
    adc_restart();
    accept_cycle.delete();
    accept_segment.delete();

    // a read held in its access phase across the release completes in the first clock after it
    psel   <= 1'b1;
    paddr  <= A_ID;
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
    // two synchronizer clocks, then the first clock out of reset
    checks++;
    if (waited != 3 || !pready)
      fail($sformatf("first access after the release took %0d clocks", waited));
    else if (prdata !== BLOCK_ID || pslverr !== 1'b0)
      fail($sformatf("first access after reset: %h PSLVERR %b", prdata, pslverr));
    if (tr_phase !== 16'h0) fail($sformatf("tr_phase %h after reset", tr_phase));
    $display("reset release: first access completed %0d clocks after rst_n rose", waited);
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    model_on = 1'b1;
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

    apb_expect(A_CNT_OVERFLOW, 32'hFFFF_FFFF, 32'h0);
    apb_expect(A_CNT_PARTIAL, 32'hFFFF_FFFF, 32'h0);
    apb_expect(A_STATUS, 32'h1, 32'h0);
    apb_expect(A_IRQ_STATUS, 32'h100, 32'h100);
    clip_count = 0;
    for (int lane = 0; lane < 4; lane++) begin
      apb_read(A_CNT_CLIP + 16'(4 * lane), data);
      clip_count += 64'(data);
    end
    checks++;
    if (clip_count != clipped_samples)
      fail($sformatf(
           "clip counters sum to %0d, the accepted words hold %0d", clip_count, clipped_samples));

    total_words = adc_cfg_int("words", 0);
    measure_words = adc_cfg_int("measure_words", total_words / 4);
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

    $display("result %s: design SNR %0.2f dB, BER %0d/%0d; model SNR %0.2f dB, BER %0d/%0d", name,
             snr_design, err_design, bits_design, snr_model, err_model, bits_model);
    $display(
        "result %s: latency ADC word to TVALID %0d..%0d clocks; %0d words in %0d clocks, %0d beats taken",
        name, latency_min, latency_max, segment_words, segment_clocks, segment_beats);
    checks++;
    if (snr_design != snr_model || err_design != err_model) fail("design and model figures differ");
    if (snr_design < 10.0 || err_design * 1000 > bits_design)
      fail($sformatf(
           "chain did not converge: SNR %0.2f dB, %0d errors in %0d bits",
           snr_design,
           err_design,
           bits_design
           ));
    // a beat that ends on the second word of a bulk cd block leaves one clock later
    if (latency_max - latency_min > 1) fail("latency varies by more than the block parity");
  endtask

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

  // loop cases: blind start, optional decision-directed step on a drained chain, then the figures
  task automatic loops_case(input int tr_start);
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
    apb_write(A_CTRL, 32'(adc_cfg_int("ctrl", 32'h3E) | 2));
    if (dd_at > 0) begin
      run_words(dd_at, 20, READY_ALWAYS);
      wait_clocks(800);
      load_registers(3);
      apb_write(A_CTRL, 32'(adc_cfg_int("ctrl_dd", 32'h7E)));
    end
    segment = 2;
    run_words(words - words_sent, 20, READY_ALWAYS);

    wait_clocks(600);
    for (int which = 0; which <= Q_TR; which++) begin
      checks++;
      if (top_model_pending(model, which) != 0)
        fail($sformatf("model queue %0d still holds %0d entries after the drain", which,
                       top_model_pending(model, which)));
    end

    // the sink stays ready, because the chain model has no output FIFO to overflow
    apb_expect(A_CNT_OVERFLOW, 32'hFFFF_FFFF, 32'h0);
    expect_count(A_CNT_CMA_RESTART, top_model_count(model, 0), expected_restarts, "CMA restart");
    expect_count(A_CNT_SLIP_X, top_model_count(model, 1), -1, "slip X");
    expect_count(A_CNT_SLIP_Y, top_model_count(model, 2), -1, "slip Y");
    if (expected_slips >= 0) begin
      checks++;
      if (top_model_count(model, 1) + top_model_count(model, 2) != expected_slips)
        fail($sformatf("%0d slips counted on X and Y, the case expects %0d",
                       top_model_count(model, 1) + top_model_count(model, 2), expected_slips));
    end
    apb_read(A_IRQ_STATUS, data);
    checks++;
    if (data[3] !== (top_model_count(model, 0) != 0) ||
        data[5] !== (top_model_count(model, 1) + top_model_count(model, 2) != 0))
      fail($sformatf("IRQ_STATUS %h against %0d restarts and %0d slips", data,
                     top_model_count(model, 0), top_model_count(model, 1) + top_model_count(model, 2)));

    for (int which = 0; which < 2; which++)
      if (top_model_analyse_any(model, which, words - measure_words - 32, words - 32, format, snr[which],
                                symbol_errors[which], symbols[which], turns[which], distinct[which]) != 0)
        fail("analysis of the output failed");
    $display("result %s: design SNR %0.2f dB, %0d symbol errors in %0d, %0d quarter turns; model SNR %0.2f dB",
             name, snr[0], symbol_errors[0], symbols[0], turns[0], snr[1]);
    checks++;
    if (snr[0] != snr[1] || symbol_errors[0] != symbol_errors[1] || turns[0] != turns[1])
      fail("design and model figures differ");
    checks++;
    if (distinct[0] == 0) fail("both outputs carry the same polarization");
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
  endtask

  // automatic mode, from reset to AUTO with the input still off
  task automatic acq_setup();
    logic [31:0] status;
    chain_checks_on = 1'b0;
    tb_acq_pkg::compare_on = 1'b1;
    acq_on = 1'b1;
    model = top_model_new(LANES);
    model_on = 1'b1;
    #0.1 rst_n = 1'b0;
    scoreboard_on = 1'b1;
    wait_clocks(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_clocks(3);
    apb_expect(A_ID, 32'hFFFF_FFFF, BLOCK_ID);
    apb_expect(A_STATUS, 32'hF10, 32'h0);
    load_registers(1);
    commit();

    // no word yet, so the stall completes the commit
    do apb_read(A_STATUS, status); while (status[0]);
    top_model_commit_now(model);
    apb_write(A_CTRL, 32'h1);
    apb_expect(A_STATUS, 32'hF10, 32'h100);
    apb_expect(A_CTRL_EFF, 32'h7E, 32'h0);
  endtask

  // traffic without gaps until lock number index shows, or until the word limit
  task automatic acq_until_lock(input int index, input int limit);
    gap_percent = 0;
    ready_mode = READY_ALWAYS;
    traffic_on = 1'b1;
    while (lock_beat_cycle.size() <= index && words_sent < limit) @(negedge clk);
  endtask

  task automatic acq_check_status(input bit locked);
    logic [31:0] data;
    apb_read(A_STATUS, data);
    checks++;
    if (data[4] !== locked || (locked && data[11:8] !== 4'd8))
      fail($sformatf("STATUS %h, expected LOCKED %0b", data, locked));
  endtask

  // bulk plus section sum against the link, and the bit errors of the llrs since the last lock
  task automatic acq_check_result(input int lock);
    logic [31:0] active, secsum, reacq, cost;
    int link, found, tolerance, errors, bits, guess, llr_words, per_word, first;
    real ber, ber_max;

    apb_read(A_CD_ACTIVE, active);
    apb_read(A_CD_SECSUM, secsum);
    apb_read(A_CNT_REACQ, reacq);
    apb_read(A_SCAN_COST, cost);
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
    // the first llr word left the ingress about one chain latency before its beat
    guess = (lock_beat_words[lock] - (LANES == 256 ? 214 : 200) - 3) * LANES / 2;
    if (top_model_llr_ber(model, int'(lock_beat_index[lock]), first, llr_words, guess,
                          LANES < 256 ? 2048 : 8 * LANES, errors, bits) != 0)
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
    traffic_on = 1'b0;
    wait_clocks(2);
    apb_write(A_SEC_SMOOTH_5, 32'(value));
    commit();
    waited = 0;
    do begin
      apb_read(A_STATUS, status);
      waited += 4;
    end while (status[0] && waited < 70000);
    checks++;
    if (status[0] || !status[5])
      fail($sformatf("state %0d: STATUS %h after a stalled commit, %0d clocks", state, status, waited));
    top_model_commit_now(model);
    $display("stalled commit in state %0d ended after about %0d clocks", state, waited);
  endtask

  task automatic run_acquisition();
    string scenario;
    int record_words;
    int measure;
    int target;
    int locks;
    logic [31:0] data;
    bit error;

    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "acquire";
    record_words = adc_cfg_int("words", 0) - 400;
    measure = adc_cfg_int("measure_words", 1500);
    target = adc_cfg_int("target_clocks", 0);
    locks = adc_cfg_int("locks", 1);
    acq_setup();

    if (scenario == "format") begin
      // a format commit before lock restarts the sequencer at CMA
      traffic_on = 1'b1;
      do apb_read(A_STATUS, data); while (data[11:8] != 4'd4 && words_sent < record_words);
      traffic_on = 1'b0;
      load_registers(2);
      commit();
      wait_generator();
      apb_expect(A_CTRL_EFF, 32'h2, 32'h0);
    end

    if (scenario == "stall") begin
      int states[7] = '{1, 2, 3, 4, 5, 7, 8};
      foreach (states[k]) begin
        traffic_on = 1'b1;
        do apb_read(A_STATUS, data); while (data[11:8] != 4'(states[k]) && words_sent < record_words);
        acq_stall_commit(states[k], 16 * k + 1);
      end
    end

    acq_until_lock(0, record_words - measure);
    checks++;
    if (lock_beat_cycle.size() == 0) begin
      fail($sformatf("no lock within %0d words", words_sent));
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
        do apb_read(A_STATUS, data); while (data[4] && words_sent < record_words);
        traffic_on = 1'b0;
        load_registers(2);
        commit();
        wait_generator();
        apb_expect(A_STATUS, 32'h1, 32'h1);
      end
      acq_until_lock(lock, record_words - measure);
      checks++;
      if (lock_beat_cycle.size() <= lock)
        fail($sformatf("lock %0d not reached within %0d words", lock, words_sent));
      else
        $display("acquisition %s: lock %0d at clock %0d", name, lock, lock_beat_cycle[lock] - first_word_cycle);
    end

    // a section added while locked: the bulk follows the estimate and the lock holds
    if (scenario == "section_change") begin
      logic [31:0] active, secsum;
      int expected;
      run_words(measure, 0, READY_ALWAYS);
      load_registers(2);
      commit();
      wait_generator();
      wait_commit_done(0);
      apb_read(A_CD_ACTIVE, active);
      apb_read(A_CD_SECSUM, secsum);
      expected = tb_acq_pkg::scan_model_estimate - adc_cfg_int("new_secsum", 0);
      checks++;
      if (int'($signed(active[15:0])) != expected)
        fail($sformatf("CD_ACTIVE %0d after the section commit, expected %0d", $signed(active[15:0]),
                       expected));
      acq_check_status(1'b1);
      apb_expect(A_CNT_REACQ, 32'hFFFF_FFFF, 32'h0);
    end

    // llrs of the last lock, then the status while the input still runs
    run_words(measure, 0, READY_ALWAYS);
    traffic_on = 1'b1;
    acq_check_status(1'b1);
    apb_read(A_IRQ_STATUS, data);
    checks++;
    if (!data[6] || (locks > 1 && !data[1]))
      fail($sformatf("IRQ_STATUS %h after %0d locks", data, locks));
    if (scenario == "los") begin
      checks++;
      if (!data[2]) fail("no loss of signal was flagged");
    end
    if (scenario == "format") begin
      // a format change while LLRs are on is refused
      apb_write(A_FORMAT, 32'((adc_cfg_int("format", 0) + 1) % 3));
      apb_write(A_COMMIT, 32'h1, 1'b1);
      apb_write(A_FORMAT, 32'(adc_cfg_int("format", 0)));
    end
    traffic_on = 1'b0;
    if (lock_beat_cycle.size() > 0) acq_check_result(lock_beat_cycle.size() - 1);
    checks++;
    if (lock_beat_cycle.size() != locks)
      fail($sformatf("%0d locks, the case expects %0d", lock_beat_cycle.size(), locks));
  endtask

  initial begin
    int words;
    int phase_a_words;
    int tr_start;
    int swap_at;

    clear_state();
    if (!$value$plusargs("NAME=%s", name)) name = "top_qpsk";
    if (!$value$plusargs("CASE=%s", case_base)) case_base = {"build/cases/top/", name};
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
    if ($test$plusargs("ACQ")) begin
      watchdog_limit = 64'(adc_cfg_int("words", 0)) * 3 + 200000;
      run_acquisition();
      errors += tb_acq_pkg::errors;
      checks += tb_acq_pkg::checks;
      if (errors != 0 || checks == 0) $fatal(1, "tb_top: %0d errors", errors);
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end
    words = adc_cfg_int("words", 0);
    phase_a_words = adc_cfg_int("reset_words", 400);
    tr_start = adc_cfg_int("tr_start", 32'h6000);
    watchdog_limit = 64'(words + phase_a_words) * 4 + 200000;
    latency_min = 64'h7FFF_FFFF;
    latency_max = 0;
    model = top_model_new(LANES);
    model_on = 1'b1;

    #0.1 rst_n = 1'b0;
    scoreboard_on = 1'b1;
    wait_clocks(5);
    @(negedge clk);
    rst_n = 1'b1;
    if (adc_cfg_int("loops", 0) != 0) begin
      loops_case(tr_start);
      if (errors != 0 || checks == 0) $fatal(1, "tb_top: %0d errors", errors);
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end
    start_phase(tr_start);
    segment = 0;
    run_words(phase_a_words, 30, READY_RANDOM);
    reset_in_traffic();

    // the case proper
    words_sent = 0;
    clipped_samples = 0;
    start_phase(tr_start);
    swap_at = words / 3;
    segment = 1;
    run_words(swap_at, 30, READY_RANDOM);

    // dispersion moved between bulk filter and section under traffic
    wait_commit_done(30);
    load_registers(2);
    commit();
    wait_generator();
    run_words(words / 6, 15, READY_RANDOM);

    segment = 2;
    run_words(words / 6, 0, READY_ALWAYS);
    wait_clocks(500);

    segment = 3;
    run_words(words / 6, 0, READY_MIN_DUTY);
    segment = 4;
    run_words(words - words_sent, 10, READY_RANDOM);

    report_and_check();
    if (errors != 0 || checks == 0) $fatal(1, "tb_top: %0d errors", errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

  bind ldb_top tb_top_mon #(
      .LANES(LANES)
  ) u_mon (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_x_out     (ing_x_out),
      .ing_y_out     (ing_y_out),
      .ing_valid_out (ing_valid_out),
      .ing_token_out (ing_token_out),
      .cdb_x_out     (cdb_x_out),
      .cdb_y_out     (cdb_y_out),
      .cdb_valid_out (cdb_valid_out),
      .cdb_token_out (cdb_token_out),
      .dbp_x_out     (dbp_x_out),
      .dbp_y_out     (dbp_y_out),
      .dbp_valid_out (dbp_valid_out),
      .dbp_token_out (dbp_token_out),
      .mimo_x_out    (mimo_x_out),
      .mimo_y_out    (mimo_y_out),
      .mimo_valid_out(mimo_valid_out),
      .mimo_token_out(mimo_token_out),
      .foe_x_out     (foe_x_out),
      .foe_y_out     (foe_y_out),
      .foe_valid_out (foe_valid_out),
      .foe_token_out (foe_token_out),
      .cpr_x_out     (cpr_x_out),
      .cpr_y_out     (cpr_y_out),
      .cpr_valid_out (cpr_valid_out),
      .cpr_token_out (cpr_token_out),
      .tr_phase      (tr_phase),
      .tr_valid      (tr_valid)
  );

endmodule
