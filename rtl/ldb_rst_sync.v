`default_nettype none

module ldb_rst_sync #(
    parameter integer COPIES = 1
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

  // One flop per copy, all loaded from the settled second stage, so every copy is released in
  // the same clock. Copies fed from the first stage could resolve a metastable value apart. The
  // keep stops synthesis from merging them.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg copy_q;

      always @(posedge clk or negedge rst_n_in) begin
        if (!rst_n_in) begin
          copy_q <= 1'b0;
        end else begin
          copy_q <= sync_q;
        end
      end

      assign rst_n_out[copy] = copy_q;
    end
  endgenerate

endmodule

`default_nettype wire
