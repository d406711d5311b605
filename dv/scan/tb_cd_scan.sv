module tb_cd_scan;
  parameter int LANES = 256;
  parameter int BULK = 0;

  localparam int BAND_W = 8 * LANES;
  localparam int WORD_W = 20 * LANES;
  localparam int LOG2_L = $clog2(LANES);
  // from the clock-1 bins of the last block at the port, the port stage included
  localparam int DONE_DELAY = LOG2_L + 26;
  localparam int MAX_SEGMENTS = 8;
  localparam int MAX_STARTS = 16;
  localparam int MAX_BAND_LINES = 4 * 2400 * MAX_SEGMENTS;
  localparam int MAX_WORDS = 2 * 4000;
  localparam int TOLERANCE = 25;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string name;
  string case_name;
  integer gap_percent;
  integer errors = 0;
  integer checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // unit under test
  logic [BAND_W-1:0] band_x;
  logic [BAND_W-1:0] band_y;
  logic bin_valid;
  logic bin_half;
  logic start = 1'b0;
  logic abort = 1'b0;
  logic [3:0] log2_blocks = 4'd6;
  logic [15:0] coarse = 16'd150;
  logic [15:0] fine = 16'd25;
  wire busy;
  wire done;
  wire [15:0] est;
  wire [31:0] cost;

  // the top feeds the unit from the last stage of the reset tree, one clock after rst_n
  // held low with rst_n from the first clock, whatever the register starts at
  logic rst_delay_q;
  wire  unit_rst_n = rst_n && rst_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_delay_q <= 1'b0;
    else rst_delay_q <= 1'b1;
  end

  ldb_cd_scan #(
      .LANES(LANES)
  ) u_scan (
      .clk                      (clk),
      .rst_n                    ({2{unit_rst_n}}),
      .scan_band_x              (band_x),
      .scan_band_y              (band_y),
      .scan_bin_valid           (bin_valid),
      .scan_bin_half            (bin_half),
      .scan_start               (start),
      .scan_abort               (abort),
      .cfg_scan_ctrl_log2_blocks(log2_blocks),
      .cfg_scan_step_coarse     (coarse),
      .cfg_scan_step_fine       (fine),
      .scan_busy                (busy),
      .scan_done                (done),
      .scan_est                 (est),
      .st_scan_cost             (cost)
  );

  // band source: case file bins, or the bulk CD unit fed with words
  logic [BAND_W-1:0] drive_x = '0;
  logic [BAND_W-1:0] drive_y = '0;
  logic drive_valid = 1'b0;
  logic drive_half = 1'b0;
  logic [WORD_W-1:0] word_x = '0;
  logic [WORD_W-1:0] word_y = '0;
  logic word_valid = 1'b0;
  logic word_token = 1'b0;
  logic cdc_start = 1'b0;
  logic commit_now = 1'b0;
  wire cdc_busy;
  wire cdc_done;

  generate
    if (BULK != 0) begin : g_bulk
      wire [WORD_W-1:0] unused_x;
      wire [WORD_W-1:0] unused_y;
      wire unused_valid;
      wire unused_token;
      wire unused_sel;
      wire unused_bin_token;

      ldb_cd_bulk #(
          .LANES(LANES)
      ) u_bulk (
          .clk           (clk),
          .rst_n         (rst_n),
          .cdb_x_in      (word_x),
          .cdb_y_in      (word_y),
          .cdb_valid_in  (word_valid),
          .cdb_token_in  (word_token),
          .cdb_x_out     (unused_x),
          .cdb_y_out     (unused_y),
          .cdb_valid_out (unused_valid),
          .cdb_token_out (unused_token),
          .sh_cd_trim    (5'd0),
          .sh_cd_edge    (11'(2 * LANES)),
          .commit_now    (commit_now),
          .seq_swap      (1'b0),
          .cdc_start     (cdc_start),
          .cdc_disp      (16'sd700),
          .cdc_busy      (cdc_busy),
          .cdc_done      (cdc_done),
          .st_cd_bank_sel(unused_sel),
          .cdb_band_x    (band_x),
          .cdb_band_y    (band_y),
          .cdb_bin_valid (bin_valid),
          .cdb_bin_half  (bin_half),
          .cdb_bin_token (unused_bin_token)
      );
    end else begin : g_direct
      assign band_x = drive_x;
      assign band_y = drive_y;
      assign bin_valid = drive_valid;
      assign bin_half = drive_half;
      assign cdc_busy = 1'b0;
      assign cdc_done = 1'b0;
    end
  endgenerate

  // record of the scan input for the reference model
  integer record;
  longint bin_cycle[$];
  integer start_count = 0;
  longint done_cycle[$];
  integer done_est[$];
  longint done_cost[$];
  integer done_start[$];
  integer gen_overlap = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bin_valid) begin
        $fwrite(record, "B %0d %h %h\n", bin_half, band_x, band_y);
        bin_cycle.push_back(cycle);
      end
      if (start) begin
        $fwrite(record, "S %0d %0d %0d\n", log2_blocks, coarse, fine);
        start_count <= start_count + 1;
      end
      if (abort) $fwrite(record, "X\n");
      if (done) begin
        done_cycle.push_back(cycle);
        done_est.push_back($signed(est));
        done_cost.push_back(cost);
        done_start.push_back(start_count);
      end
      if (start && cdc_busy) gen_overlap <= gen_overlap + 1;
    end
  end

  // stimulus helpers
  task automatic idle_clocks(input int count);
    repeat (count) begin
      drive_valid <= 1'b0;
      word_valid  <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic maybe_gap();
    while ($urandom_range(99) < gap_percent) idle_clocks(1);
  endtask

  logic [BAND_W-1:0] band_mem[0:MAX_BAND_LINES-1];
  logic [WORD_W-1:0] word_mem[0:MAX_WORDS-1];

  task automatic pulse_start(input int log2, input int step_coarse, input int step_fine);
    // the unit samples its settings at the port, so they lead the start by a clock
    log2_blocks <= 4'(log2);
    coarse <= 16'(step_coarse);
    fine <= 16'(step_fine);
    drive_valid <= 1'b0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic pulse_abort();
    abort <= 1'b1;
    drive_valid <= 1'b0;
    @(posedge clk);
    abort <= 1'b0;
  endtask

  // true dispersion of each start, or a large negative value when only exactness is checked
  integer start_true[$];

  task automatic run_direct();
    integer fd;
    integer segments;
    integer count, log2, step_coarse, step_fine, true_disp, restart, abort_at, again;
    integer line = 0;
    fd = $fopen({"build/cases/scan/", case_name, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open case %s", case_name);
    void'($fscanf(fd, "%d", segments));
    $readmemh({"build/cases/scan/", case_name, ".band"}, band_mem);
    for (int seg = 0; seg < segments; seg++) begin
      void'($fscanf(fd, "%d %d %d %d %d %d %d %d", count, log2, step_coarse, step_fine, true_disp,
                    restart, abort_at, again));
      pulse_start(log2, step_coarse, step_fine);
      start_true.push_back(-100000);
      for (int block = 0; block < count; block++) begin
        if (block == restart) begin
          pulse_start(log2, step_coarse, step_fine);
          start_true.push_back(-100000);
        end
        if (block == abort_at) pulse_abort();
        if (block == again) begin
          pulse_start(log2, step_coarse, step_fine);
          start_true.push_back(-100000);
        end
        for (int half = 0; half < 2; half++) begin
          maybe_gap();
          drive_x <= band_mem[line];
          drive_y <= band_mem[line+1];
          drive_half <= half[0];
          drive_valid <= 1'b1;
          line += 2;
          @(posedge clk);
        end
      end
      start_true[start_true.size()-1] = true_disp;
      idle_clocks(DONE_DELAY + 4);
    end
    $fclose(fd);
  endtask

  // words into the bulk CD unit, with bank generations and swaps while the scans run
  task automatic run_bulk();
    integer fd;
    integer words, true_disp;
    fd = $fopen({"build/cases/scan/bulk_l", $sformatf("%0d", LANES), ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the bulk case");
    void'($fscanf(fd, "%d %d", words, true_disp));
    $fclose(fd);
    $readmemh({"build/cases/scan/bulk_l", $sformatf("%0d", LANES), ".words"}, word_mem);
    for (int word = 0; word < words; word++) begin
      maybe_gap();
      // cdc_busy rises three clocks after cdc_start, before the scan starts
      if (word == 96 || word == 1000 || word == 1696) cdc_start <= 1'b1;
      if (word == 99 || word == 1699) begin
        log2_blocks <= 4'd4;
        coarse <= 16'd150;
        fine <= 16'd25;
      end
      if (word == 100 || word == 1700) begin
        start <= 1'b1;
        start_true.push_back(-100000);
      end
      word_token <= (word == 400 || word == 1300 || word == 2000);
      word_x <= word_mem[2*word];
      word_y <= word_mem[2*word+1];
      word_valid <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      cdc_start <= 1'b0;
      word_token <= 1'b0;
    end
    word_valid <= 1'b0;
    idle_clocks(200);
  endtask

  // checks against the reference model run on the record
  task automatic check_results();
    integer fd;
    string kind;
    integer model_est, model_coarse;
    longint model_cost, last_ordinal;
    integer next_done = 0;
    string command;
    command = $sformatf("python3 dv/scan/scan_model.py check build/scan/%s.rec build/scan/%s.exp %0d", name,
                        name, LANES);
    if ($system(command) != 0) $fatal(1, "reference model failed: %s", command);
    fd = $fopen({"build/scan/", name, ".exp"}, "r");
    if (fd == 0) $fatal(1, "no expected results");
    for (int index = 0; index < start_count; index++) begin
      if ($fscanf(fd, "%s %d %d %d %d", kind, model_est, model_cost, last_ordinal, model_coarse) != 5)
        $fatal(1, "expected results cut short at start %0d", index);
      if (kind == "A") begin
        if (next_done < done_start.size() && done_start[next_done] == index + 1) begin
          $error("start %0d: done after an abandoned scan", index);
          errors++;
          next_done++;
        end
        checks++;
        continue;
      end
      if (next_done >= done_start.size() || done_start[next_done] != index + 1) begin
        $error("start %0d: no done", index);
        errors++;
        continue;
      end
      checks += 3;
      if (done_est[next_done] != model_est || done_cost[next_done] != model_cost) begin
        $error("start %0d: estimate %0d cost %0d, model %0d cost %0d", index, done_est[next_done],
               done_cost[next_done], model_est, model_cost);
        errors++;
      end
      if (done_cycle[next_done] != bin_cycle[last_ordinal] + DONE_DELAY) begin
        $error("start %0d: done in cycle %0d, last block in cycle %0d", index, done_cycle[next_done],
               bin_cycle[last_ordinal]);
        errors++;
      end
      if (start_true[index] > -100000) begin
        checks++;
        if (done_est[next_done] - start_true[index] > TOLERANCE ||
            start_true[index] - done_est[next_done] > TOLERANCE) begin
          $error("start %0d: estimate %0d, true dispersion %0d", index, done_est[next_done],
                 start_true[index]);
          errors++;
        end
      end
      $display("scan %0d: estimate %0d (model %0d, coarse %0d), cost %0d, true %0d", index,
               done_est[next_done], model_est, model_coarse, done_cost[next_done], start_true[index]);
      next_done++;
    end
    if (next_done != done_start.size()) begin
      $error("%0d unexpected done pulses", done_start.size() - next_done);
      errors++;
    end
    $fclose(fd);
  endtask

  // busy covers every scan from the clock after its start through the clock of its done
  always @(posedge clk) begin
    if (rst_n && done && !busy) begin
      $error("busy low in the clock of done");
      errors++;
    end
  end

  initial begin
    if (!$value$plusargs("NAME=%s", name)) name = "scan";
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "l256_pos";
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    void'($system("mkdir -p build/scan"));
    record = $fopen({"build/scan/", name, ".rec"}, "w");
    if (record == 0) $fatal(1, "cannot open the record");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (BULK != 0) run_bulk();
    else run_direct();
    $fclose(record);
    check_results();
    if (BULK != 0) begin
      checks++;
      if (gen_overlap == 0) begin
        $error("no scan started while the generator was writing a bank");
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule
