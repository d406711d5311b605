// apb master on the signals of the including module, driven with nonblocking
// assignments so that the design samples them cleanly at the edge

task automatic apb_transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
  @(negedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= address;
  pwdata <= write ? data : 32'h0;
  pstrb <= write ? strobe : 4'h0;
  pprot <= 3'($urandom_range(7));
  @(negedge clk);
  penable <= 1'b1;
  do @(posedge clk); while (pready !== 1'b1);
  read_data = prdata;
  error = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
endtask
