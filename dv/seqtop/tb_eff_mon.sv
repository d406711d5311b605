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

  int host_last[EFF_FIELDS];
  bit auto_last;
  bit hold_last;
  bit open_last;
  bit last_known;

  // the sequencer-owned value of a field in automatic mode, from the model's outputs of one clock
  function automatic int model_field(input int field, input int flags);
    case (field)
      EFF_LLR: return (flags >> 5) & 1;
      EFF_TR: return (flags >> 6) & 1;
      EFF_FOE: return (flags >> 7) & 1;
      EFF_CPR: return (flags >> 8) & 1;
      EFF_MIMO: return (flags >> 9) & 3;
      EFF_ACQ: return int'((flags & 15) == FREQ_ACQ);
      EFF_TRACK: return (flags >> 19) & 1;
      default: return 0;
    endcase
  endfunction

  // Every field is a register that follows its sources one clock late. The sequencer part comes from
  // the sequencer model, whose outputs of the clock before were stored at the last rising edge.
  always @(negedge clk) begin
    if (!rst_n || !reset_seen || !tb_acq_pkg::compare_on) begin
      eff_known = 1'b0;
      last_known = 1'b0;
      open_last = 1'b1;
    end else begin
      bit open_now;
      int host_now[EFF_FIELDS];
      int want[EFF_FIELDS];
      int seen[EFF_FIELDS];
      host_now[EFF_LLR] = int'(host_ctrl[1]);
      host_now[EFF_TR] = int'(host_ctrl[2]);
      host_now[EFF_FOE] = int'(host_ctrl[3]);
      host_now[EFF_CPR] = int'(host_ctrl[4]);
      host_now[EFF_MIMO] = int'(host_ctrl[6:5]);
      host_now[EFF_ACQ] = int'(host_acq);
      host_now[EFF_TRACK] = int'(host_track);
      host_now[EFF_FREEZE] = int'(host_freeze);
      open_now = llr_open || open_last;
      seen = '{int'(cfg_eff_llr_en), int'(cfg_eff_tr_en), int'(cfg_eff_foe_en), int'(cfg_eff_cpr_en),
               int'(cfg_eff_mimo_mode), int'(cfg_foe_ctrl_acq), int'(cfg_foe_ctrl_track),
               int'(cfg_foe_ctrl_freeze)};
      if (last_known && (!auto_last || tb_acq_pkg::seq_model_known)) begin
        for (int f = 0; f < EFF_FIELDS; f++)
          want[f] = auto_last ? model_field(f, tb_acq_pkg::seq_model_flags) : host_last[f];
        if (hold_last) want[EFF_LLR] = 0;
        checks++;
        eff_regs_checks++;
        if ($isunknown({cfg_eff_llr_en, cfg_eff_tr_en, cfg_eff_foe_en, cfg_eff_cpr_en, cfg_eff_mimo_mode,
                        cfg_foe_ctrl_acq, cfg_foe_ctrl_track, cfg_foe_ctrl_freeze})) begin
          mismatch("effective fields have unknown bits");
        end else begin
          for (int f = 0; f < EFF_FIELDS; f++)
            if (seen[f] != want[f] && !(f == EFF_LLR && open_now))
              mismatch($sformatf(
                       "effective field %0d is %0d, expected %0d (AUTO %b, model state %0d, format commit %b)",
                       f,
                       seen[f],
                       want[f],
                       auto_last,
                       tb_acq_pkg::seq_model_flags & 15,
                       hold_last
                       ));
        end
        // the page leaves LLR_EN open in these clocks, so the units are held to the register block there
        if (open_now) want[EFF_LLR] = seen[EFF_LLR];
        eff_value = want;
        eff_known = 1'b1;
      end else begin
        eff_known = 1'b0;
      end
      host_last = host_now;
      auto_last = host_ctrl[0];
      hold_last = format_hold;
      open_last = llr_open;
      last_known = 1'b1;
    end
  end

endmodule
