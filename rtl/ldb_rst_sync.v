`default_nettype none

module ldb_rst_sync #(
    parameter integer COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_n_in,
    output wire [COPIES-1:0] rst_n_out
);

  // two scalar stages, so lint sees the first as data only and the second as the reset
  reg meta_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
    end
  end

  // The second stage is built as one flop per copy, all loaded from the first stage, so
  // every copy is released in the same clock. The keep stops synthesis from merging them.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg sync_q;

      always @(posedge clk or negedge rst_n_in) begin
        if (!rst_n_in) begin
          sync_q <= 1'b0;
        end else begin
          sync_q <= meta_q;
        end
      end

      assign rst_n_out[copy] = sync_q;
    end
  endgenerate

endmodule

`default_nettype wire
