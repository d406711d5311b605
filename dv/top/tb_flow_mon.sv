module tb_flow_mon #(
    parameter int LANES = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_eff_llr_en,
    input logic       pk_valid_in,
    input logic [1:0] pk_format_in,
    input logic       m_axis_tvalid,
    input logic       m_axis_tready,
    input logic       inc_overflow
);

  import ldb_tb_pkg::*;
  import tb_top_pkg::*;

  import "DPI-C" function chandle ldbm_flow_new(input int lanes);
  import "DPI-C" function void ldbm_flow_reset(input chandle handle);
  import "DPI-C" function int ldbm_flow_head(
    input chandle handle,
    output int number,
    output int overflow
  );
  import "DPI-C" function void ldbm_flow_clock(
    input chandle handle,
    input int enable,
    input int valid,
    input int format,
    input int ready
  );
  import "DPI-C" function int ldbm_flow_dropped(input chandle handle);

  chandle flow;
  int last_taken;

  initial flow = ldbm_flow_new(LANES);

  // TVALID and inc_overflow against the fifo model in every clock, which is given the packer input and TREADY
  always @(posedge clk) begin
    int number;
    int overflow;
    bit valid;
    if (!rst_n) begin
      ldbm_flow_reset(flow);
      last_taken = -1;
      flow_gap <= 0;
      flow_drops <= 0;
    end else begin
      valid = ldbm_flow_head(flow, number, overflow) != 0;
      if (flow_checks_on) begin
        checks++;
        if (m_axis_tvalid !== valid || inc_overflow !== overflow[0])
          fail($sformatf("output fifo: TVALID %b and inc_overflow %b, the model has %b and %b",
                         m_axis_tvalid, inc_overflow, valid, overflow[0]));
      end
      if (valid && m_axis_tready) last_taken = number;
      ldbm_flow_clock(flow, int'(cfg_eff_llr_en), int'(pk_valid_in), int'(pk_format_in), int'(m_axis_tready));

      // beats dropped ahead of the head beat of the next clock
      valid = ldbm_flow_head(flow, number, overflow) != 0;
      flow_gap <= valid ? number - last_taken - 1 : 0;
      flow_drops <= ldbm_flow_dropped(flow);
    end
  end

endmodule
