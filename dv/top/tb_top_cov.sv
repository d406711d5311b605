module tb_top_cov #(
    parameter int SECTIONS = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic                  pslverr,
    input logic [          15:0] paddr,
    input logic [          31:0] pwdata,
    input logic                  regs_commit_busy,
    input logic [           3:0] st_seq_state,
    input logic [  SECTIONS-1:0] sh_sec_ctrl_bypass,
    input logic [  SECTIONS-1:0] sh_sec_ctrl_taylor2,
    input logic [5*SECTIONS-1:0] sh_sec_ctrl_taps,
    input logic [           3:0] sh_mimo_taps,
    input logic [           2:0] sh_cpr_win,
    input logic [           1:0] regs_format_active,
    input logic                  ing_valid_out,
    input logic                  st_cd_bank_sel,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [           8:0] inc_slip_x,
    input logic [           8:0] inc_slip_y,
    input logic                  inc_cma_restart
);

  import ldb_tb_pkg::ADDR_COMMIT;

  // settings of a finished commit
  covergroup cg_settings with function sample (
      int sections, int order_mix, logic [1:0] format, logic [3:0] mimo_taps, logic [2:0] cpr_win
  );
    cp_format: coverpoint format {
      bins qpsk = {0};
      bins qam16 = {1};
      bins qam64 = {2};
    }
    cp_sections: coverpoint sections {
      bins none = {0};
      bins one = {1};
      bins some[] = {[2:5]};
      bins all = {6};
    }
    cp_taylor: coverpoint order_mix {
      bins first_only = {0};
      bins mixed = {1};
      bins second_only = {2};
    }
    cp_mimo_taps: coverpoint mimo_taps {
      bins taps_7 = {[0:7]};
      bins taps_9 = {[8:9]};
      bins taps_11 = {[10:11]};
      bins taps_13 = {[12:13]};
      bins taps_15 = {[14:15]};
    }
    cp_cpr_win: coverpoint cpr_win {
      bins symbols_8 = {0};
      bins symbols_16 = {1};
      bins capped = {[2:7]};
    }
  endgroup

  covergroup cg_section_taps with function sample (logic [4:0] taps, logic second_order);
    cp_taps: coverpoint taps {
      bins taps_5 = {[0:5]};
      bins between = {[6:23]};
      bins taps_25 = {[24:31]};
    }
    cp_order: coverpoint second_order;
  endgroup

  covergroup cg_commit with function sample (logic [3:0] state);
    cp_state: coverpoint state {
      bins idle = {0};
      bins signal = {1};
      bins scan = {2};
      bins timing = {3};
      bins cma = {4};
      bins freq = {5};
      bins radius = {6};
      bins dd = {7};
      bins locked = {8};
    }
  endgroup

  // words since the last select change, and idle input clocks just before one
  covergroup cg_bank_swap with function sample (longint words, int idle_clocks);
    cp_words: coverpoint words {
      bins close = {[0:255]};
      bins apart = {[256:4095]};
      bins far = {[4096:$]};
    }
    cp_idle: coverpoint idle_clocks {
      bins streaming = {0};
      bins gaps = {[1:7]};
      bins stalled = {8};
    }
  endgroup

  covergroup cg_backpressure with function sample (int stall_clocks);
    cp_stall: coverpoint stall_clocks {
      bins one = {1};
      bins short_run = {[2:7]};
      bins long_run = {[8:63]};
      bins very_long = {[64:$]};
    }
  endgroup

  covergroup cg_tracking @(posedge clk);
    cp_slip: coverpoint {inc_slip_y != 9'd0, inc_slip_x != 9'd0} iff (rst_n) {
      bins x_only = {2'b01};
      bins y_only = {2'b10};
      bins both = {2'b11};
    }
    cp_slip_count: coverpoint inc_slip_x iff (rst_n) {
      bins single = {1};
      bins several = {[2:$]};
    }
    cp_restart: coverpoint inc_cma_restart iff (rst_n) {bins restart = {1};}
  endgroup

  cg_settings     settings = new;
  cg_section_taps section_taps = new;
  cg_commit       commit = new;
  cg_bank_swap    bank_swap = new;
  cg_backpressure backpressure = new;
  cg_tracking     tracking = new;

  logic    busy_q;
  logic    bank_q;
  longint  words_since_swap;
  logic [7:0] valid_history;
  int      stall_run;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      bank_q <= st_cd_bank_sel;
      words_since_swap <= -1;
      valid_history <= '1;
      stall_run <= 0;
    end else begin
      busy_q <= regs_commit_busy;
      bank_q <= st_cd_bank_sel;
      valid_history <= {valid_history[6:0], ing_valid_out};

      // host commits accepted
      if (psel && penable && pready && pwrite && !pslverr && paddr == ADDR_COMMIT && pwdata[0])
        commit.sample(st_seq_state);

      // settings in force once a commit ends
      if (busy_q && !regs_commit_busy) begin
        int active;
        int second;
        active = 0;
        second = 0;
        for (int section = 0; section < SECTIONS; section++) begin
          if (!sh_sec_ctrl_bypass[section]) begin
            active++;
            if (sh_sec_ctrl_taylor2[section]) second++;
            section_taps.sample(sh_sec_ctrl_taps[5*section+:5], sh_sec_ctrl_taylor2[section]);
          end
        end
        settings.sample(active, (active == 0) ? -1 : (second == 0) ? 0 : (second == active) ? 2 : 1,
                        regs_format_active, sh_mimo_taps, sh_cpr_win);
      end

      // bank select changes
      if (st_cd_bank_sel != bank_q) begin
        int idle;
        idle = 0;
        for (int clock = 0; clock < 8; clock++) if (!valid_history[clock]) idle++;
        if (words_since_swap >= 0) bank_swap.sample(words_since_swap, idle);
        words_since_swap <= 0;
      end else if (ing_valid_out && words_since_swap >= 0) begin
        words_since_swap <= words_since_swap + 1;
      end

      // output stalls, counted while a beat waits
      if (m_axis_tvalid && !m_axis_tready) begin
        stall_run <= stall_run + 1;
      end else begin
        if (stall_run > 0) backpressure.sample(stall_run);
        stall_run <= 0;
      end
    end
  end

endmodule
