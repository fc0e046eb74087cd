// Walk-cache testbench

module tb_pwc;

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam int ENTRIES = 64;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;
  initial #1 rst_n = 1'b0;

  // Ports
  logic s1_lk_valid;
  logic [S1K_W-1:0] s1_lk_key;
  logic [S1R_W_TOTAL-1:0] s1_rsp;
  logic s2_lk_valid;
  logic [VMID_W-1:0] s2_lk_vmid;
  logic [PN_W-1:0] s2_lk_ipa;
  logic [S2R_W_TOTAL-1:0] s2_rsp;
  logic s1_fill_valid;
  logic [S1F_W-1:0] s1_fill;
  logic [EPOCH_W-1:0] s1_fill_epoch;
  logic s2wc_fill_valid;
  logic [S2F_W-1:0] s2wc_fill;
  logic [EPOCH_W-1:0] s2wc_fill_epoch;
  logic ntlb_fill_valid;
  logic [NTF_W-1:0] ntlb_fill;
  logic [EPOCH_W-1:0] ntlb_fill_epoch;
  logic bc_valid;
  logic [INVD_W-1:0] bc_desc;
  logic [EPOCH_W-1:0] bc_epoch;
  logic bc_first;
  logic bc_last;
  logic bc_single;
  logic inv_ack;
  logic ras_valid;
  logic [RASE_W-1:0] ras_event;
  logic [RAS_NUM_W-1:0] ras_count;

  pst_pwc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s1_lk_valid(s1_lk_valid),
      .s1_lk_key(s1_lk_key),
      .s1_rsp(s1_rsp),
      .s2_lk_valid(s2_lk_valid),
      .s2_lk_vmid(s2_lk_vmid),
      .s2_lk_ipa(s2_lk_ipa),
      .s2_rsp(s2_rsp),
      .s1_fill_valid(s1_fill_valid),
      .s1_fill(s1_fill),
      .s1_fill_epoch(s1_fill_epoch),
      .s2wc_fill_valid(s2wc_fill_valid),
      .s2wc_fill(s2wc_fill),
      .s2wc_fill_epoch(s2wc_fill_epoch),
      .ntlb_fill_valid(ntlb_fill_valid),
      .ntlb_fill(ntlb_fill),
      .ntlb_fill_epoch(ntlb_fill_epoch),
      .sdn_bc_valid(bc_valid),
      .sdn_bc_desc(bc_desc),
      .sdn_bc_epoch(bc_epoch),
      .sdn_bc_first(bc_first),
      .sdn_bc_last(bc_last),
      .sdn_bc_single(bc_single),
      .inv_ack(inv_ack),
      .ras_valid(ras_valid),
      .ras_event(ras_event),
      .ras_count(ras_count)
  );

  // ---------------------------------------------------------------------------
  // Reference entries
  typedef enum {
    T_S1,
    T_S2,
    T_NT
  } table_e;

  // One record type serves all three structures
  typedef struct {
    table_e tab;
    logic [MODE_W-1:0] mode;
    logic [VMID_W-1:0] vmid;
    logic [TAGID_W-1:0] tagid;
    logic [PN_W-1:0] root;
    logic [PN_W-1:0] page;  // VPN for S1WC, IPA page otherwise
    logic [1:0] level;  // level, or page size for the NTLB
    logic [PN_W-1:0] pa;
    logic [PN_W-1:0] ipa;
    logic [SIG_W-1:0] sig;
    logic s2blk;
    logic [2:0] wun;  // {nx, u, w}
    logic [2:0] perm;
    logic [MT_W-1:0] mt;
    longint filled;
    longint killed;
  } ent_t;

  ent_t model[$];

  int unsigned seed = 1;
  int unsigned run_cycles = 20000;
  longint cycle;
  bit strict;
  bit wide;
  bit random_on;

  // Statistics
  int unsigned n_s1_hit, n_s1_miss, n_s2w_hit, n_nt_hit, n_s2_miss;
  int unsigned n_fill_dup, n_fill_ok, n_fill_drop, n_inv, n_batches, n_cleared, n_perr;
  int unsigned n_perr_multi;
  int unsigned n_race, n_race_hit;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $finish;
  endtask

  // Region of a table pointer at its level
  function automatic bit prefix_eq(logic [PN_W-1:0] a, logic [PN_W-1:0] b, logic [1:0] level);
    case (level)
      2'd0: return a[35:27] == b[35:27];
      2'd1: return a[35:18] == b[35:18];
      2'd2: return a[35:9] == b[35:9];
      default: return a == b;
    endcase
  endfunction

  function automatic bit size_eq(logic [PN_W-1:0] a, logic [PN_W-1:0] b, logic [1:0] size);
    case (size)
      SIZE_1G: return a[35:18] == b[35:18];
      SIZE_2M: return a[35:9] == b[35:9];
      default: return a == b;
    endcase
  endfunction

  // Coverage of a model entry by a descriptor
  function automatic bit covers(ent_t e, logic [INVD_W-1:0] d);
    case (e.tab)
      T_S1: return pst_inv_covers_s1wc(d, e.mode, e.vmid, e.tagid, e.ipa, e.sig, e.s2blk);
      T_S2: return pst_inv_covers_s2wc(d, e.vmid, e.page, e.level);
      default: return pst_inv_covers_ntlb(d, e.vmid, e.page, e.level);
    endcase
  endfunction

  // Keys drawn from a small universe so that entries meet
  function automatic logic [PN_W-1:0] pick_page();
    int span;
    span = wide ? 7 : 1;
    return {
      9'($urandom_range(span)),
      9'($urandom_range(span)),
      9'($urandom_range(span)),
      9'($urandom_range(3))
    };
  endfunction

  function automatic logic [PN_W-1:0] pick_ipa_tag();
    return {9'd0, 9'd1, 9'd2, 9'($urandom_range(7))};
  endfunction

  function automatic ent_t random_entry(table_e tab);
    ent_t e;
    logic [1:0] modes[3] = '{MODE_HOST, MODE_NESTED, MODE_S2OFF};
    e.tab = tab;
    e.mode = modes[$urandom_range(2)];
    e.vmid = (e.mode == MODE_HOST) ? 16'd0 : 16'($urandom_range(2, 1));
    e.tagid = 12'($urandom_range(4, 3));
    e.root = $urandom_range(1) ? 36'h000AB_CDE1 : 36'h000AB_CDE2;
    e.page = pick_page();
    e.level = 2'($urandom_range(2));
    e.pa = {$urandom(), 4'($urandom())};
    e.ipa = pick_ipa_tag();
    e.sig = 32'd1 << $urandom_range(31);
    e.s2blk = ($urandom_range(9) == 0);
    e.wun = 3'($urandom());
    e.perm = 3'($urandom());
    e.mt = 3'($urandom_range(4));
    if (tab != T_S1) begin
      e.mode = MODE_NESTED;
      e.vmid = 16'($urandom_range(2, 1));
    end
    e.killed = NEVER;
    return e;
  endfunction

  // Equal keys, so a second live fill would shadow the first
  function automatic bit same_key(ent_t a, ent_t b);
    if (a.tab != b.tab || a.level != b.level || a.vmid != b.vmid) return 0;
    if (a.tab == T_S1)
      return a.mode == b.mode && a.tagid == b.tagid && a.root == b.root && prefix_eq(
          a.page, b.page, a.level
      );
    if (a.tab == T_S2) return prefix_eq(a.page, b.page, a.level);
    return size_eq(a.page, b.page, a.level) || size_eq(a.page, b.page, b.level);
  endfunction

  // Match against a lookup key
  function automatic bit key_match(ent_t e, table_e tab, logic [S1K_W-1:0] key,
                                   logic [VMID_W-1:0] vmid, logic [PN_W-1:0] ipa);
    if (e.tab != tab) return 0;
    if (tab == T_S1)
      return e.mode == key[S1F_MODE_LSB+:MODE_W] && e.vmid == key[S1F_VMID_LSB+:VMID_W] &&
          e.tagid == key[S1F_TAGID_LSB+:TAGID_W] && e.root == key[S1F_ROOT_LSB+:PN_W] &&
          prefix_eq(
          e.page, key[S1F_VPN_LSB+:PN_W], e.level
      );
    if (tab == T_S2) return e.vmid == vmid && prefix_eq(e.page, ipa, e.level);
    return e.vmid == vmid && size_eq(e.page, ipa, e.level);
  endfunction

  // A live entry with the fill's key makes the store drop the fill
  function automatic bit held_live(ent_t e);
    foreach (model[i]) if (model[i].killed == NEVER && same_key(model[i], e)) return 1;
    return 0;
  endfunction

  function automatic int live_count(table_e tab);
    int n;
    n = 0;
    foreach (model[i]) if (model[i].tab == tab && model[i].killed == NEVER) n++;
    return n;
  endfunction

  // Packing of fills
  function automatic logic [S1F_W-1:0] pack_s1(ent_t e);
    logic [S1F_W-1:0] f;
    f = '0;
    f[S1F_MODE_LSB+:MODE_W] = e.mode;
    f[S1F_VMID_LSB+:VMID_W] = e.vmid;
    f[S1F_TAGID_LSB+:TAGID_W] = e.tagid;
    f[S1F_ROOT_LSB+:PN_W] = e.root;
    f[S1F_VPN_LSB+:PN_W] = e.page;
    f[S1F_DATA_LSB+S1R_LEVEL_LSB+:2] = e.level;
    f[S1F_DATA_LSB+S1R_PA_LSB+:PN_W] = e.pa;
    f[S1F_DATA_LSB+S1R_IPA_LSB+:PN_W] = e.ipa;
    f[S1F_DATA_LSB+S1R_SIG_LSB+:SIG_W] = e.sig;
    f[S1F_DATA_LSB+S1R_S2BLK_LSB] = e.s2blk;
    f[S1F_DATA_LSB+S1R_W_LSB] = e.wun[0];
    f[S1F_DATA_LSB+S1R_U_LSB] = e.wun[1];
    f[S1F_DATA_LSB+S1R_NX_LSB] = e.wun[2];
    f[S1F_DATA_LSB+S1R_S2PERM_LSB+:3] = e.perm;
    return f;
  endfunction

  function automatic logic [S2F_W-1:0] pack_s2(ent_t e);
    logic [S2F_W-1:0] f;
    f[S2F_VMID_LSB+:VMID_W] = e.vmid;
    f[S2F_IPA_LSB+:PN_W] = e.page;
    f[S2F_LEVEL_LSB+:2] = e.level;
    f[S2F_PA_LSB+:PN_W] = e.pa;
    return f;
  endfunction

  function automatic logic [NTF_W-1:0] pack_nt(ent_t e);
    logic [NTF_W-1:0] f;
    f[NTF_VMID_LSB+:VMID_W] = e.vmid;
    f[NTF_IPA_LSB+:PN_W] = e.page;
    f[NTF_PPN_LSB+:PN_W] = e.pa;
    f[NTF_SIZE_LSB+:SIZE_W] = e.level;
    f[NTF_PERM_LSB+:3] = e.perm;
    f[NTF_MT_LSB+:MT_W] = e.mt;
    return f;
  endfunction

  // Expected S1 response of an entry
  function automatic logic [S1R_W_TOTAL-1:0] s1_data(ent_t e);
    logic [S1F_W-1:0] f;
    f = pack_s1(e);
    f[S1F_DATA_LSB] = 1'b1;
    return f[S1F_DATA_LSB+:S1R_W_TOTAL];
  endfunction

  // ---------------------------------------------------------------------------
  // Epochs: the receiver takes a batch's epoch at its first descriptor,
  // the walker only after its last
  logic [EPOCH_W-1:0] rx_epoch;
  logic [EPOCH_W-1:0] walker_epoch;
  bit last_single;
  logic [INVD_W-1:0] last_desc;

  function automatic bit fill_accepted(ent_t e, logic [EPOCH_W-1:0] ep, bit bc_now, bit first_now,
                                       logic [INVD_W-1:0] desc_now, bit single_now,
                                       logic [EPOCH_W-1:0] epoch_now);
    logic [EPOCH_W-1:0] cur;
    bit single;
    logic [INVD_W-1:0] d;
    cur = (bc_now && first_now) ? epoch_now : rx_epoch;
    single = (bc_now && first_now) ? single_now : last_single;
    d = (bc_now && first_now) ? desc_now : last_desc;
    if (ep == cur || ep == cur + 3'd1) return 1;
    if (ep == cur - 3'd1) return single && !covers(e, d);
    return 0;
  endfunction

  // A descriptor takes the key compare of the structures it can clear
  function automatic bit takes_compare(table_e tab, bit valid, logic [INVD_W-1:0] d);
    if (!valid) return 0;
    if (tab == T_S1) return 1;
    return d[INVD_TYPE_LSB+:INV_TYPE_W] == INV_S2_IPA || d[INVD_TYPE_LSB+:INV_TYPE_W] == INV_S2_VMID;
  endfunction

  // Keep a fill that passes the epoch rule and whose key no live entry holds.
  // A fill skips the duplicate check when a lookup on its port or a descriptor
  // holds the key compare.
  task automatic take_fill(ent_t e, logic [EPOCH_W-1:0] ep, longint now, bit lookup_now);
    bit checked;
    e.filled = now;
    checked  = !lookup_now && !takes_compare(e.tab, bc_valid, bc_desc);
    if (!fill_accepted(e, ep, bc_valid, bc_first, bc_desc, bc_single, bc_epoch)) begin
      n_fill_drop++;
    end else if (checked && held_live(e)) begin
      // Replacement may already have removed the held entry in the wide phase
      n_fill_dup++;
      if (wide) model.push_back(e);
    end else begin
      model.push_back(e);
      n_fill_ok++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookups in flight, checked PWC_LAT cycles after issue. A directed lookup
  // also names the exact answer of each structure.
  typedef struct {
    longint issued;
    bit s1;
    logic [S1K_W-1:0] key;
    bit s2;
    logic [VMID_W-1:0] vmid;
    logic [PN_W-1:0] ipa;
    bit expect_miss;
    logic [2:0] miss_mask;
    logic [2:0] lost_compare;
    bit directed;
    logic [2:0] want_hit;
    logic [1:0] want_level;
  } lk_t;
  lk_t lk_q[$];

  // Check one structure's answer. The store selects one entry of the deepest
  // live level one cycle after issue, and answers a miss when that entry is
  // cleared or rewritten at the end of that cycle. The reference does not know
  // which of several such entries is selected, so it requires the miss when a
  // descriptor in the cycle after issue clears all of them and allows it when
  // it clears some. Fills never replace a live entry in the strict phases.
  task automatic check_answer(table_e tab, lk_t l, bit hit, logic [1:0] level, ent_t got);
    int sure_level;
    bit any_sure;
    bit found;
    int n_deep;
    int n_gone;
    bit all_gone;
    any_sure = 0;
    sure_level = -1;
    found = 0;
    n_deep = 0;
    n_gone = 0;
    foreach (model[i]) begin
      ent_t e;
      e = model[i];
      if (!key_match(e, tab, l.key, l.vmid, l.ipa)) continue;
      if (e.filled < l.issued && e.killed > l.issued) begin
        any_sure = 1;
        if (int'(e.level) > sure_level) sure_level = int'(e.level);
      end
      if (hit && e.filled < l.issued && e.killed >= l.issued && e.level == level) begin
        if (tab == T_S1 && s1_data(e) == s1_data(got)) found = 1;
        if (tab == T_S2 && e.pa == got.pa) found = 1;
        if (tab == T_NT && e.pa == got.pa && e.perm == got.perm && e.mt == got.mt) found = 1;
      end
    end

    // Count the deepest live entries that a descriptor clears after the select
    foreach (model[i]) begin
      ent_t e;
      e = model[i];
      if (!key_match(e, tab, l.key, l.vmid, l.ipa)) continue;
      if (!(e.filled < l.issued && e.killed > l.issued)) continue;
      if (tab != T_NT && int'(e.level) != sure_level) continue;
      n_deep++;
      if (e.killed == l.issued + 1) n_gone++;
    end
    all_gone = any_sure && n_deep == n_gone;

    if (hit && l.miss_mask[tab])
      fail($sformatf("table %0d hit on an entry with a parity error", tab));
    if (hit && l.lost_compare[tab])
      fail($sformatf("table %0d hit on a lookup issued with a descriptor", tab));
    if (hit && !found) fail($sformatf("table %0d hit with data of no live entry", tab));
    if (hit && tab != T_NT && strict && int'(level) < sure_level)
      fail($sformatf("table %0d answered level %0d, deepest live is %0d", tab, level, sure_level));
    if (hit && all_gone && strict && count_check)
      fail($sformatf("table %0d hit on an entry cleared after its select", tab));
    if (!hit && any_sure && strict && !l.expect_miss && !l.lost_compare[tab] && count_check &&
        n_gone == 0)
      fail($sformatf("table %0d missed a live entry", tab));
  endtask

  // Compare a directed lookup with its exact answer
  task automatic check_directed(lk_t l);
    bit s1_hit;
    bit s2wc_hit;
    bit ntlb_hit;
    s1_hit   = s1_rsp[S1R_HIT_LSB];
    s2wc_hit = s2_rsp[S2R_WHIT_LSB];
    ntlb_hit = s2_rsp[S2R_NHIT_LSB];
    if (l.s1 && s1_hit != l.want_hit[T_S1])
      fail($sformatf("directed S1WC answer hit %0d, expected %0d", s1_hit, l.want_hit[T_S1]));
    if (l.s1 && s1_hit && s1_rsp[S1R_LEVEL_LSB+:2] != l.want_level)
      fail($sformatf(
           "directed S1WC answer level %0d, expected %0d", s1_rsp[S1R_LEVEL_LSB+:2], l.want_level));
    if (l.s2 && s2wc_hit != l.want_hit[T_S2])
      fail($sformatf("directed S2WC answer hit %0d, expected %0d", s2wc_hit, l.want_hit[T_S2]));
    if (l.s2 && ntlb_hit != l.want_hit[T_NT])
      fail($sformatf("directed NTLB answer hit %0d, expected %0d", ntlb_hit, l.want_hit[T_NT]));
    n_race++;
    if (s1_hit || s2wc_hit || ntlb_hit) n_race_hit++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus state
  int bc_left;
  int bc_total;
  int ack_due;
  int ack_window;
  logic [EPOCH_W-1:0] batch_epoch;
  lk_t forced_q[$];
  bit forced_fill;
  ent_t forced_fill_ent;
  bit forced_bc;
  logic [INVD_W-1:0] forced_bc_desc;
  bit count_check = 1;
  int ras_expect;
  logic [PN_W-1:0] ras_pages[$];
  int ras_wait;

  function automatic logic [INVD_W-1:0] random_desc();
    logic [INVD_W-1:0] d;
    d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = 4'($urandom_range(8));
    if ($urandom_range(9) == 0) d[INVD_TYPE_LSB+:INV_TYPE_W] = 4'($urandom_range(15, 8));
    d[INVD_VMID_LSB+:VMID_W] = 16'($urandom_range(2));
    d[INVD_TAGID_LSB+:TAGID_W] = 12'($urandom_range(4, 3));
    d[INVD_PAGE_LSB+:PN_W] = $urandom_range(1) ? pick_ipa_tag() : pick_page();
    return d;
  endfunction

  task automatic reset_models();
    model.delete();
    forced_fill = 0;
    forced_bc   = 0;
    lk_q.delete();
    rx_epoch = 0;
    walker_epoch = 0;
    last_single = 0;
    last_desc = '0;
    bc_left = 0;
    ack_due = 0;
    forced_q.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  always @(posedge clk) begin
    if (!rst_n) begin
      if (inv_ack || ras_valid || s1_rsp[S1R_HIT_LSB] || s2_rsp[S2R_NHIT_LSB] || s2_rsp[S2R_WHIT_LSB])
        fail("output high in reset");
      reset_models();
      s1_lk_valid <= 0;
      s2_lk_valid <= 0;
      s1_fill_valid <= 0;
      s2wc_fill_valid <= 0;
      ntlb_fill_valid <= 0;
      bc_valid <= 0;
    end else begin
      longint now;
      longint next;
      bit bc_next;
      logic [INVD_W-1:0] bc_next_desc;
      cycle++;
      now  = cycle;
      next = cycle + 1;

      // Check acknowledgments
      if (inv_ack) begin
        if (ack_due == 0) fail("acknowledgment without a batch");
        ack_due--;
      end
      if (ack_due > 0) begin
        ack_window--;
        if (ack_window < 0) fail("acknowledgment late");
      end

      // Check error events
      if (ras_valid) begin
        bit known;
        known = 0;
        foreach (ras_pages[i])
        if (ras_event[RASE_ADDR_LSB+PAGE_SHIFT+:PN_W] == ras_pages[i]) known = 1;
        if (ras_count == 0) fail("error event with a count of 0");
        if (int'(ras_count) > ras_expect)
          fail($sformatf("error event counts %0d errors, %0d expected", ras_count, ras_expect));
        if (ras_event[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_PWC_PARITY || !known)
          fail("error event payload");
        if (ras_count > 1) n_perr_multi++;
        ras_expect -= int'(ras_count);
        n_perr += int'(ras_count);
      end
      if (ras_expect > 0) begin
        ras_wait--;
        if (ras_wait < 0) fail("parity error never reported");
      end

      // Check answers due in this cycle
      while (lk_q.size() > 0 && lk_q[0].issued + PWC_LAT == now) begin
        lk_t  l;
        ent_t g;
        l = lk_q.pop_front();
        if (l.s1) begin
          g = random_entry(T_S1);
          g.level = s1_rsp[S1R_LEVEL_LSB+:2];
          g.pa = s1_rsp[S1R_PA_LSB+:PN_W];
          g.ipa = s1_rsp[S1R_IPA_LSB+:PN_W];
          g.sig = s1_rsp[S1R_SIG_LSB+:SIG_W];
          g.s2blk = s1_rsp[S1R_S2BLK_LSB];
          g.wun = {s1_rsp[S1R_NX_LSB], s1_rsp[S1R_U_LSB], s1_rsp[S1R_W_LSB]};
          g.perm = s1_rsp[S1R_S2PERM_LSB+:3];
          check_answer(T_S1, l, s1_rsp[S1R_HIT_LSB], g.level, g);
          if (s1_rsp[S1R_HIT_LSB]) n_s1_hit++;
          else n_s1_miss++;
        end
        if (l.s2) begin
          g.level = s2_rsp[S2R_WLEVEL_LSB+:2];
          g.pa = s2_rsp[S2R_WPA_LSB+:PN_W];
          check_answer(T_S2, l, s2_rsp[S2R_WHIT_LSB], g.level, g);
          g.level = s2_rsp[S2R_NSIZE_LSB+:SIZE_W];
          g.pa = s2_rsp[S2R_NPPN_LSB+:PN_W];
          g.perm = s2_rsp[S2R_NPERM_LSB+:3];
          g.mt = s2_rsp[S2R_NMT_LSB+:MT_W];
          check_answer(T_NT, l, s2_rsp[S2R_NHIT_LSB], g.level, g);
          if (s2_rsp[S2R_WHIT_LSB]) n_s2w_hit++;
          if (s2_rsp[S2R_NHIT_LSB]) n_nt_hit++;
          if (!s2_rsp[S2R_WHIT_LSB] && !s2_rsp[S2R_NHIT_LSB]) n_s2_miss++;
        end
        if (l.directed) check_directed(l);
      end

      // The model and the arrays must hold the same number of live entries
      if (strict && count_check) begin
        if (live_count(
                T_S1
            ) != $countones(
                u_dut.u_s1wc.pwc_valid
            ) || live_count(
                T_S2
            ) != $countones(
                u_dut.u_s2wc.pwc_valid
            ) || live_count(
                T_NT
            ) != $countones(
                u_dut.u_ntlb.pwc_valid
            ))
          fail($sformatf(
               "live entries %0d/%0d/%0d, arrays hold %0d/%0d/%0d",
               live_count(
                   T_S1
               ),
               live_count(
                   T_S2
               ),
               live_count(
                   T_NT
               ),
               $countones(
                   u_dut.u_s1wc.pwc_valid
               ),
               $countones(
                   u_dut.u_s2wc.pwc_valid
               ),
               $countones(
                   u_dut.u_ntlb.pwc_valid
               )
               ));
      end

      // Broadcast in this cycle: apply to the model
      if (bc_valid) begin
        foreach (model[i])
        if (model[i].killed == NEVER && covers(model[i], bc_desc)) model[i].killed = now;
        if (bc_first) begin
          rx_epoch = bc_epoch;
          last_single = bc_single;
          last_desc = bc_desc;
        end
        if (bc_last) begin
          walker_epoch = bc_epoch;
          ack_due++;
          ack_window = 4;
        end
        n_inv++;
      end

      // Fills in this cycle: apply to the model
      if (s1_fill_valid) take_fill(fill_s1_ent, s1_fill_epoch, now, s1_lk_valid);
      if (s2wc_fill_valid) take_fill(fill_s2_ent, s2wc_fill_epoch, now, s2_lk_valid);
      if (ntlb_fill_valid) take_fill(fill_nt_ent, ntlb_fill_epoch, now, s2_lk_valid);

      // Prune entries dead for a while
      for (int i = model.size() - 1; i >= 0; i--) begin
        if (model[i].killed != NEVER && model[i].killed + 4 < now) model.delete(i);
      end

      // Drive the next cycle
      s1_lk_valid <= 0;
      s2_lk_valid <= 0;
      s1_fill_valid <= 0;
      s2wc_fill_valid <= 0;
      ntlb_fill_valid <= 0;
      bc_valid <= 0;
      if (forced_fill) begin
        case (forced_fill_ent.tab)
          T_S1: begin
            s1_fill_valid <= 1;
            s1_fill <= pack_s1(forced_fill_ent);
            s1_fill_epoch <= walker_epoch;
            fill_s1_ent = forced_fill_ent;
          end
          T_S2: begin
            s2wc_fill_valid <= 1;
            s2wc_fill <= pack_s2(forced_fill_ent);
            s2wc_fill_epoch <= walker_epoch;
            fill_s2_ent = forced_fill_ent;
          end
          default: begin
            ntlb_fill_valid <= 1;
            ntlb_fill <= pack_nt(forced_fill_ent);
            ntlb_fill_epoch <= walker_epoch;
            fill_nt_ent = forced_fill_ent;
          end
        endcase
        forced_fill = 0;
      end
      bc_next = 0;
      bc_next_desc = '0;
      if (forced_bc) begin
        bc_next = 1;
        bc_next_desc = forced_bc_desc;
        bc_valid  <= 1;
        bc_desc   <= forced_bc_desc;
        bc_epoch  <= rx_epoch + 3'd1;
        bc_first  <= 1;
        bc_last   <= 1;
        bc_single <= 1;
        forced_bc = 0;
        n_batches++;
      end
      if (forced_q.size() > 0) begin
        lk_t l;
        l = forced_q.pop_front();
        l.issued = next;
        s1_lk_valid <= l.s1;
        s1_lk_key   <= l.key;
        s2_lk_valid <= l.s2;
        s2_lk_vmid  <= l.vmid;
        s2_lk_ipa   <= l.ipa;
        lk_q.push_back(l);
      end else if (random_on) begin
        lk_t  l;
        ent_t k;
        l.issued = next;
        l.expect_miss = 0;
        l.miss_mask = 3'b000;
        l.directed = 0;
        l.s1 = ($urandom_range(99) < 70);
        l.s2 = ($urandom_range(99) < 70);
        k = random_entry(T_S1);
        l.key = pack_s1(k);
        l.key[S1F_VPN_LSB+:PN_W] = pick_page();
        l.vmid = 16'($urandom_range(2, 1));
        l.ipa = pick_page();
        s1_lk_valid <= l.s1;
        s1_lk_key   <= l.key[S1K_W-1:0];
        s2_lk_valid <= l.s2;
        s2_lk_vmid  <= l.vmid;
        s2_lk_ipa   <= l.ipa;
        if (l.s1 || l.s2) lk_q.push_back(l);

        // Fills, fresh keys only while the arrays must not overflow
        drive_fill(T_S1);
        drive_fill(T_S2);
        drive_fill(T_NT);

        // Broadcast batches
        if (bc_left == 0 && ack_due == 0 && $urandom_range(99) < 3) begin
          bc_total = $urandom_range(4, 1);
          bc_left = bc_total;
          batch_epoch = rx_epoch + 3'd1;
          n_batches++;
        end
        if (bc_left > 0) begin
          bc_next = 1;
          bc_next_desc = random_desc();
          bc_valid  <= 1;
          bc_desc   <= bc_next_desc;
          bc_epoch  <= batch_epoch;
          bc_first  <= (bc_left == bc_total);
          bc_last   <= (bc_left == 1);
          bc_single <= (bc_total == 1);
          bc_left--;
        end
      end

      // Mark the structures whose compare the next descriptor takes
      if (lk_q.size() > 0 && lk_q[$].issued == next) begin
        lk_q[$].lost_compare = {
          takes_compare(T_NT, bc_next, bc_next_desc),
          takes_compare(T_S2, bc_next, bc_next_desc),
          takes_compare(T_S1, bc_next, bc_next_desc)
        };
      end
    end
  end

  // Fill payloads as model records
  ent_t fill_s1_ent;
  ent_t fill_s2_ent;
  ent_t fill_nt_ent;

  task automatic drive_fill(table_e tab);
    ent_t e;
    bit clash;
    logic [EPOCH_W-1:0] ep;
    int r;
    if ($urandom_range(99) >= 25) return;
    e = random_entry(tab);
    if (tab == T_NT) e.level = 2'($urandom_range(2));
    clash = 0;
    foreach (model[i]) if (model[i].killed == NEVER && same_key(model[i], e)) clash = 1;
    if (!wide && ((clash && $urandom_range(99) < 70) || live_count(tab) >= ENTRIES - 4)) return;
    r  = $urandom_range(99);
    ep = walker_epoch;
    if (r < 10) ep = walker_epoch - 3'd1;
    else if (r < 13) ep = walker_epoch - 3'd2;
    case (tab)
      T_S1: begin
        s1_fill_valid <= 1;
        s1_fill <= pack_s1(e);
        s1_fill_epoch <= ep;
        fill_s1_ent = e;
      end
      T_S2: begin
        s2wc_fill_valid <= 1;
        s2wc_fill <= pack_s2(e);
        s2wc_fill_epoch <= ep;
        fill_s2_ent = e;
      end
      default: begin
        ntlb_fill_valid <= 1;
        ntlb_fill <= pack_nt(e);
        ntlb_fill_epoch <= ep;
        fill_nt_ent = e;
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Parity injection through the arrays
  task automatic wait_quiet(int n);
    repeat (n) @(posedge clk);
  endtask

  // A record with a key far from every other one
  function automatic ent_t wild_entry(table_e tab, logic [VMID_W-1:0] vmid);
    ent_t e;
    e = random_entry(tab);
    e.mode = MODE_NESTED;
    e.vmid = vmid;
    e.root = {$urandom(), 4'($urandom())};
    e.page = {$urandom(), 4'($urandom())};
    if (tab != T_NT) e.level = 2'd2;
    return e;
  endfunction

  // Fill one record through the port and wait until it is written
  task automatic direct_fill(ent_t e);
    @(negedge clk);
    forced_fill = 1;
    forced_fill_ent = e;
    wait_quiet(3);
  endtask

  // Broadcast one descriptor as a batch of one and wait for the acknowledgment
  task automatic direct_bc(logic [INVD_W-1:0] d);
    @(negedge clk);
    forced_bc = 1;
    forced_bc_desc = d;
    wait_quiet(4);
    if (ack_due != 0) fail("no acknowledgment of a single descriptor");
  endtask

  // Array slot holding a record
  function automatic int find_slot(ent_t e);
    for (int i = 0; i < ENTRIES; i++) begin
      case (e.tab)
        T_S1: if (u_dut.u_s1wc.pwc_entry[i] == (pack_s1(e) | (S1F_W'(1) << S1F_DATA_LSB))) return i;
        T_S2: if (u_dut.u_s2wc.pwc_entry[i] == pack_s2(e)) return i;
        default: if (u_dut.u_ntlb.pwc_entry[i] == pack_nt(e)) return i;
      endcase
    end
    return -1;
  endfunction

  function automatic bit slot_valid(table_e tab, int idx);
    case (tab)
      T_S1: return u_dut.u_s1wc.pwc_valid[idx];
      T_S2: return u_dut.u_s2wc.pwc_valid[idx];
      default: return u_dut.u_ntlb.pwc_valid[idx];
    endcase
  endfunction

  // Lookup of the key now held in a slot, expecting a parity miss
  function automatic lk_t slot_lookup(table_e tab, int idx, output logic [PN_W-1:0] page);
    lk_t l;
    logic [S1F_W-1:0] word1;
    logic [S2F_W-1:0] word2;
    logic [NTF_W-1:0] word3;
    l.s1 = 0;
    l.s2 = 0;
    l.key = '0;
    l.vmid = '0;
    l.ipa = '0;
    l.expect_miss = 1;
    l.miss_mask = 3'b001 << tab;
    l.directed = 0;
    case (tab)
      T_S1: begin
        word1 = u_dut.u_s1wc.pwc_entry[idx];
        l.key = word1[S1K_W-1:0];
        l.s1  = 1;
        page  = word1[S1F_VPN_LSB+:PN_W];
      end
      T_S2: begin
        word2  = u_dut.u_s2wc.pwc_entry[idx];
        l.vmid = word2[S2F_VMID_LSB+:VMID_W];
        l.ipa  = word2[S2F_IPA_LSB+:PN_W];
        l.s2   = 1;
        page   = l.ipa;
      end
      default: begin
        word3  = u_dut.u_ntlb.pwc_entry[idx];
        l.vmid = word3[NTF_VMID_LSB+:VMID_W];
        l.ipa  = word3[NTF_IPA_LSB+:PN_W];
        l.s2   = 1;
        page   = l.ipa;
      end
    endcase
    return l;
  endfunction

  // Look up the key now held in a slot and expect a parity miss
  task automatic probe_slot(table_e tab, int idx);
    logic [PN_W-1:0] page;
    @(negedge clk);
    forced_q.push_back(slot_lookup(tab, idx, page));
    ras_pages.delete();
    ras_pages.push_back(page);
    ras_expect = 1;
    ras_wait   = 8;
    wait_quiet(7);
    if (ras_expect != 0) fail("parity error not reported");
    if (slot_valid(tab, idx))
      fail($sformatf("corrupted slot %0d of table %0d still valid", idx, tab));
    n_cleared++;
  endtask

  // Flip one stored bit, or the parity bit, of a slot
  task automatic flip_slot(table_e tab, int idx, bit parity_only);
    int pos;
    case (tab)
      T_S1: begin
        pos = $urandom_range(S1F_W - 1);
        if (parity_only) u_dut.u_s1wc.pwc_parity[idx] = !u_dut.u_s1wc.pwc_parity[idx];
        else u_dut.u_s1wc.pwc_entry[idx][pos] = !u_dut.u_s1wc.pwc_entry[idx][pos];
      end
      T_S2: begin
        pos = $urandom_range(S2F_W - 1);
        if (parity_only) u_dut.u_s2wc.pwc_parity[idx] = !u_dut.u_s2wc.pwc_parity[idx];
        else u_dut.u_s2wc.pwc_entry[idx][pos] = !u_dut.u_s2wc.pwc_entry[idx][pos];
      end
      default: begin
        pos = $urandom_range(NTF_W - 1);
        if (parity_only) u_dut.u_ntlb.pwc_parity[idx] = !u_dut.u_ntlb.pwc_parity[idx];
        else u_dut.u_ntlb.pwc_entry[idx][pos] = !u_dut.u_ntlb.pwc_entry[idx][pos];
      end
    endcase
  endtask

  // Corrupt four records per structure and look them up on four consecutive
  // cycles, each lookup hitting a bad record in all three structures, so that
  // every cycle finds three errors
  task automatic parity_burst(int base);
    int idx[3][4];
    ent_t e[3][4];
    lk_t l;
    lk_t l2;
    logic [PN_W-1:0] page;
    ras_pages.delete();
    for (int t = 0; t < 3; t++) begin
      for (int k = 0; k < 4; k++) begin
        e[t][k] = wild_entry(table_e'(t), 16'(base + 4 * t + k));

        // Give the NTLB record the S2WC record's IPA, so one stage-2 lookup finds both
        if (t == 2) begin
          e[t][k].vmid = e[1][k].vmid;
          e[t][k].page = e[1][k].page;
        end
        direct_fill(e[t][k]);
        idx[t][k] = find_slot(e[t][k]);
        if (idx[t][k] < 0) fail("burst record not found in the array");
      end
    end
    @(negedge clk);
    for (int k = 0; k < 4; k++) begin
      int pos;
      flip_slot(T_S1, idx[0][k], 0);

      // Flip only data bits of the stage-2 records, so that their shared key stays intact
      pos = $urandom_range(S2F_W - 1, S2F_PA_LSB);
      u_dut.u_s2wc.pwc_entry[idx[1][k]][pos] = !u_dut.u_s2wc.pwc_entry[idx[1][k]][pos];
      pos = $urandom_range(NTF_W - 1, NTF_PPN_LSB);
      u_dut.u_ntlb.pwc_entry[idx[2][k]][pos] = !u_dut.u_ntlb.pwc_entry[idx[2][k]][pos];
    end

    // Look up the three structures together
    for (int k = 0; k < 4; k++) begin
      l = slot_lookup(T_S1, idx[0][k], page);
      ras_pages.push_back(page);
      l2 = slot_lookup(T_S2, idx[1][k], page);
      ras_pages.push_back(page);
      l.s2 = 1;
      l.vmid = l2.vmid;
      l.ipa = l2.ipa;
      l.miss_mask = 3'b111;
      forced_q.push_back(l);
    end
    ras_expect = 12;
    ras_wait   = 40;
    wait_quiet(30);
    if (ras_expect != 0) fail($sformatf("%0d burst parity errors not reported", ras_expect));
    for (int t = 0; t < 3; t++) begin
      for (int k = 0; k < 4; k++) begin
        if (slot_valid(table_e'(t), idx[t][k])) fail("burst slot still valid");
        foreach (model[i]) if (same_key(model[i], e[t][k])) model[i].killed = cycle;
      end
    end
    n_cleared += 12;
  endtask

  // Fill a record, then flip one stored bit, or the parity bit, of its slot
  task automatic fill_and_flip(table_e tab, logic [VMID_W-1:0] vmid, bit parity_only,
                               output ent_t e, output int idx);
    e = wild_entry(tab, vmid);
    direct_fill(e);
    idx = find_slot(e);
    if (idx < 0 || !slot_valid(tab, idx)) fail("filled record not found in the array");
    @(negedge clk);
    flip_slot(tab, idx, parity_only);
  endtask

  // Flip one stored bit, or the parity bit, of a valid slot
  task automatic inject(table_e tab, int k, bit parity_only);
    ent_t e;
    int   idx;
    fill_and_flip(tab, 16'h1000 + 16'(k), parity_only, e, idx);
    probe_slot(tab, idx);
    foreach (model[i]) if (model[i].tab == tab && same_key(model[i], e)) model[i].killed = cycle;
  endtask

  // Invalidate a record, then turn its valid bit back on
  task automatic resurrect(table_e tab, int k);
    ent_t e;
    int idx;
    logic [INVD_W-1:0] d;
    e = wild_entry(tab, 16'h2000 + 16'(k));
    direct_fill(e);
    idx = find_slot(e);
    if (idx < 0) fail("filled record not found in the array");
    d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_S2_VMID;
    d[INVD_VMID_LSB+:VMID_W] = e.vmid;
    direct_bc(d);
    if (slot_valid(tab, idx)) fail("by-VMID invalidation left the record valid");
    @(negedge clk);
    case (tab)
      T_S1: u_dut.u_s1wc.pwc_valid[idx] = 1'b1;
      T_S2: u_dut.u_s2wc.pwc_valid[idx] = 1'b1;
      default: u_dut.u_ntlb.pwc_valid[idx] = 1'b1;
    endcase
    probe_slot(tab, idx);
  endtask

  // Turn on the valid bit of a slot not filled since reset, over a record
  // whose parity bit happens to agree with it
  task automatic unfilled(table_e tab, int k);
    ent_t e;
    int   idx;
    e   = wild_entry(tab, 16'h4000 + 16'(k));
    idx = k;
    @(negedge clk);
    case (tab)
      T_S1: begin
        u_dut.u_s1wc.pwc_entry[idx]  = pack_s1(e) | (S1F_W'(1) << S1F_DATA_LSB);
        u_dut.u_s1wc.pwc_parity[idx] = ^{1'b1, u_dut.u_s1wc.pwc_entry[idx]};
        u_dut.u_s1wc.pwc_valid[idx]  = 1'b1;
      end
      T_S2: begin
        u_dut.u_s2wc.pwc_entry[idx]  = pack_s2(e);
        u_dut.u_s2wc.pwc_parity[idx] = ^{1'b1, u_dut.u_s2wc.pwc_entry[idx]};
        u_dut.u_s2wc.pwc_valid[idx]  = 1'b1;
      end
      default: begin
        u_dut.u_ntlb.pwc_entry[idx]  = pack_nt(e);
        u_dut.u_ntlb.pwc_parity[idx] = ^{1'b1, u_dut.u_ntlb.pwc_entry[idx]};
        u_dut.u_ntlb.pwc_valid[idx]  = 1'b1;
      end
    endcase
    probe_slot(tab, idx);
  endtask

  // Issue a lookup and a descriptor offset cycles apart, the descriptor first
  // when the offset is negative
  task automatic issue_race(lk_t l, logic [INVD_W-1:0] d, int offset);
    @(negedge clk);
    if (offset < 0) begin
      forced_bc = 1;
      forced_bc_desc = d;
      repeat (-offset) @(negedge clk);
      forced_q.push_back(l);
    end else begin
      forced_q.push_back(l);
      repeat (offset) @(negedge clk);
      forced_bc = 1;
      forced_bc_desc = d;
    end
    wait_quiet(8);
    if (ack_due != 0) fail("no acknowledgment of a race descriptor");
  endtask

  function automatic lk_t directed_lookup();
    lk_t l;
    l.issued = 0;
    l.s1 = 0;
    l.key = '0;
    l.s2 = 0;
    l.vmid = '0;
    l.ipa = '0;
    l.expect_miss = 0;
    l.miss_mask = 3'b000;
    l.lost_compare = 3'b000;
    l.directed = 1;
    l.want_hit = 3'b000;
    l.want_level = 2'd0;
    return l;
  endfunction

  // Look up one entry of each structure while a by-VMID descriptor that
  // covers all three is broadcast at the given offset from the lookup. Only
  // a descriptor two or more cycles after the lookup leaves the hits.
  task automatic race_all(int k, int offset);
    ent_t e1;
    ent_t e2;
    ent_t e3;
    lk_t l;
    logic [S1F_W-1:0] word;
    logic [INVD_W-1:0] d;
    e1 = wild_entry(T_S1, 16'h6000 + 16'(k));
    e2 = wild_entry(T_S2, e1.vmid);
    e3 = wild_entry(T_NT, e1.vmid);
    e3.page = e2.page;
    direct_fill(e1);
    direct_fill(e2);
    direct_fill(e3);
    word = pack_s1(e1);
    l = directed_lookup();
    l.s1 = 1;
    l.key = word[S1K_W-1:0];
    l.s2 = 1;
    l.vmid = e2.vmid;
    l.ipa = e2.page;
    l.want_hit = (offset >= 2) ? 3'b111 : 3'b000;
    l.want_level = 2'd2;
    d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_S2_VMID;
    d[INVD_VMID_LSB+:VMID_W] = e1.vmid;
    issue_race(l, d, offset);
  endtask

  // Look up an S1WC key held at levels 1 and 2 while a by-IPA descriptor that
  // covers only the level-2 entry is broadcast at the given offset. A
  // descriptor one cycle after the lookup clears the selected entry, so the
  // answer is a miss and not the level-1 entry.
  task automatic race_levels(int k, int offset);
    ent_t e1;
    ent_t e2;
    lk_t l;
    logic [S1F_W-1:0] word;
    logic [INVD_W-1:0] d;
    e2 = wild_entry(T_S1, 16'h6100 + 16'(k));
    e2.s2blk = 0;
    e1 = e2;
    e1.level = 2'd1;
    e1.pa = e2.pa ^ 36'h1;
    e1.ipa = e2.ipa ^ 36'h100;
    e1.sig = 32'd1 << ((pst_sig_index(e2.ipa) + 5'd1) % 32);
    d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_S2_IPA;
    d[INVD_VMID_LSB+:VMID_W] = e2.vmid;
    d[INVD_PAGE_LSB+:PN_W] = e2.ipa;
    if (!covers(e2, d) || covers(e1, d)) fail("race descriptor covers the wrong levels");
    direct_fill(e1);
    direct_fill(e2);
    word = pack_s1(e2);
    l = directed_lookup();
    l.s1 = 1;
    l.key = word[S1K_W-1:0];
    l.want_hit[T_S1] = (offset < 0 || offset >= 2);
    l.want_level = (offset < 0) ? 2'd1 : 2'd2;
    issue_race(l, d, offset);

    // Remove the level-1 entry
    d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = INV_S2_VMID;
    d[INVD_VMID_LSB+:VMID_W] = e2.vmid;
    direct_bc(d);
  endtask

  // Pulse reset between two clock edges while the copy of a corrupted entry
  // waits for its check. No clock edge falls inside the pulse, so only the
  // reset of the selection keeps the check from running after it.
  task automatic reset_in_check();
    ent_t e;
    int idx;
    logic [PN_W-1:0] page;
    fill_and_flip(T_S1, 16'h5100, 1, e, idx);
    forced_q.push_back(slot_lookup(T_S1, idx, page));
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (!u_dut.u_s1wc.pwc_selected_s2 || !u_dut.u_s1wc.pwc_sel_s2[idx])
      fail("corrupted entry not waiting for its check at the reset pulse");
    rst_n = 1'b0;
    #2;
    rst_n = 1'b1;
    reset_models();
    ras_expect = 0;
    wait_quiet(8);
    if (slot_valid(T_S1, idx)) fail("entry valid after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Fill over the entry that a lookup selects
  typedef enum {
    A_MISS,
    A_OLD,
    A_NEW,
    A_SHALLOW,
    A_OTHER
  } answer_e;

  int unsigned n_refill;
  int n_slots = ENTRIES;

  function automatic string table_name(table_e tab);
    case (tab)
      T_S1: return "S1WC";
      T_S2: return "S2WC";
      default: return "NTLB";
    endcase
  endfunction

  function automatic string answer_name(answer_e a);
    case (a)
      A_MISS: return "miss";
      A_OLD: return "hit on the old entry";
      A_NEW: return "hit on the new entry";
      A_SHALLOW: return "hit on the shallower entry";
      default: return "hit on a record that was never filled";
    endcase
  endfunction

  // Lookup of a record's own key
  function automatic lk_t key_lookup(ent_t e);
    lk_t l;
    logic [S1F_W-1:0] word;
    l = directed_lookup();
    l.directed = 0;
    if (e.tab == T_S1) begin
      word  = pack_s1(e);
      l.s1  = 1;
      l.key = word[S1K_W-1:0];
    end else begin
      l.s2   = 1;
      l.vmid = e.vmid;
      l.ipa  = e.page;
    end
    return l;
  endfunction

  // Give a record data that differs from a reference record in every field
  function automatic ent_t differ(ent_t e, ent_t from);
    e.pa = ~from.pa;
    e.ipa = ~from.ipa;
    e.sig = {from.sig[SIG_W-2:0], from.sig[SIG_W-1]};
    e.s2blk = !from.s2blk;
    e.wun = ~from.wun;
    e.perm = ~from.perm;
    e.mt = (from.mt == 3'd4) ? 3'd0 : from.mt + 3'd1;
    return e;
  endfunction

  // Find the slot that holds a record. The bound is a variable so that the
  // search is not unrolled, because an unrolled copy at every call makes the
  // testbench slow to compile.
  function automatic int held_slot(ent_t e);
    logic [S1F_W-1:0] word1;
    logic [S2F_W-1:0] word2;
    logic [NTF_W-1:0] word3;
    word1 = pack_s1(e) | (S1F_W'(1) << S1F_DATA_LSB);
    word2 = pack_s2(e);
    word3 = pack_nt(e);
    for (int i = 0; i < n_slots; i++) begin
      case (e.tab)
        T_S1: if (u_dut.u_s1wc.pwc_entry[i] == word1) return i;
        T_S2: if (u_dut.u_s2wc.pwc_entry[i] == word2) return i;
        default: if (u_dut.u_ntlb.pwc_entry[i] == word3) return i;
      endcase
    end
    return -1;
  endfunction

  // Whole answer of one structure, compared with a record
  function automatic bit answer_is(table_e tab, logic [S1R_W_TOTAL-1:0] s1,
                                   logic [S2R_W_TOTAL-1:0] s2, ent_t e);
    case (tab)
      T_S1: return s1 == s1_data(e);
      T_S2: return s2[S2R_WHIT_LSB] && s2[S2R_WLEVEL_LSB+:2] == e.level &&
          s2[S2R_WPA_LSB+:PN_W] == e.pa;
      default: return s2[S2R_NHIT_LSB] && s2[S2R_NPPN_LSB+:PN_W] == e.pa &&
          s2[S2R_NSIZE_LSB+:SIZE_W] == e.level && s2[S2R_NPERM_LSB+:3] == e.perm &&
          s2[S2R_NMT_LSB+:MT_W] == e.mt;
    endcase
  endfunction

  function automatic answer_e classify(table_e tab, logic [S1R_W_TOTAL-1:0] s1,
                                       logic [S2R_W_TOTAL-1:0] s2, ent_t old_ent,
                                       ent_t new_ent, ent_t shallow_ent, bit has_shallow);
    bit hit;
    case (tab)
      T_S1: hit = s1[S1R_HIT_LSB];
      T_S2: hit = s2[S2R_WHIT_LSB];
      default: hit = s2[S2R_NHIT_LSB];
    endcase
    if (!hit) return A_MISS;
    if (answer_is(tab, s1, s2, old_ent)) return A_OLD;
    if (answer_is(tab, s1, s2, new_ent)) return A_NEW;
    if (has_shallow && answer_is(tab, s1, s2, shallow_ent)) return A_SHALLOW;
    return A_OTHER;
  endfunction

  // Answer the guide requires for a fill offset cycles after the lookup
  function automatic answer_e refill_expect(table_e tab, int offset);
    if (offset < 0) return A_NEW;
    if (offset == 0) return (tab == T_NT) ? A_MISS : A_SHALLOW;
    if (offset == 1) return A_MISS;
    return A_OLD;
  endfunction

  function automatic logic [ENTRIES-1:0] used_bits(table_e tab);
    case (tab)
      T_S1: return u_dut.u_s1wc.pwc_used;
      T_S2: return u_dut.u_s2wc.pwc_used;
      default: return u_dut.u_ntlb.pwc_used;
    endcase
  endfunction

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Fill a structure to capacity, look up one entry of it, and fill a new
  // translation offset cycles after the lookup. Up to the select cycle the
  // fill takes the selected entry. The select sets the entry's bit and clears
  // every other, so a later fill takes the lowest other entry.
  task automatic refill_case(table_e tab, int offset);
    ent_t order[$];
    ent_t old_ent;
    ent_t new_ent;
    ent_t shallow_ent;
    bit has_shallow;
    int selected;
    int target;
    int shallow_slot;
    logic [PN_W-1:0] page;
    longint issue;
    logic [S1R_W_TOTAL-1:0] s1;
    logic [S2R_W_TOTAL-1:0] s2;
    answer_e want;
    answer_e seen;
    bit other_hit;
    lk_t probe;
    string name;

    // Start from empty arrays
    pulse_reset();
    name = $sformatf("%s fill at u%s%0d", table_name(tab), (offset < 0) ? "-" : "+",
                      (offset < 0) ? -offset : offset);

    // Build the old, new and shallower records of one key
    page = {$urandom(), 4'($urandom())};
    has_shallow = (tab != T_NT);
    old_ent = wild_entry(tab, 16'h7100);
    old_ent.page = page;
    old_ent.level = (tab == T_NT) ? SIZE_4K : 2'd1;
    new_ent = differ(old_ent, old_ent);
    new_ent.level = (tab == T_NT) ? SIZE_2M : 2'd2;
    shallow_ent = wild_entry(tab, old_ent.vmid);
    shallow_ent.tagid = old_ent.tagid;
    shallow_ent.root = old_ent.root;
    shallow_ent.level = 2'd0;
    shallow_ent.page = page ^ (PN_W'(1) << 18);
    probe = key_lookup(old_ent);
    if (key_match(shallow_ent, tab, probe.key, probe.vmid, probe.ipa) != has_shallow ||
        !key_match(new_ent, tab, probe.key, probe.vmid, probe.ipa))
      fail("refill records do not meet the lookup key as planned");

    // Place the records among fillers of their own VMIDs
    selected = $urandom_range(ENTRIES - 1);
    shallow_slot = (selected + 1 + $urandom_range(ENTRIES - 2)) % ENTRIES;
    target = (offset < 2) ? selected : (selected == 0) ? 1 : 0;
    while (order.size() < ENTRIES) order.push_back(wild_entry(tab, 16'h7000 + 16'(order.size())));
    order[selected] = old_ent;
    if (has_shallow) order[shallow_slot] = shallow_ent;

    // Fill the structure, each fill taking the lowest invalid entry
    foreach (order[k]) begin
      @(negedge clk);
      forced_fill = 1;
      forced_fill_ent = order[k];
    end
    wait_quiet(3);
    @(negedge clk);
    foreach (order[k])
      if (held_slot(order[k]) != k || !slot_valid(tab, k))
        fail($sformatf("%s: fill %0d not placed in entry %0d", name, k, k));

    // Touch every other entry twice, so that only the old entry's bit is clear.
    // The second pass is needed because a wrap of the bits during the first
    // can leave some touched entries clear.
    repeat (2) foreach (order[k]) if (k != selected) forced_q.push_back(key_lookup(order[k]));
    wait_quiet(2 * ENTRIES + 6);
    @(negedge clk);
    if (used_bits(tab) != ~(ENTRIES'(1) << selected))
      fail($sformatf("%s: not-recently-used bits %h after the touches, expected only entry %0d clear",
                     name, used_bits(tab), selected));

    // Issue the lookup and the fill offset cycles apart
    if (offset < 0) begin
      forced_fill = 1;
      forced_fill_ent = new_ent;
      repeat (-offset) @(negedge clk);
      issue = cycle + 2;
      forced_q.push_back(key_lookup(old_ent));
    end else begin
      issue = cycle + 2;
      forced_q.push_back(key_lookup(old_ent));
      repeat (offset) @(negedge clk);
      forced_fill = 1;
      forced_fill_ent = new_ent;
    end

    // Take the answer in cycle u + 3
    while (cycle < issue + 2) @(negedge clk);
    s1 = s1_rsp;
    s2 = s2_rsp;
    want = refill_expect(tab, offset);
    seen = classify(tab, s1, s2, old_ent, new_ent, shallow_ent, has_shallow);
    other_hit = (tab == T_S2) ? s2[S2R_NHIT_LSB] : (tab == T_NT) ? s2[S2R_WHIT_LSB] : 1'b0;
    $display("tb_pwc: %s, lookup of entry %0d, fill into entry %0d, answer %s", name, selected,
             target, answer_name(seen));
    if (seen != want)
      fail($sformatf("%s: lookup issued in cycle %0d answered %s, expected %s", name, issue,
                     answer_name(seen), answer_name(want)));
    if (other_hit) fail($sformatf("%s: hit in the other stage-2 structure, which is empty", name));

    // Check the entry that the new translation took
    wait_quiet(4);
    @(negedge clk);
    if (held_slot(new_ent) != target || !slot_valid(tab, target))
      fail($sformatf("%s: new translation in entry %0d, expected %0d", name, held_slot(new_ent),
                     target));
    if (held_slot(old_ent) != ((target == selected) ? -1 : selected))
      fail($sformatf("%s: old translation in entry %0d", name, held_slot(old_ent)));
    n_refill++;
  endtask

  // Sweep the fill from three cycles before the select cycle to two after it
  task automatic refill_sweep();
    table_e tables[$] = '{T_S1, T_S2, T_NT};
    int offsets[$] = '{-2, -1, 0, 1, 2, 3};
    random_on = 0;
    strict = 0;
    count_check = 0;
    wide = 1;

    // Keep the loops rolled, so that the case is built once
    foreach (tables[t]) foreach (offsets[k]) refill_case(tables[t], offsets[k]);
    if (n_refill != 18) fail($sformatf("%0d refill cases checked, expected 18", n_refill));
    $display("tb_pwc: %0d refill cases checked", n_refill);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  initial begin
    int unsigned phase_len;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($urandom(seed));
    phase_len = run_cycles / 4;
    $display("tb_pwc: seed %0d, %0d cycles", seed, run_cycles);
    random_on = 0;
    strict = 1;
    wide = 0;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Run only the refill sweep when asked. The wait after $finish is needed
    // because the simulator runs on to the next wait, into the random phases.
    if ($test$plusargs("refill")) begin
      $display("tb_pwc: refill phase");
      refill_sweep();
      $display("TEST PASSED");
      $finish;
      @(posedge clk);
    end

    // Flip on valid bits of slots not filled since reset
    $display("tb_pwc: unfilled-slot phase");
    count_check = 0;
    wait_quiet(4);
    for (int k = 0; k < 6; k++) unfilled(table_e'(k % 3), k);
    count_check = 1;

    // Descriptors from one cycle before to three cycles after a lookup
    $display("tb_pwc: descriptor race phase");
    for (int offset = -1; offset <= 3; offset++) begin
      race_all(offset + 1, offset);
      race_levels(offset + 1, offset);
    end
    if (n_race != 10 || n_race_hit != 5)
      fail($sformatf(
           "race answers checked %0d with %0d hits, expected 10 with 5", n_race, n_race_hit));

    // Strict phase, every live entry must be found
    $display("tb_pwc: strict phase");
    random_on = 1;
    while (cycle < phase_len) @(posedge clk);

    // Parity phase on records with far-apart keys
    $display("tb_pwc: parity phase");
    random_on   = 0;
    count_check = 0;
    wait_quiet(8);
    for (int k = 0; k < 24; k++) inject(table_e'(k % 3), k, (k % 4 == 3));
    $display("tb_pwc: reset pulse in the check cycle");
    reset_in_check();
    $display("tb_pwc: resurrection phase");
    for (int k = 0; k < 6; k++) resurrect(table_e'(k % 3), k);
    $display("tb_pwc: parity burst");
    parity_burst(16'h3000);
    strict = 0;

    // Reset in mid-traffic while a corrupted entry is in the select cycle of
    // its lookup. No event may follow, and the first lookup must miss.
    $display("tb_pwc: reset in mid-traffic");
    begin
      ent_t e;
      int idx;
      logic [PN_W-1:0] page;
      fill_and_flip(T_S1, 16'h5000, 1, e, idx);
      random_on = 1;
      wait_quiet(200);
      @(negedge clk);
      forced_q.push_back(slot_lookup(T_S1, idx, page));
      repeat (2) @(posedge clk);
      @(negedge clk);
      if (!u_dut.u_s1wc.pwc_lk_valid_s1 || !u_dut.u_s1wc.pwc_onehot_s1[idx])
        fail("corrupted entry not in its select cycle at reset");
      rst_n = 1'b0;
      wait_quiet(3);
      @(negedge clk);
      rst_n = 1'b1;
      repeat (8) begin
        @(posedge clk);
        if (ras_valid) fail("error event after reset");
      end
    end
    strict = 1;
    count_check = 1;
    while (cycle < 2 * phase_len) @(posedge clk);
    strict = 0;

    // Wide phase, replacement under pressure
    $display("tb_pwc: wide phase");
    wide = 1;
    random_on = 1;
    while (cycle < 4 * phase_len) begin
      @(posedge clk);
      if (cycle % 5000 == 0) $display("tb_pwc: cycle %0d", cycle);
    end
    random_on = 0;
    wait_quiet(10);

    $display("tb_pwc: s1 hits %0d misses %0d, s2wc hits %0d, ntlb hits %0d, s2 misses %0d",
             n_s1_hit, n_s1_miss, n_s2w_hit, n_nt_hit, n_s2_miss);
    $display(
        "tb_pwc: fills kept %0d dropped %0d duplicate %0d, descriptors %0d in %0d batches, parity %0d",
        n_fill_ok, n_fill_drop, n_fill_dup, n_inv, n_batches, n_perr);
    $display("tb_pwc: error events with several errors %0d", n_perr_multi);
    if (n_s1_hit < 100 || n_s2w_hit < 100 || n_nt_hit < 100 || n_fill_drop == 0 || n_fill_dup == 0 || n_perr < 42 || n_perr_multi < 4)
      fail("scenarios not all exercised");
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (1000000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
