// Update engine checker

module pst_adupd_sva #(
    parameter NUM_WALKERS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic walk_valid,
    input logic walk_ready,
    input logic [2:0] walk_ctx,
    input logic rsp_valid,
    input logic [2:0] rsp_ctx,
    input logic [2:0] rsp_status,
    input logic [NUM_WALKERS-1:0] walk_stale,
    input logic cancel_valid,
    input logic [2:0] cancel_ctx,
    input logic xrd_valid,
    input logic [2:0] xrd_ctx,
    input logic xwr_valid,
    input logic [2:0] xwr_ctx,
    input logic xrel_valid
);

  // One request per context until its answer or cancel
  logic [NUM_WALKERS-1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int c = 0; c < NUM_WALKERS; c++) begin
        if (cancel_valid && cancel_ctx == c) pending[c] <= 1'b0;
        else if (rsp_valid && rsp_ctx == c) pending[c] <= 1'b0;
        else if (walk_valid && walk_ready && walk_ctx == c) pending[c] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!walk_ready && !rsp_valid && !xrd_valid && !xwr_valid && !xrel_valid)
      else $error("pst_adupd_sva: valid or ready high in reset");
    end
  end

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && walk_ready |-> !pending[walk_ctx]);
  a_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pending[rsp_ctx]);
  a_rsp_status :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_status <= 3'd5);

  // Stale contexts issue nothing
  a_xrd_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) xrd_valid |-> !walk_stale[xrd_ctx]);
  a_xwr_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) xwr_valid |-> !walk_stale[xwr_ctx]);

endmodule

bind pst_adupd pst_adupd_sva #(.NUM_WALKERS(NUM_WALKERS)) u_pst_adupd_sva (.*);
