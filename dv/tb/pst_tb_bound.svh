// Lookup answer-time monitor

bit bound_enable = 1;
longint bound_cycle = 0;
bit bound_open[NUM_PORTS][16];
longint bound_accept[NUM_PORTS][16];
longint bound_timeout[NUM_PORTS][16];
int bound_invs[NUM_PORTS][16];
bit [47:0] bound_va[NUM_PORTS][16];
int bound_worst = 0;
int bound_worst_port = 0;
bit [47:0] bound_worst_va = 0;
longint bound_worst_limit = 0;
longint bound_answered = 0;
int bound_late = 0;
int bound_inv_busy = 0;
int bound_flushes_now = 0;

// Slice resources of both builds
localparam int BOUND_MSHRS = 8;
localparam int BOUND_WAITERS = 16;
localparam int BOUND_REPLAYS = 4;
localparam int BOUND_INQ = 4;
localparam int BOUND_WALKS_PER_MSHR = 6;

longint bound_t_end = 8 * NUM_WALKERS + 32;

// Corrupt L1 entries made since reset, counted by the bound injectors. Any of
// them can be cleared under any open lookup, so each widens every bound.
int bound_l1_flips = 0;

initial begin
  if ($test$plusargs("no_bound_check")) bound_enable = 0;
  void'($value$plusargs("bound_t_end=%d", bound_t_end));
end

// L2 part of one request, with one more walk per invalidation for every walk
// counted in W
function automatic longint bound_t_l2(longint timeout, int invs);
  longint t_walk, w, f, m, c;
  int rounds, a, g;
  t_walk = timeout + bound_t_end;
  rounds = (NUM_SLICES * BOUND_MSHRS + NUM_WALKERS - 1) / NUM_WALKERS + 1;
  w = rounds * (1 + invs) * t_walk + 2 * NUM_SLICES * BOUND_MSHRS;
  f = BOUND_WAITERS * (NUM_SLICES + 4);
  m = BOUND_WALKS_PER_MSHR * (w + f + 3) + 3 * BOUND_MSHRS + 3;
  a = 2 * NUM_CORES - 1 + BOUND_INQ + 3 + BOUND_REPLAYS;
  g = (a + 1 + BOUND_MSHRS - 1) / BOUND_MSHRS;
  c = (a + 1) * (NUM_SLICES + 12) + 12;
  return (g + 1) * m + c;
endfunction

// Answer-time bound of a lookup, T_L1 + R_L1 * T_L2. Every invalidation and
// every corrupt L1 entry adds one L2 request to R_L1, and to a data lookup
// also one free-entry round of 9 * T_L2 to T_L1.
function automatic longint bound_allowed(longint timeout, int invs, bit fetch, int corrupt);
  longint t_l2, t_l1, r_l1;
  if (timeout == 0) return 64'h7FFF_FFFF_FFFF_FFFF;
  t_l2 = bound_t_l2(timeout, invs);
  t_l1 = fetch ? 61 + 16 * t_l2 : 205 + 70 * t_l2 + 9 * longint'(invs + corrupt) * t_l2;
  r_l1 = 2 + invs + corrupt;
  return t_l1 + r_l1 * t_l2;
endfunction

function automatic longint bound_limit(int port, int id);
  return bound_allowed(bound_timeout[port][id], bound_invs[port][id], port % 3 == 0,
                       bound_l1_flips);
endfunction

function automatic void bound_report_late(int port, int id, longint seen, string what);
  bound_late++;
  fail($sformatf(
       "port %0d id %0d va %h accepted cycle %0d: %s after %0d cycles, bound %0d",
       port,
       id,
       bound_va[port][id],
       bound_accept[port][id],
       what,
       seen,
       bound_limit(port, id)
       ));
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int p = 0; p < NUM_PORTS; p++) for (int i = 0; i < 16; i++) bound_open[p][i] = 0;
    bound_inv_busy = 0;
    bound_l1_flips = 0;
  end else begin
    bound_cycle++;

    // Close answered lookups
    for (int p = 0; p < NUM_PORTS; p++) begin
      int id;
      longint seen;
      id = lk_rsp_id[p*LK_ID_W+:LK_ID_W];
      if (lk_rsp_valid[p] && bound_open[p][id]) begin
        seen = bound_cycle - bound_accept[p][id];
        bound_open[p][id] = 0;
        bound_answered++;
        if (seen > bound_worst) begin
          bound_worst = int'(seen);
          bound_worst_port = p;
          bound_worst_va = bound_va[p][id];
          bound_worst_limit = bound_limit(p, id);
        end
        if (bound_enable && seen > bound_limit(p, id)) bound_report_late(p, id, seen, "answered");
      end
    end

    // Widen the bound of open lookups for invalidations and a longer walk limit
    for (int c = 0; c < NUM_CORES; c++) if (inv_done[c] && bound_inv_busy > 0) bound_inv_busy--;
    for (int c = 0; c < NUM_CORES; c++)
      if (inv_req_valid[c] && inv_req_ready[c]) begin
        bound_inv_busy++;
        for (int p = 0; p < NUM_PORTS; p++)
          for (int i = 0; i < 16; i++) if (bound_open[p][i]) bound_invs[p][i]++;
      end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 16; i++)
        if (bound_open[p][i] && bound_timeout[p][i] != 0 &&
            (reg_timeout == 0 || reg_timeout > bound_timeout[p][i]))
          bound_timeout[p][i] = reg_timeout;

    // Close cancelled lookups, and widen the bound of the others by one
    // invalidation per flush. A lookup accepted in the flush cycle counts it too.
    bound_flushes_now = 0;
    for (int c = 0; c < NUM_CORES; c++)
      if (lk_flush_valid[c] && lk_flush_ports[3*c+:3] != 0) begin
        bound_flushes_now++;
        for (int k = 0; k < 3; k++)
          if (lk_flush_ports[3*c+k]) for (int i = 0; i < 16; i++) bound_open[3*c+k][i] = 0;
      end
    if (bound_flushes_now > 0)
      for (int p = 0; p < NUM_PORTS; p++)
        for (int i = 0; i < 16; i++) if (bound_open[p][i]) bound_invs[p][i] += bound_flushes_now;

    // Open accepted lookups
    for (int p = 0; p < NUM_PORTS; p++) begin
      int id;
      id = lk_req_id[p*LK_ID_W+:LK_ID_W];
      if (lk_req_valid[p] && lk_req_ready[p]) begin
        bound_open[p][id] = 1;
        bound_accept[p][id] = bound_cycle;
        bound_timeout[p][id] = reg_timeout;
        bound_invs[p][id] = bound_inv_busy + bound_flushes_now;
        bound_va[p][id] = lk_req_va[p*VA_W+:VA_W];
      end
    end

    // Flag lookups past their bound while still open
    if (bound_enable && bound_cycle % 64 == 0)
      for (int p = 0; p < NUM_PORTS; p++)
        for (int i = 0; i < 16; i++)
          if (bound_open[p][i] && bound_cycle - bound_accept[p][i] > bound_limit(p, i)) begin
            bound_report_late(p, i, bound_cycle - bound_accept[p][i], "still unanswered");
            bound_open[p][i] = 0;
          end
  end
end

// Report the worst answer time and every lookup left open
function automatic void bound_final();
  int left = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < 16; i++)
      if (bound_open[p][i]) begin
        left++;
        if (bound_enable) bound_report_late(p, i, bound_cycle - bound_accept[p][i], "never answered");
      end
  $display(
      "answer-time monitor: %0d lookups answered, worst %0d cycles (port %0d, va %h, bound %0d), %0d late, %0d open at the end%s",
      bound_answered, bound_worst, bound_worst_port, bound_worst_va, bound_worst_limit, bound_late,
      left, bound_enable ? "" : ", checks off");
endfunction
