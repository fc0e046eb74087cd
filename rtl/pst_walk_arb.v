// Walk round-robin arbiter

module pst_walk_arb (
    clk,
    rst_n,
    req,
    accept,
    grant,
    any
);

  parameter N = 8;

  input clk;
  input rst_n;
  input [N-1:0] req;
  input accept;
  output [N-1:0] grant;
  output any;

  reg  [N-1:0] arb_mask;

  // Pick the first request at or above the pointer, else the first request
  wire [N-1:0] arb_high = req & arb_mask;
  wire [N-1:0] arb_high_pick = arb_high & (~arb_high + {{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] arb_low_pick = req & (~req + {{(N - 1) {1'b0}}, 1'b1});

  assign grant = (|arb_high) ? arb_high_pick : arb_low_pick;
  assign any   = |req;

  // Move the pointer above the winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {N{1'b1}};
    end else if (accept && any) begin
      arb_mask <= ~((grant << 1) -{{(N - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
