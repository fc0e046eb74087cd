// Walker exactly-once checker

module pst_walk_once_sva #(
    parameter NUM_SLICES = 4,
    parameter NUM_WALKERS = 8,
    parameter ONCE_END_CYCLES = 8 * NUM_WALKERS + 32,
    parameter ONCE_CANCEL_CYCLES = 13
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SLICES-1:0] wreq_valid,
    input logic [NUM_SLICES-1:0] wreq_ready,
    input logic [NUM_SLICES*148-1:0] wreq,
    input logic [NUM_SLICES-1:0] wrsp_valid,
    input logic [2:0] wrsp_mshr,
    input logic [110:0] wrsp_rec,
    input logic [NUM_SLICES*8-1:0] wcancel,
    input logic sdn_bc_valid,
    input logic [67:0] sdn_bc_desc,
    input logic [19:0] csr_walk_timeout
);

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam NUM_IDS = 8;
  localparam AGE_W = 24;

  // Stop on a record width that the port list no longer matches
  initial begin
    if (WREQ_W != 148 || INVD_W != 68 || RREC_W != 111 || MSHR_SLOTS != 8)
      $fatal(1, "pst_walk_once_sva: port widths out of date");
  end

  // Requests waiting for their result, with their age and allowed age
  logic [NUM_SLICES*NUM_IDS-1:0] once_pend;
  logic [AGE_W-1:0] once_age[NUM_SLICES*NUM_IDS];
  logic [AGE_W-1:0] once_limit[NUM_SLICES*NUM_IDS];
  logic [CSR_TIMEOUT_W-1:0] once_timeout[NUM_SLICES*NUM_IDS];
  logic [WREQ_W-1:0] once_req[NUM_SLICES*NUM_IDS];
  logic [NUM_SLICES*NUM_IDS-1:0] once_stale;

  // Find the waiting requests that a descriptor stales
  always_comb begin
    for (int i = 0; i < NUM_SLICES * NUM_IDS; i++) begin
      once_stale[i] = sdn_bc_valid && pst_inv_stales_walk(
        sdn_bc_desc,
        once_req[i][MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W],
        once_req[i][MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W],
        once_req[i][MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W],
        once_req[i][MREQ_VPN_LSB+:PN_W]
      );
    end
  end

  // Keep the largest walk limit in force while a request waits, and a zero for good
  function automatic logic [CSR_TIMEOUT_W-1:0] once_widen(input logic [CSR_TIMEOUT_W-1:0] held);
    if (held == '0 || csr_walk_timeout == '0) return '0;
    return (csr_walk_timeout > held) ? csr_walk_timeout : held;
  endfunction

  // Count each request from its acceptance or from the last descriptor that stales it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      once_pend <= '0;
      for (int i = 0; i < NUM_SLICES * NUM_IDS; i++) begin
        once_age[i] <= '0;
        once_limit[i] <= '0;
        once_timeout[i] <= '0;
        once_req[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_SLICES * NUM_IDS; i++) begin
        if (once_pend[i] && once_age[i] != '1) once_age[i] <= once_age[i] + 1'b1;
        if (once_pend[i]) once_timeout[i] <= once_widen(once_timeout[i]);
        if (once_pend[i] && once_stale[i]) begin
          once_age[i]   <= 1;
          once_limit[i] <= 2;
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (wrsp_valid[s]) begin
          once_pend[s*NUM_IDS+wrsp_mshr] <= 1'b0;
          once_age[s*NUM_IDS+wrsp_mshr]  <= '0;
        end
        if (wreq_valid[s] && wreq_ready[s]) begin
          once_pend[s*NUM_IDS+wreq[s*WREQ_W+:MSHR_ID_W]] <= 1'b1;
          once_age[s*NUM_IDS+wreq[s*WREQ_W+:MSHR_ID_W]] <= 1;
          once_limit[s*NUM_IDS+wreq[s*WREQ_W+:MSHR_ID_W]] <= 1;
          once_timeout[s*NUM_IDS+wreq[s*WREQ_W+:MSHR_ID_W]] <= csr_walk_timeout;
          once_req[s*NUM_IDS+wreq[s*WREQ_W+:MSHR_ID_W]] <= wreq[s*WREQ_W+:WREQ_W];
        end
      end
    end
  end

  // Check every result against a waiting request
  logic once_owned;
  logic once_fresh;
  logic once_due;
  logic [AGE_W-1:0] once_walk;

  always_comb begin
    once_owned = 1'b1;
    once_fresh = 1'b1;
    once_due   = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wrsp_valid[s] && !once_pend[s*NUM_IDS+wrsp_mshr]) once_owned = 1'b0;
      if (wreq_valid[s] && wreq_ready[s] && once_pend[s*NUM_IDS+wreq[s*WREQ_W+:MSHR_ID_W]])
        once_fresh = 1'b0;
    end
    for (int i = 0; i < NUM_SLICES * NUM_IDS; i++) begin
      once_walk = AGE_W'(once_timeout[i]) + AGE_W'(ONCE_END_CYCLES);
      if (once_pend[i] && once_timeout[i] != '0 && once_age[i] > once_limit[i] * once_walk)
        once_due = 1'b0;
    end
  end

  // Allow one walk from acceptance, and two from a descriptor that stales the walk,
  // because the stale attempt runs to its outcome before the walk starts again
  a_once_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wrsp_valid));
  a_once_owned :
  assert property (@(posedge clk) disable iff (!rst_n) once_owned);
  a_once_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) once_fresh);
  a_once_bound :
  assert property (@(posedge clk) disable iff (!rst_n) once_due);

  // Cancels seen while a request waits, and the cycles since the first rise
  logic [NUM_SLICES*NUM_IDS-1:0] once_cancel_prev;
  logic [NUM_SLICES*NUM_IDS-1:0] once_cancel_seen;
  logic [NUM_SLICES*NUM_IDS-1:0] once_cancel_timing;
  logic [7:0] once_cancel_age[NUM_SLICES*NUM_IDS];
  logic [NUM_SLICES*NUM_IDS-1:0] once_answer;

  always_comb begin
    once_answer = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wrsp_valid[s]) once_answer[s*NUM_IDS+wrsp_mshr] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      once_cancel_prev   <= '0;
      once_cancel_seen   <= '0;
      once_cancel_timing <= '0;
      for (int i = 0; i < NUM_SLICES * NUM_IDS; i++) once_cancel_age[i] <= '0;
    end else begin
      once_cancel_prev <= wcancel;
      for (int i = 0; i < NUM_SLICES * NUM_IDS; i++) begin
        if (once_cancel_timing[i] && once_cancel_age[i] != '1)
          once_cancel_age[i] <= once_cancel_age[i] + 1'b1;
        if (once_pend[i] && wcancel[i]) once_cancel_seen[i] <= 1'b1;
        if (once_pend[i] && wcancel[i] && !once_cancel_prev[i] && !once_answer[i] &&
            !once_cancel_timing[i]) begin
          once_cancel_timing[i] <= 1'b1;
          once_cancel_age[i] <= 8'd1;
        end
        if (once_answer[i]) begin
          once_cancel_timing[i] <= 1'b0;
          once_cancel_seen[i]   <= 1'b0;
        end
      end
    end
  end

  // Answer a cancel within its bound, and only a request whose cancel was seen
  logic once_cancel_due;
  logic once_cancel_owned;

  always_comb begin
    once_cancel_due   = 1'b1;
    once_cancel_owned = 1'b1;
    for (int i = 0; i < NUM_SLICES * NUM_IDS; i++) begin
      if (once_cancel_timing[i] && once_cancel_age[i] > ONCE_CANCEL_CYCLES) once_cancel_due = 1'b0;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wrsp_valid[s] && wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED &&
          !once_cancel_seen[s*NUM_IDS+wrsp_mshr])
        once_cancel_owned = 1'b0;
    end
  end

  a_once_cancel_bound :
  assert property (@(posedge clk) disable iff (!rst_n) once_cancel_due);
  a_once_cancel_owned :
  assert property (@(posedge clk) disable iff (!rst_n) once_cancel_owned);

endmodule

bind pst_walk pst_walk_once_sva #(
    .NUM_SLICES (NUM_SLICES),
    .NUM_WALKERS(NUM_WALKERS)
) u_pst_walk_once_sva (.*);
