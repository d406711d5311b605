`timescale 1ns / 1ps

module tb_ingress #(
    parameter integer LANES = 16
);

  localparam integer L2 = $clog2(LANES);
  localparam integer CLIP_W = L2 + 1;
  localparam integer BUS_W = 8 * LANES;
  localparam integer SMP_BUS_W = 20 * LANES;
  localparam integer STIM_W = 4 * BUS_W + 8;
  localparam integer OUT_W = 2 * SMP_BUS_W + 1;
  localparam integer SET_W = 15 + 384;
  localparam integer MAX_WORDS = 1200;
  localparam integer MAX_SETS = 8;
  localparam integer MAX_CLOCKS = 40000;
  localparam integer STALL = 40;
  localparam integer POWER_DELAY = L2 + 7;
  localparam integer LATENCY = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // case files
  string case_name;
  string test_name;
  integer gap_percent;
  logic [127:0] cfg_mem[0:0];
  logic [SET_W-1:0] set_mem[0:MAX_SETS-1];
  logic [STIM_W-1:0] stim_mem[0:MAX_WORDS-1];
  logic [OUT_W-1:0] out_mem[0:MAX_WORDS-1];
  logic [31:0] clip_mem[0:MAX_WORDS-1];
  logic [112:0] power_mem[0:MAX_WORDS-1];
  logic [127:0] final_mem[0:0];
  logic [31:0] meta_mem[0:3];

  // dut inputs
  logic [BUS_W-1:0] xi_in, xq_in, yi_in, yq_in;
  logic valid_in = 1'b0;
  logic token_in = 1'b0;
  logic commit_now = 1'b0;
  logic [14:0] skew_int = 15'd0;
  logic [383:0] skew_coef = '0;
  logic [127:0] cfg;

  // dut outputs
  wire [SMP_BUS_W-1:0] x_out, y_out;
  wire valid_out, token_out;
  wire [27:0] iq_x, iq_y;
  wire [79:0] power;
  wire [63:0] dc;
  wire los;
  wire [CLIP_W-1:0] clip_xi, clip_xq, clip_yi, clip_yq;

  always #1 clk = ~clk;

  ldb_ingress #(
      .LANES(LANES)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ing_xi_in                 (xi_in),
      .ing_xq_in                 (xq_in),
      .ing_yi_in                 (yi_in),
      .ing_yq_in                 (yq_in),
      .ing_valid_in              (valid_in),
      .ing_token_in              (token_in),
      .commit_now                (commit_now),
      .sh_ing_skew_int           (skew_int),
      .sh_ing_skew_coef          (skew_coef),
      .cfg_ing_ctrl_dc_en        (cfg[0]),
      .cfg_ing_ctrl_iq_en        (cfg[1]),
      .cfg_ing_ctrl_iq_adapt     (cfg[2]),
      .cfg_ing_ctrl_dc_shift     (cfg[7:4]),
      .cfg_ing_ctrl_iq_shift     (cfg[11:8]),
      .cfg_ing_ctrl_clip_freeze  (cfg[23:16]),
      .cfg_ing_pwr_win_log2_words(cfg[27:24]),
      .cfg_ing_los_thresh        (cfg[47:32]),
      .cfg_ing_los_words         (cfg[63:48]),
      .cfg_ing_iq_host_x         (cfg[91:64]),
      .cfg_ing_iq_host_y         (cfg[123:96]),
      .ing_x_out                 (x_out),
      .ing_y_out                 (y_out),
      .ing_valid_out             (valid_out),
      .ing_token_out             (token_out),
      .st_ing_iq_x               (iq_x),
      .st_ing_iq_y               (iq_y),
      .st_ing_power              (power),
      .st_ing_dc                 (dc),
      .st_los                    (los),
      .inc_clip_xi               (clip_xi),
      .inc_clip_xq               (clip_xq),
      .inc_clip_yi               (clip_yi),
      .inc_clip_yq               (clip_yq)
  );

  integer cycle = 0;
  integer checks = 0;
  integer out_checks = 0;
  integer idle_checks = 0;
  integer clip_checks = 0;
  integer power_checks = 0;
  integer errors = 0;
  integer sent = 0;
  integer sampled = 0;
  integer out_index = 0;
  integer clip_index = 0;
  integer power_next = 0;
  integer power_index = 0;
  integer power_due[0:MAX_WORDS-1];
  integer sampled_clock[0:MAX_WORDS-1];
  integer set_index = 0;
  logic reset_held = 1'b0;
  integer gap_state = 0;
  logic [31:0] valid_history = '0;

  function automatic integer next_random(input integer bound);
    gap_state = gap_state * 1103515245 + 12345;
    return ((gap_state >>> 16) & 32'h7fff) % bound;
  endfunction

  task automatic fail(input string what);
    errors = errors + 1;
    $error("%s: %s", test_name, what);
  endtask

  // watchdog and sample bookkeeping
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) $fatal(1, "%s: watchdog at clock %0d", test_name, cycle);
    valid_history <= {valid_history[30:0], valid_in && rst_n};
    if (!rst_n) begin
      valid_history <= '0;
      sampled <= 0;
      power_next = 0;
    end else if (valid_in) begin
      if (power_next < meta_mem[2] && sampled == power_mem[power_next][31:0]) begin
        power_due[power_next] = cycle + 1 + POWER_DELAY;
        power_next = power_next + 1;
      end
      sampled_clock[sampled] = cycle;
      sampled <= sampled + 1;
    end
  end

  // output words
  always @(negedge clk) begin
    if (!rst_n) begin
      out_index = 0;
      if (reset_held && (valid_out || token_out)) fail("output valid in reset");
      reset_held = 1'b1;
    end else if (valid_out) begin
      if (out_index >= meta_mem[1]) fail($sformatf("extra output word %0d", out_index));
      else if ({token_out, y_out, x_out} !== out_mem[out_index]) begin
        fail($sformatf(
             "output word %0d token %b/%b", out_index, token_out, out_mem[out_index][OUT_W-1]));
        $display("  seen     x %h", x_out);
        $display("  expected x %h", out_mem[out_index][SMP_BUS_W-1:0]);
        $display("  seen     y %h", y_out);
        $display("  expected y %h", out_mem[out_index][2*SMP_BUS_W-1:SMP_BUS_W]);
      end
      if (cycle - sampled_clock[out_index+1] != LATENCY)
        fail($sformatf(
             "output word %0d came %0d clocks after input word %0d",
             out_index,
             cycle - sampled_clock[out_index+1],
             out_index + 1
             ));
      out_checks = out_checks + 1;
      out_index  = out_index + 1;
    end else begin
      // the token belongs to a valid word, so it is never seen alone
      if (token_out) fail("token without a valid word");
      idle_checks = idle_checks + 1;
    end
    if (rst_n) reset_held = 1'b0;
  end

  // clip counts, presented L2 + 1 clocks after the word
  always @(negedge clk) begin
    if (!rst_n) begin
      clip_index = 0;
    end else if (valid_history[L2]) begin
      if ({clip_yq, clip_yi, clip_xq, clip_xi} !== {
            clip_mem[clip_index][24+:CLIP_W],
            clip_mem[clip_index][16+:CLIP_W],
            clip_mem[clip_index][8+:CLIP_W],
            clip_mem[clip_index][0+:CLIP_W]
          })
        fail($sformatf(
             "clip counts of word %0d: %h, expected %h",
             clip_index,
             {
               clip_yq, clip_yi, clip_xq, clip_xi
             },
             clip_mem[clip_index]
             ));
      clip_checks = clip_checks + 1;
      clip_index  = clip_index + 1;
    end else if (rst_n && ({clip_yq, clip_yi, clip_xq, clip_xi} != '0)) begin
      fail("clip count outside a word");
    end
  end

  // power and loss of signal at the end of every window
  always @(negedge clk) begin
    if (!rst_n) begin
      power_index = 0;
    end else if (power_index < power_next && cycle == power_due[power_index]) begin
      if ({los, power} !== power_mem[power_index][112:32])
        fail($sformatf(
             "window ending at word %0d: los %b power %h, expected %b %h",
             power_mem[power_index][31:0],
             los,
             power,
             power_mem[power_index][112],
             power_mem[power_index][111:32]
             ));
      power_checks = power_checks + 1;
      power_index  = power_index + 1;
    end
  end

  task automatic idle(input integer clocks);
    repeat (clocks) begin
      @(negedge clk);
      valid_in = 1'b0;
      token_in = 1'b0;
      xi_in = 'x;
      xq_in = 'x;
      yi_in = 'x;
      yq_in = 'x;
    end
  endtask

  task automatic load_next_set;
    if (set_index >= meta_mem[3]) $fatal(1, "%s: set file too short", test_name);
    skew_int  = set_mem[set_index][14:0];
    skew_coef = set_mem[set_index][SET_W-1:15];
    set_index = set_index + 1;
  endtask

  initial begin : drive
    logic [STIM_W-1:0] row;
    logic [7:0] ctrl;
    integer word;
    integer reset_at;
    logic fresh;

    if (!$value$plusargs("CASE=%s", case_name)) $fatal(1, "no +CASE");
    if (!$value$plusargs("NAME=%s", test_name)) test_name = case_name;
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("GAP_SEED=%d", gap_state)) gap_state = 1;
    if (!$value$plusargs("RESET_AT=%d", reset_at)) reset_at = -1;

    $readmemh({"build/cases/ingress/", case_name, "_meta.hex"}, meta_mem);
    $readmemh({"build/cases/ingress/", case_name, "_cfg.hex"}, cfg_mem);
    $readmemh({"build/cases/ingress/", case_name, "_sets.hex"}, set_mem);
    $readmemh({"build/cases/ingress/", case_name, "_stim.hex"}, stim_mem);
    $readmemh({"build/cases/ingress/", case_name, "_out.hex"}, out_mem);
    $readmemh({"build/cases/ingress/", case_name, "_clip.hex"}, clip_mem);
    $readmemh({"build/cases/ingress/", case_name, "_power.hex"}, power_mem);
    $readmemh({"build/cases/ingress/", case_name, "_final.hex"}, final_mem);
    if (meta_mem[0] === 'x || meta_mem[0] == 0 || meta_mem[0] > MAX_WORDS)
      $fatal(1, "%s: bad case files for %s", test_name, case_name);

    cfg = cfg_mem[0];
    idle(4);
    rst_n = 1'b1;
    idle(3);

    word  = 0;
    fresh = 1'b1;
    while (word < meta_mem[0]) begin
      row  = stim_mem[word];
      ctrl = row[STIM_W-1-:8];

      // reset in mid-traffic with words still offered, then start the case again
      if (word == reset_at) begin
        reset_at = -1;
        @(negedge clk);
        rst_n = 1'b0;
        valid_in = 1'b1;
        token_in = 1'b1;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        valid_in = 1'b0;
        token_in = 1'b0;
        set_index = 0;
        skew_int = 15'd0;
        skew_coef = '0;
        word = 0;
        fresh = 1'b1;
        row = stim_mem[word];
        ctrl = row[STIM_W-1-:8];
      end

      if (ctrl[1]) begin
        idle(STALL);
        load_next_set();
        @(negedge clk);
        commit_now = 1'b1;
        @(negedge clk);
        commit_now = 1'b0;
      end

      if (!fresh && gap_percent > 0 && next_random(100) < gap_percent) idle(1 + next_random(4));

      if (!fresh) @(negedge clk);
      fresh = 1'b0;
      if (ctrl[0]) load_next_set();
      valid_in = 1'b1;
      token_in = ctrl[0];
      xi_in = row[0*BUS_W+:BUS_W];
      xq_in = row[1*BUS_W+:BUS_W];
      yi_in = row[2*BUS_W+:BUS_W];
      yq_in = row[3*BUS_W+:BUS_W];
      sent = sent + 1;
      word = word + 1;
    end

    idle(100);

    if (out_index != meta_mem[1])
      fail($sformatf("%0d output words, expected %0d", out_index, meta_mem[1]));
    if (clip_index != meta_mem[0])
      fail($sformatf("%0d clip counts, expected %0d", clip_index, meta_mem[0]));
    if (power_index != meta_mem[2])
      fail($sformatf("%0d windows, expected %0d", power_index, meta_mem[2]));

    if (dc !== final_mem[0][63:0])
      fail($sformatf("dc readback %h, expected %h", dc, final_mem[0][63:0]));
    if (iq_x !== final_mem[0][91:64])
      fail($sformatf("iq x readback %h, expected %h", iq_x, final_mem[0][91:64]));
    if (iq_y !== final_mem[0][123:96])
      fail($sformatf("iq y readback %h, expected %h", iq_y, final_mem[0][123:96]));
    checks = out_checks + idle_checks + clip_checks + power_checks + 3;

    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("PASS %s checks=%0d", test_name, checks);
    $finish;
  end

endmodule

module tb_ingress_l64;
  tb_ingress #(.LANES(64)) body ();
endmodule
