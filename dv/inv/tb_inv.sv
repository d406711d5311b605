module tb_inv;

  import tb_inv_pkg::*;

  parameter int LANES = 16;

  localparam int ADC_W = 8 * LANES;
  localparam int BEAT_W = 30 * LANES;

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_PARAMS = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_STALL_CLOCKS = 16'h001C;
  localparam logic [15:0] A_CTRL_EFF = 16'h0020;

  localparam logic [31:0] BLOCK_ID = 32'h4C44_4250;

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

  string name;
  string case_base;
  string out_dir;
  longint cycle;
  longint watchdog_limit;
  bit traffic_on;
  int gap_percent;
  int words_sent;

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    adc_valid = 1'b0;
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    watchdog_limit = 64'd1000000;
    traffic_on = 1'b0;
    gap_percent = 0;
    words_sent = 0;
    checks = 0;
    errors = 0;
    ing_file = 0;
    dbp_file = 0;
  end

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

  // the registers clear only at the first clock, which the checker therefore skips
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

  bind ldb_top tb_inv_mon #(
      .LANES(LANES)
  ) u_inv_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .ing_x_out    (ing_x_out),
      .ing_y_out    (ing_y_out),
      .ing_valid_out(ing_valid_out),
      .ing_token_out(ing_token_out),
      .dbp_x_out    (dbp_x_out),
      .dbp_y_out    (dbp_y_out),
      .dbp_valid_out(dbp_valid_out),
      .dbp_token_out(dbp_token_out)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "tb_inv: watchdog after %0d clocks", cycle);
  end

  // adc driver
  always @(negedge clk) begin
    bit [ADC_BUS_MAX-1:0] xi, xq, yi, yq;
    if (traffic_on && ($urandom_range(99) >= gap_percent)) begin
      adc_next(int'(tr_phase), xi, xq, yi, yq);
      adc_xi <= xi[ADC_W-1:0];
      adc_xq <= xq[ADC_W-1:0];
      adc_yi <= yi[ADC_W-1:0];
      adc_yq <= yq[ADC_W-1:0];
      adc_valid <= 1'b1;
      words_sent++;
    end else begin
      adc_valid <= 1'b0;
    end
  end

  // apb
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

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, address, data, unused, error);
    checks++;
    if (error) fail($sformatf("write %h to %h refused", data, address));
  endtask

  task automatic apb_expect(input logic [15:0] address, input logic [31:0] mask,
                            input logic [31:0] value);
    logic [31:0] data;
    bit error;
    apb_access(1'b0, address, 32'h0, data, error);
    checks++;
    if (error || (data & mask) !== (value & mask))
      fail($sformatf("register %h reads %h, expected %h under mask %h", address, data, value, mask
           ));
  endtask

  // register plan of the case, lines "phase address data"
  task automatic load_registers(input int phase);
    int file;
    int line_phase;
    int address;
    int data;
    file = $fopen({case_base, ".regs"}, "r");
    if (file == 0) $fatal(1, "tb_inv: cannot open %s.regs", case_base);
    while ($fscanf(
        file, "%d %h %h", line_phase, address, data
    ) == 3)
      if (line_phase == phase) apb_write(16'(address), 32'(data));
    $fclose(file);
  endtask

  task automatic run_words(input int count);
    int target;
    target = words_sent + count;
    traffic_on = 1'b1;
    while (words_sent < target) @(negedge clk);
    traffic_on = 1'b0;
  endtask

  // offline comparison with the ideal filter, result line "checks failures snr bound"
  task automatic run_checker();
    int  rc;
    int  file;
    int  checker_checks;
    int  checker_failures;
    real snr;
    real bound;
    rc = $system(
        {
          "PYTHONDONTWRITEBYTECODE=1 python3 dv/inv/check_inv.py --case ",
          case_base,
          " --capture ",
          out_dir,
          " --name ",
          name
        }
    );
    if (rc != 0) fail($sformatf("checker exited with %0d", rc));
    file = $fopen({out_dir, "/result.txt"}, "r");
    if (file == 0) $fatal(1, "tb_inv: checker wrote no %s/result.txt", out_dir);
    if ($fscanf(file, "%d %d %f %f", checker_checks, checker_failures, snr, bound) != 4)
      $fatal(1, "tb_inv: cannot read %s/result.txt", out_dir);
    $fclose(file);
    checks += 64'(checker_checks);
    $display("result %s: SNR %0.2f dB against the ideal filter, bound %0.2f dB", name, snr, bound);
    if (checker_checks == 0) fail("checker performed no checks");
    if (checker_failures != 0) fail($sformatf("%0d checker failures", checker_failures));
  endtask

  initial begin
    int words;

    if (!$value$plusargs("NAME=%s", name)) name = "inv_six_p";
    if (!$value$plusargs("CASE=%s", case_base)) case_base = {"build/cases/inv/", name};
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = {"build/inv/", name};
    if (adc_open(case_base) != 0) $fatal(1, "tb_inv: cannot read the case %s", case_base);
    if (adc_cfg_int("lanes", 0) != LANES)
      $fatal(
          1,
          "tb_inv: case %s is for LANES = %0d, built with %0d",
          case_base,
          adc_cfg_int(
              "lanes", 0
          ),
          LANES
      );
    words = adc_cfg_int("words", 0);
    gap_percent = adc_cfg_int("gap", 0);
    watchdog_limit = 64'(words) * 4 + 100000;

    void'($system({"mkdir -p ", out_dir}));
    ing_file = $fopen({out_dir, "/ing.txt"}, "w");
    dbp_file = $fopen({out_dir, "/dbp.txt"}, "w");
    if (ing_file == 0 || dbp_file == 0) $fatal(1, "tb_inv: cannot write into %s", out_dir);

    #0.1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // manual mode with every loop off, then the case settings in one commit
    apb_write(A_STALL_CLOCKS, 32'hFFFF);
    apb_expect(A_ID, 32'hFFFF_FFFF, BLOCK_ID);
    apb_expect(A_PARAMS, 32'h0000_01FF, 32'(LANES));
    apb_write(A_CTRL, 32'h0);
    apb_expect(A_CTRL_EFF, 32'h7E, 32'h0);
    load_registers(1);
    apb_write(A_COMMIT, 32'h1);

    run_words(words);
    repeat (400) @(posedge clk);

    $fclose(ing_file);
    $fclose(dbp_file);
    ing_file = 0;
    dbp_file = 0;
    run_checker();

    if (errors != 0 || checks == 0) $fatal(1, "tb_inv: %0d errors", errors);
    $display("PASS %s checks=%0d", name, checks);
    $finish;
  end

endmodule
