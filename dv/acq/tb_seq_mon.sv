module tb_seq_mon #(
    parameter int LANES = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cfg_ctrl_auto,
    input logic                     adc_valid,
    input logic                     st_los,
    input logic                     regs_stall,
    input logic [             79:0] st_ing_power,
    input logic [             15:0] cfg_ing_los_thresh,
    input logic [$clog2(LANES):0]   inc_clip_xi,
    input logic [$clog2(LANES):0]   inc_clip_xq,
    input logic [$clog2(LANES):0]   inc_clip_yi,
    input logic [$clog2(LANES):0]   inc_clip_yq,
    input logic [              7:0] cfg_ing_ctrl_clip_freeze,
    input logic                     scan_bin_valid,
    input logic                     scan_bin_half,
    input logic [             15:0] st_tr_err,
    input logic [              8:0] inc_slip_x,
    input logic [              8:0] inc_slip_y,
    input logic                     inc_cma_restart,
    input logic                     pmon_snr_low,
    input logic [              3:0] cfg_foe_ctrl_log2_avg,
    input logic [              1:0] regs_format_active,
    input logic                     regs_format_done,
    input logic [             15:0] cfg_seq_to_signal,
    input logic [             15:0] cfg_seq_to_scan,
    input logic [             15:0] cfg_seq_to_timing,
    input logic [             15:0] cfg_seq_to_cma,
    input logic [             15:0] cfg_seq_to_freq,
    input logic [             15:0] cfg_seq_to_radius,
    input logic [             15:0] cfg_seq_to_dd,
    input logic [             15:0] cfg_seq_slip_max,
    input logic [             15:0] cfg_seq_tr_err_max,
    input logic                     scan_done,
    input logic [             15:0] scan_est,
    input logic                     host_scan_start,
    input logic                     scan_start,
    input logic                     scan_host_done,
    input logic                     scan_abort,
    input logic                     seq_bank_req,
    input logic                     regs_bank_done,
    input logic                     seq_llr_en,
    input logic                     seq_tr_en,
    input logic                     seq_foe_en,
    input logic                     seq_cpr_en,
    input logic                     seq_foe_track,
    input logic [              1:0] seq_mimo_mode,
    input logic                     seq_mimo_init,
    input logic [             15:0] seq_scan_est,
    input logic [              3:0] st_seq_state,
    input logic                     st_locked,
    input logic                     inc_reacq,
    input logic                     ev_lock_lost,
    input logic                     ev_locked,
    input logic                     loss_clip,
    input logic                     loss_slip,
    input logic                     loss_timing,
    input logic                     timed_out,
    input logic                     lost
);

  import ldb_tb_pkg::*;
  import tb_acq_pkg::*;

  import "DPI-C" function chandle ldbm_dpi_seq_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_seq_reset(input chandle handle);
  import "DPI-C" function void ldbm_dpi_seq_cfg(
    input chandle handle,
    input bit [111:0] timeouts,
    input int slip_max,
    input int tr_err_max,
    input int clip_freeze,
    input int los_thresh,
    input int foe_log2_avg
  );
  import "DPI-C" function int ldbm_dpi_seq_clock(
    input chandle handle,
    input int flags,
    input bit [79:0] power,
    input bit [63:0] clip,
    input int clip_width,
    input int tr_err,
    input int slip_x,
    input int slip_y,
    input int format_active,
    input int scan_est,
    output int expected_est
  );

  localparam int CLIP_W = $clog2(LANES) + 1;

  // state changes, and what ended the lock or the acquisition
  covergroup cg_seq @(posedge clk);
    cp_change: coverpoint st_seq_state iff (rst_n) {
      bins idle_signal = (0 => 1);
      bins signal_scan = (1 => 2);
      bins scan_timing = (2 => 3);
      bins timing_cma = (3 => 4);
      bins cma_freq = (4 => 5);
      bins freq_radius = (5 => 6);
      bins freq_dd = (5 => 7);
      bins radius_dd = (6 => 7);
      bins dd_locked = (7 => 8);
      bins locked_signal = (8 => 1);
      bins scan_signal = (2 => 1);
      bins timing_signal = (3 => 1);
      bins cma_signal = (4 => 1);
      bins freq_signal = (5 => 1);
      bins radius_signal = (6 => 1);
      bins dd_signal = (7 => 1);
      bins freq_cma = (5 => 4);
      bins radius_cma = (6 => 4);
      bins dd_cma = (7 => 4);
      bins locked_cma = (8 => 4);
      bins signal_idle = (1 => 0);
      bins scan_idle = (2 => 0);
      bins timing_idle = (3 => 0);
      bins cma_idle = (4 => 0);
      bins freq_idle = (5 => 0);
      bins radius_idle = (6 => 0);
      bins dd_idle = (7 => 0);
      bins locked_idle = (8 => 0);
    }
    // The causes are sampled in the clock that leaves LOCKED, because entering SIGNAL clears the
    // run counts behind them before ev_lock_lost is raised.
    cp_lock_loss: coverpoint {st_los, regs_stall, loss_clip, loss_slip, loss_timing, pmon_snr_low}
        iff (rst_n && lost) {
      wildcard bins signal = {6'b1?????};
      wildcard bins stall = {6'b01????};
      wildcard bins clipping = {6'b001???};
      wildcard bins slips = {6'b0001??};
      wildcard bins timing = {6'b00001?};
      wildcard bins snr = {6'b000001};
    }
    cp_time_out: coverpoint st_seq_state iff (rst_n && cfg_ctrl_auto && timed_out && !st_los && !regs_stall) {
      bins signal = {1};
      bins scan = {2};
      bins timing = {3};
      bins cma = {4};
      bins freq = {5};
      bins radius = {6};
      bins dd = {7};
    }
  endgroup

  cg_seq seq_cover = new;

  chandle seq;
  longint cycle;
  longint words;
  int expected_flags;
  int expected_est;
  logic [3:0] last_state;
  int model_state;

  longint trace_at;
  bit model_scan_done;
  int model_scan_est;
  bit model_snr_low;

  initial begin
    if (!$value$plusargs("SEQ_TRACE=%d", trace_at)) trace_at = -100;
    seq = ldbm_dpi_seq_new(LANES);
    cycle = 0;
    words = 0;
  end

  function automatic int seen_flags();
    return int'(st_seq_state) | (int'(st_locked) << 4) | (int'(seq_llr_en) << 5) |
        (int'(seq_tr_en) << 6) | (int'(seq_foe_en) << 7) | (int'(seq_cpr_en) << 8) |
        (int'(seq_mimo_mode) << 9) | (int'(seq_mimo_init) << 11) | (int'(scan_start) << 12) |
        (int'(scan_abort) << 13) | (int'(seq_bank_req) << 14) | (int'(inc_reacq) << 15) |
        (int'(ev_lock_lost) << 16) | (int'(ev_locked) << 17) | (int'(scan_host_done) << 18) |
        (int'(seq_foe_track) << 19);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !compare_on) seq_model_known = 1'b0;
    if (!rst_n) begin
      ldbm_dpi_seq_reset(seq);
      last_state = '0;
      model_state = 0;
      seq_model_flags = 0;
      seq_model_known = 1'b1;
      model_scan_est = 0;
    end else if (compare_on) begin
      int flags;
      // four counts of log2(L) + 1 bits, 36 at L = 256
      bit [63:0] clip;

      if (st_seq_state != last_state)
        $display("seq state %0d at clock %0d, word %0d", st_seq_state, cycle, words);
      last_state = st_seq_state;
      if (adc_valid) words++;

      // the model gives the outputs of this clock, then takes its decisions
      ldbm_dpi_seq_cfg(seq, {cfg_seq_to_dd, cfg_seq_to_radius, cfg_seq_to_freq, cfg_seq_to_cma,
                             cfg_seq_to_timing, cfg_seq_to_scan, cfg_seq_to_signal},
                       int'(cfg_seq_slip_max), int'(cfg_seq_tr_err_max),
                       int'(cfg_ing_ctrl_clip_freeze), int'(cfg_ing_los_thresh),
                       int'(cfg_foe_ctrl_log2_avg));
      // The scan result is the scan model's. A start in the clock of a due result drops it, as the
      // scan monitor does, whichever of the two monitors runs first at this edge.
      model_scan_done = scan_done;
      if (!scan_model_on) model_scan_est = int'(scan_est);
      else model_scan_done = 1'b0;
      while (scan_result_clock.size() != 0 && scan_result_clock[0] <= cycle) begin
        if (scan_result_clock[0] == cycle && !scan_start) begin
          model_scan_done = 1'b1;
          model_scan_est  = scan_result_est[0];
        end
        void'(scan_result_clock.pop_front());
        void'(scan_result_est.pop_front());
      end
      // the SNR-low flag is the monitor model's, which the monitor compares with the design's
      model_snr_low = pmon_snr_low;
      if (snr_model_on) model_snr_low = snr_flag_clock <= cycle ? snr_flag_value : snr_flag_prev;
      flags = int'(cfg_ctrl_auto) | (int'(adc_valid) << 1) | (int'(st_los) << 2) |
          (int'(regs_stall) << 3) | (int'(scan_bin_valid) << 4) | (int'(scan_bin_half) << 5) |
          (int'(inc_cma_restart) << 6) | (int'(model_snr_low) << 7) | (int'(regs_format_done) << 8) |
          (int'(model_scan_done) << 9) | (int'(regs_bank_done) << 10) | (int'(host_scan_start) << 11);
      clip = '0;
      clip[0+:CLIP_W] = inc_clip_xi;
      clip[CLIP_W+:CLIP_W] = inc_clip_xq;
      clip[2*CLIP_W+:CLIP_W] = inc_clip_yi;
      clip[3*CLIP_W+:CLIP_W] = inc_clip_yq;
      // the counts of a word reach the sequencer log2(L) + 1 clocks after it entered the ingress
      if (clip_model_on) begin
        bit [63:0] model_clip;
        model_clip = '0;
        foreach (clip_word_clock[k])
          if (clip_word_clock[k] == cycle - CLIP_W) model_clip = clip_word_counts[k];
        checks++;
        if ($isunknown(clip) || clip != model_clip)
          fail($sformatf("clip counts %h at the sequencer in clock %0d, model %h", clip, cycle, model_clip));
        clip = model_clip;
      end
      expected_flags = ldbm_dpi_seq_clock(
          seq,
          flags,
          st_ing_power,
          clip,
          CLIP_W,
          int'(st_tr_err),
          int'(inc_slip_x),
          int'(inc_slip_y),
          int'(regs_format_active),
          model_scan_est,
          expected_est
      );
      // +SEQ_TRACE=clock prints the inputs and outputs around that clock
      if (trace_at >= 0 && cycle >= trace_at - 8 && cycle <= trace_at + 4)
        $display("seq trace %0d: inputs %03h est %0d tr_err %0d, outputs %05h, model %05h", cycle,
                 flags & 12'hFFF, $signed(scan_est), $signed(st_tr_err), seen_flags(), expected_flags);
      if (expected_flags[15]) begin
        seq_model_reacq++;
        seq_model_reacq_from.push_back(model_state);
        seq_model_reacq_cycle = cycle;
      end
      if (expected_flags[13]) begin
        seq_model_abort++;
        seq_model_abort_cycle = cycle;
      end
      if (expected_flags[16]) seq_model_lost++;
      if (expected_flags[17]) seq_model_locked++;
      model_state = expected_flags & 15;
      seq_model_flags = expected_flags;
      seq_model_known = 1'b1;
      seq_model_est = int'($signed(16'(expected_est)));
      checks++;
      if ($isunknown(seen_flags()) || seen_flags() != expected_flags || int'(seq_scan_est) != expected_est)
        fail($sformatf(
             "sequencer at clock %0d: outputs %05h scan_est %0d, model %05h scan_est %0d",
             cycle,
             seen_flags(),
             $signed(seq_scan_est),
             expected_flags,
             $signed(16'(expected_est))
             ));
    end
  end

endmodule
