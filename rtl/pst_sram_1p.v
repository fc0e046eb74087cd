// One-port RAM wrapper

module pst_sram_1p (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 128;
  parameter WIDTH = 64;

  `include "pst_defs.vh"

  localparam ADDR_W = (DEPTH > 2) ? $clog2(DEPTH) : 1;

  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  // Read or write one word
  always @(posedge clk) begin
    if (ce) begin
      if (we) mem[addr] <= wdata;
      else rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

endmodule
