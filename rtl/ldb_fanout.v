`default_nettype none

module ldb_fanout #(
    parameter integer WIDTH = 1,
    parameter integer LEAVES = 16,
    parameter integer DEPTH = 2,
    parameter integer BRANCH = 32,
    parameter integer RESET = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire                    clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       WIDTH-1:0] din,
    output wire [LEAVES*WIDTH-1:0] dout
);

  // copies in stage s of DEPTH stages, the last stage holding LEAVES
  function integer stage_copies;
    input integer stage;
    integer copies;
    integer level;
    begin
      copies = LEAVES;
      for (level = DEPTH; level > stage; level = level - 1) begin
        copies = (copies + BRANCH - 1) / BRANCH;
      end
      stage_copies = copies;
    end
  endfunction

  // Every stage holds its own copies, so no register drives more than BRANCH loads. The keep
  // stops synthesis from merging the copies back into one register.
  genvar stage;
  genvar copy;
  generate
    for (stage = 1; stage <= DEPTH; stage = stage + 1) begin : g_stage
      localparam integer COPIES = stage_copies(stage);
      wire [COPIES*WIDTH-1:0] value;

      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        (* keep *) reg [WIDTH-1:0] copy_q;
        wire [WIDTH-1:0] parent;

        if (stage == 1) begin : g_root
          assign parent = din;
        end else begin : g_inner
          assign parent = g_stage[stage-1].value[(copy/BRANCH)*WIDTH+:WIDTH];
        end

        if (RESET != 0) begin : g_reset
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              copy_q <= RESET_VALUE;
            end else begin
              copy_q <= parent;
            end
          end
        end else begin : g_plain
          always @(posedge clk) begin
            copy_q <= parent;
          end
        end

        assign value[copy*WIDTH+:WIDTH] = copy_q;
      end
    end
  endgenerate

  assign dout = g_stage[DEPTH].value;

  // the root is driven by din alone, so din must not feed more than BRANCH copies
  initial begin
    if (stage_copies(1) > BRANCH) begin
      $error("ldb_fanout: %0d leaves need more than %0d stages", LEAVES, DEPTH);
    end
  end

endmodule

`default_nettype wire
