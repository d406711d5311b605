module tb_scan_mon #(
    parameter int LANES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [8*LANES-1:0] scan_band_x,
    input logic [8*LANES-1:0] scan_band_y,
    input logic               scan_bin_valid,
    input logic               scan_bin_half,
    input logic               scan_start,
    input logic               scan_abort,
    input logic [        3:0] cfg_scan_ctrl_log2_blocks,
    input logic [       15:0] cfg_scan_step_coarse,
    input logic [       15:0] cfg_scan_step_fine,
    input logic               scan_busy,
    input logic               scan_done,
    input logic [       15:0] scan_est,
    input logic [       31:0] st_scan_cost
);

  import ldb_tb_pkg::*;
  import tb_acq_pkg::*;

  localparam int MAX_LANES = 256;

  import "DPI-C" function chandle ldbm_dpi_scan_new(input int lanes);
  import "DPI-C" function void ldbm_dpi_scan_start(
    input chandle handle,
    input int log2_blocks,
    input int coarse,
    input int fine
  );
  import "DPI-C" function void ldbm_dpi_scan_abort(input chandle handle);
  import "DPI-C" function int ldbm_dpi_scan_busy(input chandle handle);
  import "DPI-C" function int ldbm_dpi_scan_half(
    input chandle handle,
    input int half,
    input bit [8*MAX_LANES-1:0] band_x,
    input bit [8*MAX_LANES-1:0] band_y
  );
  import "DPI-C" function int ldbm_dpi_scan_estimate(input chandle handle);
  import "DPI-C" function int ldbm_dpi_scan_cost(input chandle handle);
  import "DPI-C" function int ldbm_dpi_scan_winner(input chandle handle);

  // from the clock-1 bins of the last block as the unit samples them, T_D less its port stage
  localparam int DONE_DELAY = $clog2(LANES) + 25;

  chandle scan;
  longint cycle;
  longint start_cycle;
  longint done_due[$];
  logic [15:0] held_est;
  logic [31:0] held_cost;
  logic [15:0] due_est[$];
  logic [31:0] due_cost[$];
  int due_winner[$];
  bit block_used;

  initial begin
    scan = ldbm_dpi_scan_new(LANES);
    scan_model_on = 1'b1;
    cycle = 0;
  end

  task automatic expect_equal(input string what, input longint seen, input longint want);
    checks++;
    if (seen != want) fail($sformatf("scan %s: design %0d, model %0d (clock %0d)", what, seen, want, cycle));
  endtask

  // the inputs of the clock before, as the unit samples them at its port
  logic [8*LANES-1:0] band_x_q;
  logic [8*LANES-1:0] band_y_q;
  logic bin_valid_q;
  logic bin_half_q;
  logic start_q;
  logic abort_q;
  logic [3:0] log2_blocks_q;
  logic [15:0] step_coarse_q;
  logic [15:0] step_fine_q;

  always @(posedge clk) begin
    band_x_q      <= scan_band_x;
    band_y_q      <= scan_band_y;
    bin_valid_q   <= rst_n && scan_bin_valid;
    bin_half_q    <= rst_n && scan_bin_half;
    start_q       <= rst_n && scan_start;
    abort_q       <= rst_n && scan_abort;
    log2_blocks_q <= cfg_scan_ctrl_log2_blocks;
    step_coarse_q <= cfg_scan_step_coarse;
    step_fine_q   <= cfg_scan_step_fine;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      ldbm_dpi_scan_abort(scan);
      scan_result_clock.delete();
      scan_result_est.delete();
      done_due.delete();
      due_est.delete();
      due_cost.delete();
      due_winner.delete();
      held_est = '0;
      held_cost = '0;
      block_used = 1'b0;
      start_cycle = -1;
    end else if (compare_on) begin
      // bins of this clock belong to the scan that ran before any start in it
      if (bin_valid_q && !bin_half_q) begin
        block_used = ldbm_dpi_scan_busy(scan) != 0;
        if (block_used)
          void'(ldbm_dpi_scan_half(
              scan, 0, (8 * MAX_LANES)'(band_x_q), (8 * MAX_LANES)'(band_y_q)
          ));
      end
      if (bin_valid_q && bin_half_q && block_used) begin
        if (ldbm_dpi_scan_half(
                scan, 1, (8 * MAX_LANES)'(band_x_q), (8 * MAX_LANES)'(band_y_q)
            ) != 0) begin
          done_due.push_back(cycle + DONE_DELAY);
          scan_model_due = cycle + DONE_DELAY;
          scan_result_clock.push_back(cycle + DONE_DELAY);
          scan_result_est.push_back(ldbm_dpi_scan_estimate(scan));
          due_est.push_back(16'(ldbm_dpi_scan_estimate(scan)));
          due_cost.push_back(32'(ldbm_dpi_scan_cost(scan)));
          due_winner.push_back(ldbm_dpi_scan_winner(scan));
        end
      end
      // An abandoned scan gives no done. An abort in the clock of scan_done comes after the scan
      // stopped being busy, so that done stands.
      if (start_q || (abort_q && !(done_due.size() != 0 && done_due[0] == cycle))) begin
        while (scan_result_clock.size() != 0 && scan_result_clock[$] > cycle) begin
          void'(scan_result_clock.pop_back());
          void'(scan_result_est.pop_back());
        end
        done_due.delete();
        due_est.delete();
        due_cost.delete();
        due_winner.delete();
      end
      if (abort_q) begin
        ldbm_dpi_scan_abort(scan);
        block_used = 1'b0;
      end
      if (start_q) begin
        ldbm_dpi_scan_start(scan, int'(log2_blocks_q), int'(step_coarse_q), int'(step_fine_q));
        block_used  = 1'b0;
        start_cycle = cycle;
      end

      // done, results and busy against the model
      if (done_due.size() != 0 && done_due[0] == cycle) begin
        expect_equal("done", scan_done, 1);
        held_est  = due_est.pop_front();
        held_cost = due_cost.pop_front();
        scan_model_estimate = int'($signed(held_est));
        scan_model_cost = longint'(held_cost);
        scan_model_done++;
        if (scan_model_estimate != due_winner[0]) begin
          scan_refined++;
          scan_offsets[scan_model_estimate-due_winner[0]] = 1'b1;
        end
        void'(due_winner.pop_front());
        void'(done_due.pop_front());
        expect_equal("estimate", $signed(scan_est), $signed(held_est));
        expect_equal("cost", st_scan_cost, held_cost);
        expect_equal("busy at done", scan_busy, 1);
        $display("scan done at clock %0d: estimate %0d ps/nm, cost %0d", cycle, $signed(held_est),
                 held_cost);
      end else begin
        if (scan_done) expect_equal("done", scan_done, 0);
        if (done_due.size() != 0 && done_due[0] == cycle + 1) expect_equal("busy before done", scan_busy, 1);
        if (scan_est !== held_est || st_scan_cost !== held_cost)
          expect_equal("held result", {scan_est, st_scan_cost}, {held_est, held_cost});
      end
      if (start_cycle == cycle - 1) expect_equal("busy after start", scan_busy, 1);
    end
  end

endmodule
