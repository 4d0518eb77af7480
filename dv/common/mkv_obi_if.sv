// OBI 32-bit bus signals between a testbench class and a manager or subordinate port.
// Classes sample on posedge clk and drive with nonblocking assignments.
interface mkv_obi_if (
    input logic clk,
    input logic rst_n
);
  logic        req;
  logic        gnt;
  logic [31:0] addr;
  logic        we;
  logic [ 3:0] be;
  logic [31:0] wdata;
  logic        rvalid;
  logic [31:0] rdata;
  logic        err;
  logic        stray;  // bench marker: this rvalid is an unasked response (mkv_obi_mem)
endinterface
