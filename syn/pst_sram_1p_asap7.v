// One-port RAM wrapper on ASAP7 fakeram macros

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
  localparam MACRO_W = 64;
  localparam MACRO_DEPTH = 128;
  localparam NUM_MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = NUM_MACROS * MACRO_W;

  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  wire [PAD_W-1:0] macro_wdata;
  wire [PAD_W-1:0] macro_rdata;

  // Pad the word to whole macros
  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign macro_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_nopad
      assign macro_wdata = wdata;
    end
  endgenerate

  // Slice the word across 128x64 macros
  genvar m;
  generate
    if (DEPTH != MACRO_DEPTH) begin : g_bad_depth
      // Stop elaboration, because only 128-word macros are mapped
      pst_sram_1p_unsupported_depth u_unsupported ();
    end
    for (m = 0; m < NUM_MACROS; m = m + 1) begin : g_macro
      fakeram7_128x64 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(macro_wdata[m*MACRO_W+:MACRO_W]),
          .rd_out(macro_rdata[m*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  assign rdata = macro_rdata[WIDTH-1:0];

endmodule
