// The packer registers its valid, format and LLR enable before any logic, and the netlist
// keeps no name for those registers, so the monitor gets its own copy of the port stage.
module tb_gl_flow_stage #(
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

  logic       enable_port;
  logic       valid_port;
  logic [1:0] format_port;

  always @(posedge clk) format_port <= pk_format_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_port <= 1'b0;
      valid_port  <= 1'b0;
    end else begin
      enable_port <= cfg_eff_llr_en;
      valid_port  <= pk_valid_in;
    end
  end

  tb_flow_mon #(
      .LANES(LANES)
  ) u_flow_mon (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_eff_llr_en(enable_port),
      .pk_valid_in   (valid_port),
      .pk_format_in  (format_port),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .inc_overflow  (inc_overflow)
  );

endmodule
