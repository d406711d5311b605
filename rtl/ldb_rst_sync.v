`default_nettype none

module ldb_rst_sync #(
    parameter integer COPIES = 1,
    parameter integer DEPTH = 1
) (
    input  wire              clk,
    input  wire              rst_n_in,
    output wire [COPIES-1:0] rst_n_out
);

  // synchronizer stages
  reg meta_q;
  reg sync_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // The tree is loaded from the settled second stage only, because copies fed from the first
  // stage could resolve a metastable value apart. Every copy is cleared by rst_n_in directly and
  // takes the value of its parent one clock later, so all leaves release in the same clock.
  ldb_fanout #(
      .WIDTH      (1),
      .LEAVES     (COPIES),
      .DEPTH      (DEPTH),
      .RESET_VALUE(1'b0)
  ) u_tree (
      .clk  (clk),
      .rst_n(rst_n_in),
      .din  (sync_q),
      .dout (rst_n_out)
  );

endmodule

`default_nettype wire
