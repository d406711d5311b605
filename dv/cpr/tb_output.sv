`timescale 1ns / 1ps

module tb_output;

  localparam integer LANES = 16;
  localparam string NAME = "output";
  localparam string DIR = "build/cases/cpr/";
  localparam integer BUS_W = 12 * LANES;
  localparam integer TDATA_W = 30 * LANES;
  localparam integer STIM_W = 24 * LANES + 19;
  localparam integer MAX_CLOCKS = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [STIM_W-1:0] stim[0:MAX_CLOCKS];
  logic [7:0] events[0:MAX_CLOCKS];
  logic [TDATA_W+2:0] beats[0:MAX_CLOCKS];
  logic [TDATA_W+2:0] words[0:MAX_CLOCKS];
  logic [STIM_W-1:0] line;

  logic [BUS_W-1:0] x_in, y_in;
  logic valid_in, token_in, llr_en, tready;
  logic [1:0] sh_format;
  logic [11:0] sh_scale;

  wire [TDATA_W-1:0] dmp_llr;
  wire [1:0] dmp_format;
  wire dmp_valid, dmp_token;
  wire tvalid;
  wire [TDATA_W-1:0] tdata;
  wire [2:0] tuser;
  wire token_out, inc_partial, inc_overflow;

  integer cycle = 0;
  integer clocks = 0;
  integer beat_count = 0;
  integer word_count = 0;
  integer beat_total = 0;
  integer word_total = 0;
  integer checks = 0;
  integer errors = 0;
  integer base = -1;

  always #1 clk = ~clk;

  ldb_demap #(
      .LANES(LANES)
  ) u_demap (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit_now    (1'b0),
      .sh_format     (sh_format),
      .sh_llr_scale  (sh_scale),
      .dmp_x_in      (x_in),
      .dmp_y_in      (y_in),
      .dmp_valid_in  (valid_in),
      .dmp_token_in  (token_in),
      .dmp_llr_out   (dmp_llr),
      .dmp_format_out(dmp_format),
      .dmp_valid_out (dmp_valid),
      .dmp_token_out (dmp_token)
  );

  ldb_llr_pack #(
      .LANES(LANES)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_eff_llr_en(llr_en),
      .pk_llr_in     (dmp_llr),
      .pk_format_in  (dmp_format),
      .pk_valid_in   (dmp_valid),
      .pk_token_in   (dmp_token),
      .m_axis_tvalid (tvalid),
      .m_axis_tready (tready),
      .m_axis_tdata  (tdata),
      .m_axis_tuser  (tuser),
      .pk_token_out  (token_out),
      .inc_partial   (inc_partial),
      .inc_overflow  (inc_overflow)
  );

  bind ldb_llr_pack ldb_axis_chk #(
      .DATA_W(30 * LANES),
      .USER_W(3)
  ) u_axis_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tuser (m_axis_tuser)
  );

  bind ldb_llr_pack ldb_fifo_chk #(
      .DEPTH(4),
      .WIDTH(30 * LANES + 3),
      .DROP_WHEN_FULL(1'b1)
  ) u_fifo_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_valid),
      .push_data(beat),
      .pop      (m_axis_tready && !fifo_empty),
      .pop_data (head),
      .count    (unused_fifo_count),
      .full     (fifo_full),
      .empty    (fifo_empty)
  );

  bind ldb_llr_pack ldb_pack_chk u_pack_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .complete    (complete),
      .beat_valid  (beat_valid),
      .beat_taken  (m_axis_tready && !fifo_empty),
      .fifo_count  (unused_fifo_count),
      .inc_overflow(inc_overflow)
  );

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS + 200) $fatal(1, "%s: watchdog", NAME);
  end

  task automatic fail(input string what);
    errors++;
    $error("%s: clock %0d: %s", NAME, cycle - base, what);
  endtask

  // stream protocol
  logic held_valid = 1'b0;
  logic [TDATA_W-1:0] held_data;
  logic [2:0] held_user;

  always @(posedge clk) begin
    if (!rst_n && tvalid !== 1'b0) fail("TVALID high in reset");
    if (rst_n && held_valid) begin
      if (tvalid !== 1'b1) fail("TVALID dropped before TREADY");
      else if (tdata !== held_data || tuser !== held_user)
        fail("TDATA or TUSER changed while stalled");
      checks++;
    end
    held_valid <= rst_n && tvalid && !tready;
    held_data  <= tdata;
    held_user  <= tuser;
  end

  // every clock against the model
  always @(posedge clk) begin
    if (base >= 0 && cycle - base < clocks) begin
      logic [7:0] e;
      e = events[1+cycle-base];
      if ({dmp_valid, inc_overflow, inc_partial, token_out, tvalid} !== e[4:0])
        fail($sformatf(
             "events %b expected %b",
             {
               dmp_valid, inc_overflow, inc_partial, token_out, tvalid
             },
             e[4:0]
             ));
      checks++;

      if (dmp_valid === 1'b1) begin
        if (word_count >= word_total) fail("demapper word not expected");
        else if ({dmp_token, dmp_format, dmp_llr} !== words[1+word_count])
          fail($sformatf(
               "demapper word %0d got %h expected %h",
               word_count,
               {
                 dmp_token, dmp_format, dmp_llr
               },
               words[1+word_count]
               ));
        word_count++;
        checks++;
      end

      if (rst_n && tvalid === 1'b1 && tready) begin
        if (beat_count >= beat_total) fail("beat not expected");
        else if ({tuser, tdata} !== beats[1+beat_count])
          fail($sformatf(
               "beat %0d got %h expected %h", beat_count, {tuser, tdata}, beats[1+beat_count]));
        beat_count++;
        checks++;
      end
    end
  end

  initial begin
    // assert the reset by an edge, so that the flops reset before the first clock
    #0.1 rst_n = 1'b0;
    $readmemh({DIR, "out_stim_l16.hex"}, stim);
    $readmemh({DIR, "out_events_l16.hex"}, events);
    $readmemh({DIR, "out_beats_l16.hex"}, beats);
    $readmemh({DIR, "out_words_l16.hex"}, words);
    clocks = stim[0];
    beat_total = beats[0];
    word_total = words[0];
    if (clocks < 100 || clocks > MAX_CLOCKS || events[0] != clocks[7:0])
      $fatal(1, "%s: bad case files", NAME);

    valid_in = 1'b0;
    token_in = 1'b0;
    llr_en = 1'b0;
    tready = 1'b0;
    sh_format = 2'd0;
    sh_scale = 12'd256;
    x_in = '0;
    y_in = '0;
    repeat (2) @(negedge clk);

    // one line per clock, reset included
    for (int c = 0; c < clocks; c++) begin
      @(negedge clk);
      if (c == 0) base = cycle;
      line = stim[1+c];
      x_in = line[0+:BUS_W];
      y_in = line[BUS_W+:BUS_W];
      valid_in = line[2*BUS_W];
      token_in = line[2*BUS_W+1];
      sh_format = line[2*BUS_W+2+:2];
      sh_scale = line[2*BUS_W+4+:12];
      llr_en = line[2*BUS_W+16];
      tready = line[2*BUS_W+17];
      rst_n = line[2*BUS_W+18];
    end
    @(negedge clk);

    if (beat_count != beat_total)
      fail($sformatf("%0d beats, expected %0d", beat_count, beat_total));
    if (word_count != word_total)
      fail($sformatf("%0d demapper words, expected %0d", word_count, word_total));
    checks += 2;
    if (errors != 0) $fatal(1, "%s: %0d errors", NAME, errors);
    $display("PASS %s checks=%0d", NAME, checks);
    $finish;
  end

endmodule
