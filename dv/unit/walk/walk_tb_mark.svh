// Answer-only mark of walk requests

localparam int MarkFirstOffset = -6;
localparam int MarkLastOffset = 8;
localparam int MarkKinds = 4;
localparam int MarkSpan = MarkLastOffset - MarkFirstOffset + 1;

// Events of the one walk in flight, sampled at the clock edge
bit mk_on = 0;
longint mk_accept = -1;
longint mk_desc = -1;
longint mk_result = -1;
longint mk_fall = -1;
int mk_results = 0;
bit [RREC_W-1:0] mk_rec;
bit [15:0] mk_vmid = 0;
int mk_s1 = 0;
int mk_s2 = 0;
int mk_nt = 0;
int mk_background = 0;

always @(posedge clk) begin
  if (rst_n && mk_on) begin
    if (wreq_valid[0] && wreq_ready[0] && mk_accept < 0) mk_accept = cycle;
    if (bc_valid && mk_desc < 0) mk_desc = cycle;
    if (wrsp_valid[0]) begin
      mk_results++;
      mk_result = cycle;
      mk_rec = wrsp_rec;
    end
    if (wreq_valid[1] && wreq_ready[1]) mk_background++;

    // Count the fills of the walk's own VMID only, so that host walks beside it do not count
    if (s1_fill_valid && s1_fill[S1F_VMID_LSB+:VMID_W] == mk_vmid &&
        s1_fill[S1F_MODE_LSB+:MODE_W] == MODE_NESTED)
      mk_s1++;
    if (s2wc_fill_valid && s2wc_fill[S2F_VMID_LSB+:VMID_W] == mk_vmid) mk_s2++;
    if (ntlb_fill_valid && ntlb_fill[NTF_VMID_LSB+:VMID_W] == mk_vmid) mk_nt++;
  end
end

function automatic string mark_kind_name(int kind);
  case (kind)
    0: return "INV_S2_VMID of the walk's VMID";
    1: return "INV_GUEST_PCID of the walk's VMID and PCID";
    2: return "INV_S2_VMID of another VMID";
    default: return "INV_GUEST_VA of the walk's page";
  endcase
endfunction

// Descriptors: two that mark the walk, one that leaves it alone and one that stales it only
function automatic bit [INVD_W-1:0] mark_desc(int kind, ctx_t c, bit [35:0] va);
  case (kind)
    0: return inv_desc(INV_S2_VMID, 0, 0, c.vmid);
    1: return inv_desc(INV_GUEST_PCID, 0, c.tagid, c.vmid);
    2: return inv_desc(INV_S2_VMID, 0, 0, c.vmid ^ 16'h8000);
    default: return inv_desc(INV_GUEST_VA, va, c.tagid, c.vmid);
  endcase
endfunction

function automatic bit mark_kind_marks(int kind);
  return kind < 2;
endfunction

// Run one cold nested walk on slice 0 with a descriptor placed at a cycle
// distance from its acceptance. The issue and the broadcast start at clock
// falls, issue_wait and bc_wait falls after the first; bc_wait below 0 sends
// no descriptor. With busy set, host walks on slice 1 first take every walk
// context, so the walk is accepted only when one of them ends, and both
// waits count from the fall after the last of them is accepted.
task automatic mark_walk(ctx_t c, bit [35:0] va, bit mark, bit [INVD_W-1:0] desc, int issue_wait,
                         int bc_wait, output int s1, output int s2, output int nt,
                         input bit busy = 0, input bit [35:0] host_pages[$] = {});
  int quiet;
  bit [INVD_W-1:0] q[$];
  longint start;
  mk_accept = -1;
  mk_desc = -1;
  mk_result = -1;
  mk_results = 0;
  mk_rec = '0;
  mk_vmid = c.vmid;
  mk_s1 = 0;
  mk_s2 = 0;
  mk_nt = 0;
  mk_background = 0;
  mk_on = 1;
  if (busy) begin
    @(negedge clk);
    foreach (host_pages[k]) issue(hctx, host_pages[k], 1, 0, 1);
    while (mk_background < host_pages.size()) @(negedge clk);
  end
  @(negedge clk);
  mk_fall = cycle;
  if (bc_wait >= 0) q.push_back(desc);
  fork
    begin
      repeat (issue_wait) @(negedge clk);
      issue(c, va, 1, 0, 0, 0, mark);
    end
    begin
      if (bc_wait >= 0) begin
        repeat (bc_wait) @(negedge clk);
        broadcast(q);
      end
    end
  join

  // Wait for every result, then until no fill has come for 64 cycles
  start = cycle;
  while ((mk_results == 0 || outstanding() != 0) && cycle - start < 40000) @(posedge clk);
  quiet = 0;
  while (quiet < 64) begin
    int previous = s1wc_fill_count + s2wc_fill_count + ntlb_fill_count;
    @(posedge clk);
    if (s1wc_fill_count + s2wc_fill_count + ntlb_fill_count != previous) quiet = 0;
    else quiet++;
  end
  mk_on = 0;
  s1 = mk_s1;
  s2 = mk_s2;
  nt = mk_nt;
endtask

task automatic t_mark_accept();
  localparam int OffsetNone = MarkLastOffset + 1;
  int issue_lag, bc_lag;
  int s1, s2, nt;
  int trials = 0;
  int wrong = 0;
  int hits[MarkKinds][2][MarkSpan];
  int marked_trials = 0;
  int plain_trials = 0;
  bit [15:0] vmid = 16'h0400;
  ctx_t c;
  bit [35:0] va;

  for (int k = 0; k < MarkKinds; k++)
    for (int m = 0; m < 2; m++) for (int o = 0; o < MarkSpan; o++) hits[k][m][o] = 0;
  use_nested();

  // Check the stimulus against the marking function of the specification
  c = nctx;
  for (int k = 0; k < MarkKinds; k++)
    if (pst_inv_marks(
            mark_desc(k, c, 36'h1000), c.mode[MODE_W-1:0], c.vmid, c.tagid
        ) != mark_kind_marks(
            k
        ))
      fail($sformatf("stimulus: %s does not mark as intended", mark_kind_name(k)));

  // Time the issue and the broadcast from a clock fall to the sampling edge
  $display("mark_accept: timing a lone walk and a lone descriptor");
  c = nctx;
  c.vmid = vmid++;
  va = map_nested_at(c, new_va(0), 0, 0, GL_ALL, HL_S2);
  mark_walk(c, va, 0, mark_desc(2, c, va), 0, -1, s1, s2, nt);
  issue_lag = (mk_accept < 0) ? -1 : int'(mk_accept - mk_fall);
  $display(
      "mark_accept: lone cold nested walk answered %0d cycles after acceptance, fills S1WC %0d S2WC %0d NTLB %0d",
      mk_result - mk_accept, s1, s2, nt);
  if (mk_results != 1 || mk_rec[RREC_AO_LSB] || s1 == 0 || s2 == 0 || nt == 0)
    fail($sformatf(
         "lone walk: %0d results, RREC_AO %0d, fills %0d %0d %0d; expected one result, RREC_AO clear and fills of every walk cache",
         mk_results,
         mk_rec[RREC_AO_LSB],
         s1,
         s2,
         nt
         ));
  begin
    bit [INVD_W-1:0] q[$];
    mk_desc = -1;
    mk_on   = 1;
    @(negedge clk);
    mk_fall = cycle;
    q.push_back(mark_desc(2, c, va));
    broadcast(q);
    mk_on  = 0;
    bc_lag = (mk_desc < 0) ? -1 : int'(mk_desc - mk_fall);
  end
  $display(
      "mark_accept: acceptance %0d cycles and descriptor %0d cycles after the clock fall that starts them",
      issue_lag, bc_lag);
  if (issue_lag < 0 || bc_lag < 0) fail("stimulus: the walk or the descriptor was not seen");

  // Sweep every descriptor kind and request mark over the acceptance cycle
  for (int kind = 0; kind < MarkKinds; kind++) begin
    for (int mark = 0; mark < 2; mark++) begin
      int group_wrong = 0;
      $display("mark_accept: %s, request mark %0d, descriptor %0d to %0d cycles from acceptance",
               mark_kind_name(kind), mark, MarkFirstOffset, MarkLastOffset);
      for (int offset = MarkFirstOffset; offset <= OffsetNone; offset++) begin
        int lead = issue_lag + offset - bc_lag;
        int seen;
        bit want_ao;
        bit bad = 0;
        string what;
        c = nctx;
        c.vmid = vmid++;
        va = map_nested_at(c, new_va(0), 0, 0, GL_ALL, HL_S2);
        if (offset == OffsetNone)
          mark_walk(c, va, mark[0], mark_desc(kind, c, va), 0, -1, s1, s2, nt);
        else if (lead >= 0) mark_walk(c, va, mark[0], mark_desc(kind, c, va), 0, lead, s1, s2, nt);
        else mark_walk(c, va, mark[0], mark_desc(kind, c, va), -lead, 0, s1, s2, nt);
        trials++;

        // Place the descriptor from the cycles seen at the walker ports
        seen = (offset == OffsetNone || mk_desc < 0 || mk_accept < 0) ? OffsetNone :
            int'(mk_desc - mk_accept);
        if (offset != OffsetNone && seen != offset) begin
          fail($sformatf(
               "stimulus: descriptor meant %0d cycles from acceptance, seen at %0d", offset, seen));
        end
        if (seen >= MarkFirstOffset && seen <= MarkLastOffset)
          hits[kind][mark][seen-MarkFirstOffset]++;
        want_ao = mark[0] || (mark_kind_marks(kind) && seen >= 0 && seen <= MarkLastOffset);
        if (want_ao) marked_trials++;
        else plain_trials++;
        what = $sformatf(
            "%s, request mark %0d, descriptor %s",
            mark_kind_name(
                kind
            ),
            mark,
            seen == OffsetNone ? "none" : $sformatf(
                "at %0d", seen
            )
        );

        // Check one result, its flag and the fills
        if (mk_results != 1) begin
          fail($sformatf("%s: %0d results, expected exactly one", what, mk_results));
          bad = 1;
        end else if (mk_rec[RREC_AO_LSB] != want_ao) begin
          fail($sformatf(
               "%s: result with RREC_AO %0d, expected %0d", what, mk_rec[RREC_AO_LSB], want_ao));
          bad = 1;
        end
        if (mk_results == 1 && mk_rec[RREC_STATUS_LSB+:STATUS_W] != STATUS_OK) begin
          fail($sformatf(
               "%s: status %0d, expected a translation", what, mk_rec[RREC_STATUS_LSB+:STATUS_W]));
          bad = 1;
        end
        if (want_ao && s1 + s2 + nt != 0) begin
          fail($sformatf(
               "%s: answer-only walk filled S1WC %0d, S2WC %0d, NTLB %0d times", what, s1, s2, nt));
          bad = 1;
        end
        if (!want_ao && (s1 == 0 || s2 == 0 || nt == 0)) begin
          fail($sformatf(
               "%s: cold walk that is not answer-only filled S1WC %0d, S2WC %0d, NTLB %0d times",
               what,
               s1,
               s2,
               nt
               ));
          bad = 1;
        end
        if (bad) group_wrong++;
      end
      wrong += group_wrong;
      $display("mark_accept: %s, request mark %0d: %0d of %0d trials wrong", mark_kind_name(kind),
               mark, group_wrong, MarkSpan + 1);
    end
  end

  // Hold the request while host walks take every context, so that it is taken
  // in a cycle in which a context frees
  begin
    int held_lag = -1;
    int held_hits[2][9];
    bit [35:0] pages[$];
    for (int k = 0; k < 2; k++) for (int o = 0; o < 9; o++) held_hits[k][o] = 0;
    $display("mark_accept: walk request held while %0d host walks take every walk context",
             NUM_WALKERS);
    for (int cal = 0; cal < 2; cal++) begin
      pages.delete();
      for (int k = 0; k < NUM_WALKERS; k++) pages.push_back(map_host(0, HL_RWXU));
      c = nctx;
      c.vmid = vmid++;
      va = map_nested_at(c, new_va(0), 0, 0, GL_ALL, HL_S2);
      mark_walk(c, va, 0, mark_desc(2, c, va), 0, -1, s1, s2, nt, 1, pages);
      held_lag = (mk_accept < 0) ? -1 : int'(mk_accept - mk_fall);
    end
    $display(
        "mark_accept: a held request is accepted %0d cycles after the clock fall that presents it",
        held_lag);
    if (held_lag <= issue_lag) fail("stimulus: the request was not held by busy walk contexts");
    for (int h = 0; h < 2; h++) begin
      int kind = (h == 0) ? 0 : 2;
      int group_wrong = 0;
      for (int offset = -4; offset <= 4; offset++) begin
        int lead = held_lag + offset - bc_lag;
        int seen;
        bit want_ao;
        bit bad = 0;
        string what;
        pages.delete();
        for (int k = 0; k < NUM_WALKERS; k++) pages.push_back(map_host(0, HL_RWXU));
        c = nctx;
        c.vmid = vmid++;
        va = map_nested_at(c, new_va(0), 0, 0, GL_ALL, HL_S2);
        if (lead >= 0) mark_walk(c, va, 0, mark_desc(kind, c, va), 0, lead, s1, s2, nt, 1, pages);
        else mark_walk(c, va, 0, mark_desc(kind, c, va), -lead, 0, s1, s2, nt, 1, pages);
        trials++;
        seen = (mk_desc < 0 || mk_accept < 0) ? 99 : int'(mk_desc - mk_accept);
        if (seen != offset)
          fail($sformatf(
               "stimulus: held request, descriptor meant %0d cycles from acceptance, seen at %0d",
               offset,
               seen
               ));
        if (seen >= -4 && seen <= 4) held_hits[h][seen+4]++;
        if (mk_accept >= 0 && mk_accept - mk_fall <= issue_lag + (lead < 0 ? -lead : 0))
          fail($sformatf("stimulus: held request at %0d was taken without waiting", offset));
        want_ao = mark_kind_marks(kind) && seen >= 0 && seen <= 4;
        if (want_ao) marked_trials++;
        else plain_trials++;
        what = $sformatf("%s, held request, descriptor at %0d", mark_kind_name(kind), seen);
        if (mk_results != 1) begin
          fail($sformatf("%s: %0d results, expected exactly one", what, mk_results));
          bad = 1;
        end else if (mk_rec[RREC_AO_LSB] != want_ao) begin
          fail($sformatf(
               "%s: result with RREC_AO %0d, expected %0d", what, mk_rec[RREC_AO_LSB], want_ao));
          bad = 1;
        end
        if (want_ao && s1 + s2 + nt != 0) begin
          fail($sformatf(
               "%s: answer-only walk filled S1WC %0d, S2WC %0d, NTLB %0d times", what, s1, s2, nt));
          bad = 1;
        end
        if (!want_ao && (s1 == 0 || s2 == 0 || nt == 0)) begin
          fail($sformatf(
               "%s: cold walk that is not answer-only filled S1WC %0d, S2WC %0d, NTLB %0d times",
               what,
               s1,
               s2,
               nt
               ));
          bad = 1;
        end
        if (bad) group_wrong++;
      end
      wrong += group_wrong;
      $display("mark_accept: %s, held request: %0d of 9 trials wrong", mark_kind_name(kind),
               group_wrong);
    end
    for (int h = 0; h < 2; h++)
    for (int o = 0; o < 9; o++)
    if (held_hits[h][o] == 0)
      fail($sformatf(
           "held request, %s: no trial placed the descriptor at %0d",
           mark_kind_name(
               h == 0 ? 0 : 2
           ),
           o - 4
           ));
  end

  // Every offset must have been reached for every kind and mark
  for (int k = 0; k < MarkKinds; k++)
    for (int m = 0; m < 2; m++)
      for (int o = 0; o < MarkSpan; o++)
        if (hits[k][m][o] == 0)
          fail($sformatf(
               "%s, request mark %0d: no trial placed the descriptor at %0d",
               mark_kind_name(
                   k
               ),
               m,
               o + MarkFirstOffset
               ));
  $display(
      "mark_accept: %0d trials, %0d expected answer-only, %0d expected to fill, %0d wrong; %0d results checked for RREC_AO by the monitor, %0d with it set",
      trials, marked_trials, plain_trials, wrong, ao_checked, ao_set_seen);
  if (marked_trials == 0 || plain_trials == 0) fail("the sweep did not reach both outcomes");
endtask
