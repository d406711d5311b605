module tb_eff_mon (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        regs_commit_busy,
    input logic        seq_llr_en,
    input logic        seq_tr_en,
    input logic        seq_foe_en,
    input logic        seq_cpr_en,
    input logic [ 1:0] seq_mimo_mode,
    input logic        seq_foe_track,
    input logic [ 3:0] st_seq_state,
    input logic        cfg_eff_llr_en,
    input logic        cfg_eff_tr_en,
    input logic        cfg_eff_foe_en,
    input logic        cfg_eff_cpr_en,
    input logic [ 1:0] cfg_eff_mimo_mode,
    input logic        cfg_foe_ctrl_acq,
    input logic        cfg_foe_ctrl_track,
    input logic        cfg_foe_ctrl_freeze
);

  import ldb_tb_pkg::*;
  import tb_eff_pkg::*;

  localparam int FREQ_ACQ = 5;

  // host copies of the fields, as the writes left them
  logic [6:0] host_ctrl;
  logic host_acq;
  logic host_track;
  logic host_freeze;
  logic [1:0] shadow_format;
  logic [1:0] active_format;
  logic [1:0] committed_format;
  // a commit that changes the format, from the clock after its write until COMMIT_BUSY falls
  bit format_hold;
  bit busy_seen;
  // clocks where the page leaves the value open: the write's own clock and the clock of the fall
  bit llr_open;
  bit busy_before;
  // the copies above hold nothing before the first reset
  bit reset_seen;
  int reported;
  longint clock_index;

  initial begin
    reset_seen = 1'b0;
    clock_index = 0;
  end

  function automatic void mismatch(input string what);
    if (reported < 10) fail(what);
    else errors++;
    reported++;
  endfunction

  always @(posedge clk) begin
    clock_index <= clock_index + 1;
    if (rst_n && psel && penable && pready && pwrite && !pslverr) begin
      apb_write_clock = clock_index;
      apb_write_address = paddr;
    end
    llr_open = 1'b0;
    if (!rst_n) begin
      reset_seen = 1'b1;
      host_ctrl = '0;
      host_acq = 1'b1;
      host_track = 1'b0;
      host_freeze = 1'b0;
      shadow_format = '0;
      active_format = '0;
      format_hold = 1'b0;
      busy_seen = 1'b0;
      busy_before = 1'b0;
    end else begin
      if (format_hold && busy_before && !regs_commit_busy) begin
        format_hold = 1'b0;
        llr_open = 1'b1;
      end
      if (busy_before && !regs_commit_busy) active_format = committed_format;
      busy_before = regs_commit_busy;
      if (psel && penable && pready && pwrite && !pslverr) begin
        if (paddr[15:2] == ADDR_CTRL[15:2] && pstrb[0]) host_ctrl = pwdata[6:0];
        if (paddr[15:2] == ADDR_FOE_CTRL[15:2] && pstrb[2]) begin
          host_acq = pwdata[FOE_CTRL_ACQ_BIT];
          host_track = pwdata[FOE_CTRL_TRACK_BIT];
          host_freeze = pwdata[FOE_CTRL_FREEZE_BIT];
        end
        if (paddr[15:2] == ADDR_FORMAT[15:2] && pstrb[0]) shadow_format = pwdata[1:0];
        if (paddr[15:2] == ADDR_COMMIT[15:2] && pstrb[0] && pwdata[0]) begin
          committed_format = shadow_format;
          if (shadow_format != active_format) begin
            format_hold = 1'b1;
            llr_open = 1'b1;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n || !reset_seen || !tb_acq_pkg::compare_on) begin
      eff_known = 1'b0;
    end else begin
      bit auto_mode;
      int want[EFF_FIELDS];
      int seen[EFF_FIELDS];
      auto_mode = host_ctrl[0];
      want[EFF_LLR] = int'((auto_mode ? seq_llr_en : host_ctrl[1]) && !format_hold);
      want[EFF_TR] = int'(auto_mode ? seq_tr_en : host_ctrl[2]);
      want[EFF_FOE] = int'(auto_mode ? seq_foe_en : host_ctrl[3]);
      want[EFF_CPR] = int'(auto_mode ? seq_cpr_en : host_ctrl[4]);
      want[EFF_MIMO] = int'(auto_mode ? seq_mimo_mode : host_ctrl[6:5]);
      want[EFF_ACQ] = int'(auto_mode ? st_seq_state == 4'(FREQ_ACQ) : host_acq);
      want[EFF_TRACK] = int'(auto_mode ? seq_foe_track : host_track);
      want[EFF_FREEZE] = int'(!auto_mode && host_freeze);
      seen = '{int'(cfg_eff_llr_en), int'(cfg_eff_tr_en), int'(cfg_eff_foe_en), int'(cfg_eff_cpr_en),
               int'(cfg_eff_mimo_mode), int'(cfg_foe_ctrl_acq), int'(cfg_foe_ctrl_track),
               int'(cfg_foe_ctrl_freeze)};
      checks++;
      eff_regs_checks++;
      if ($isunknown({cfg_eff_llr_en, cfg_eff_tr_en, cfg_eff_foe_en, cfg_eff_cpr_en, cfg_eff_mimo_mode,
                      cfg_foe_ctrl_acq, cfg_foe_ctrl_track, cfg_foe_ctrl_freeze})) begin
        mismatch("effective fields have unknown bits");
      end else begin
        for (int f = 0; f < EFF_FIELDS; f++)
          if (seen[f] != want[f] && !(f == EFF_LLR && llr_open))
            mismatch($sformatf(
                     "effective field %0d is %0d, expected %0d (AUTO %b, state %0d, format commit %b)",
                     f,
                     seen[f],
                     want[f],
                     auto_mode,
                     st_seq_state,
                     format_hold
                     ));
      end
      eff_value = seen;
      eff_known = 1'b1;
    end
  end

endmodule
