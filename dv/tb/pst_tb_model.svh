// Transaction-level reference model

class pst_model;
  pst_mem        mem;
  inv_t          invs            [$];

  // Error causes the running test provokes. Each error must also be
  // explained by a word that its own walk touched.
  bit            allow_bus_error;
  bit            allow_timeout;
  bit            allow_retry;
  bit            allow_no_excl;

  // Register values that decide the error causes
  int            timeout_limit;
  int            retry_limit;

  // Set when the memory can hold a walk past the limit without a stalled
  // read, for example with its address channels closed. A TIMEOUT is then
  // also allowed after the limit, or for a walk over a stalled word whose
  // read was not seen.
  bit            slow_memory;

  // Sizes that bound how long a walk runs and returns
  int            num_walkers;
  int            num_slices;
  int            num_waiters;

  // Contexts that have walked with the last acceptance of each, resets,
  // and the time base
  ctx_t          known_ctx       [$];
  longint        known_last_ps   [$];
  longint        reset_ps        [$];
  longint        cycle_ps;
  longint        now_cycle;

  int            max_walks;
  int            max_versions;
  int            checked;
  int            used_old;

  // State of the walk being evaluated
  int            choice          [$];
  int            nver            [$];
  int            rd_idx;
  bit     [44:0] read_keys       [$];
  bit     [44:0] update_keys     [$];
  use_t          used            [$];
  bit            ad_missing;
  int            fault_use;

  // Result of the walk being evaluated
  bit            res_global;
  bit     [ 1:0] res_gsize;
  string         last_reason;
  string         retired_how;
  string         retired_text;

  function new(pst_mem m);
    mem = m;
    max_walks = 512;
    max_versions = 32;
    checked = 0;
    used_old = 0;
    timeout_limit = RESET_WALK_TIMEOUT;
    retry_limit = RESET_RETRY_LIMIT;
    cycle_ps = 10;
    now_cycle = 0;
    slow_memory = 1;
    num_walkers = 8;
    num_slices = 4;
    num_waiters = 16;
  endfunction

  function automatic string ctx_text(ctx_t c);
    return $sformatf("mode %0d vmid %0d pcid %0d groot %h s2root %h", c.mode, c.vmid, c.pcid,
                     c.groot, c.s2root);
  endfunction

  function automatic bit same_ctx(ctx_t a, ctx_t b);
    return a.mode == b.mode && a.vmid == b.vmid && a.pcid == b.pcid && a.asid == b.asid &&
        a.groot == b.groot && a.hroot == b.hroot && a.s2root == b.s2root;
  endfunction

  // Record a context that lookups use, once, with its latest acceptance
  function void note_ctx(ctx_t c, longint time_ps = -1);
    longint t = (time_ps >= 0) ? time_ps : $time;
    foreach (known_ctx[i])
    if (same_ctx(known_ctx[i], c)) begin
      if (t > known_last_ps[i]) known_last_ps[i] = t;
      return;
    end
    known_ctx.push_back(c);
    known_last_ps.push_back(t);
  endfunction

  // Same address space apart from the stage-2 root, which is in no tag
  function automatic bit other_s2root(ctx_t a, ctx_t b);
    return a.mode == MODE_NESTED && b.mode == MODE_NESTED && a.vmid == b.vmid &&
        a.pcid == b.pcid && a.groot == b.groot && a.s2root != b.s2root;
  endfunction

  // Commands that make the outstanding lookups of a context answer-only
  function automatic bit marks(inv_t inv, ctx_t ctx);
    bit guest = (ctx.mode == MODE_NESTED) || (ctx.mode == MODE_S2OFF);
    bit vm = (inv.vmid == ctx.vmid);
    bit tag = (inv.tagid == ctx_tagid(ctx));
    case (inv.kind)
      INV_GUEST_PCID: return guest && vm && tag;
      INV_GUEST_GLOBAL, INV_GUEST_ALL, INV_S2_VMID: return guest && vm;
      INV_HOST_ASID: return ctx.mode == MODE_HOST && tag;
      default: return 0;
    endcase
  endfunction

  // A translation made under another context is gone for good once a command
  // that covers it and marks that context has completed before the lookup,
  // if no lookup of that context was accepted after the command. Lookups of
  // it still outstanding at the command are answered but cache nothing, so
  // none of them brings the translation back. A reset after the last lookup
  // of the context does the same. Other commands restart the walks of those
  // lookups, which may then write what they read from the current tables.
  function bit retired(int k, lookup_t lk, output string how);
    how = "";
    foreach (reset_ps[i])
    if (reset_ps[i] > known_last_ps[k] && reset_ps[i] < lk.accept_ps) begin
      how = $sformatf("a reset at %0t", reset_ps[i]);
      return 1;
    end
    foreach (invs[i])
    if (invs[i].accept_ps >= known_last_ps[k] && invs[i].done_ps < lk.accept_ps &&
        marks(
          invs[i], known_ctx[k]
      ) && covers_tlb(
          invs[i], known_ctx[k], res_global, res_gsize, lk.va
      )) begin
      how = $sformatf("invalidation type %0d vmid %0d tag %0d accepted %0t done %0t",
                      invs[i].kind, invs[i].vmid, invs[i].tagid, invs[i].accept_ps,
                      invs[i].done_ps);
      return 1;
    end
    return 0;
  endfunction

  // A reset clears every cache and abandons every walk
  function void note_reset(longint time_ps);
    reset_ps.push_back(time_ps);
  endfunction

  // Read one word under the current choice of versions
  function bit [63:0] rd(bit [47:0] pa, int role, int level, bit [35:0] region, bit [1:0] format);
    bit [44:0] key = pa[47:3];
    int n_old = 0;
    int c;
    use_t u;
    bit [63:0] value;
    if (mem.edits_of.exists(key)) n_old = mem.edits_of[key].size();
    if (n_old > max_versions) n_old = max_versions;
    if (rd_idx >= choice.size()) choice.push_back(0);
    if (rd_idx >= nver.size()) nver.push_back(0);
    nver[rd_idx] = n_old + 1;
    c = choice[rd_idx];
    if (c > n_old) c = n_old;
    u.edit = -1;
    value  = mem.peek(pa);
    if (c > 0) begin
      u.edit = mem.edits_of[key][mem.edits_of[key].size()-c];
      value  = mem.edits[u.edit].old_value;
    end
    if (rd_idx >= read_keys.size()) read_keys.push_back(key);
    else read_keys[rd_idx] = key;
    u.role = role;
    u.level = level;
    u.region = region;
    u.is_table = 0;
    u.fmt = format;
    used.push_back(u);
    rd_idx++;
    return value;
  endfunction

  function automatic bit [1:0] level_size(int level);
    return level == 1 ? SIZE_1G : (level == 2 ? SIZE_2M : SIZE_4K);
  endfunction

  function automatic bit [47:0] size_mask(bit [1:0] size);
    return size == SIZE_1G ? 48'h3FFF_FFFF : (size == SIZE_2M ? 48'h1F_FFFF : 48'hFFF);
  endfunction

  function automatic bit [8:0] va_index(bit [47:0] va, int level);
    return va[47-9*level-:9];
  endfunction

  // Host-format walk for stage 2 or host native stage 1
  function bit [3:0] host_walk(bit [35:0] root, bit [47:0] addr, bit stage1, output bit [47:0] pa,
                               output bit [1:0] size, output bit [63:0] leaf, output int level);
    bit [35:0] table_page = root;
    bit [63:0] d;
    int role;
    pa = 0;
    size = 0;
    leaf = 0;
    level = 0;
    for (int lv = 0; lv < 4; lv++) begin
      level = lv;
      role = stage1 ? ROLE_S1_TABLE : ROLE_S2;
      d = rd({table_page, 12'h000} + {va_index(addr, lv), 3'b000}, role, lv, addr[47:12], FMT_HOST);
      if (!d[HD_VALID]) begin
        if (stage1) used[used.size()-1].role = ROLE_S1_LEAF;
        fault_use = used.size() - 1;
        return CAUSE_NOT_PRESENT;
      end
      if (d[63:48] != 0 || d[HD_RSVD11]) begin
        if (stage1) used[used.size()-1].role = ROLE_S1_LEAF;
        fault_use = used.size() - 1;
        return CAUSE_RESERVED;
      end
      if (lv <= 2 && d[HD_TABLE]) begin
        used[used.size()-1].is_table = 1;
        table_page = d[47:12];
        continue;
      end
      if (stage1) used[used.size()-1].role = ROLE_S1_LEAF;
      fault_use = used.size() - 1;
      if (lv == 0 || (lv == 3 && !d[HD_TABLE])) return CAUSE_RESERVED;
      if (lv == 1 && d[29:12] != 0) return CAUSE_RESERVED;
      if (lv == 2 && d[20:12] != 0) return CAUSE_RESERVED;
      if (d[HD_MT_MSB:HD_MT_LSB] > MT_WB) return CAUSE_RESERVED;
      size = level_size(lv);
      pa   = ({d[47:12], 12'h000} & ~size_mask(size)) | (addr & size_mask(size));
      leaf = d;
      if (!d[HD_AF]) begin
        ad_missing = 1;
        update_keys.push_back(read_keys[rd_idx-1]);
      end
      fault_use = -1;
      return CAUSE_NONE;
    end
    return CAUSE_NONE;
  endfunction

  function automatic rsp_t make_fault(bit stage, int level, bit [3:0] cause, bit table_flag,
                                      bit [47:0] va, bit [47:0] ipa);
    rsp_t r;
    r = '{default: 0};
    r.status = STATUS_FAULT;
    r.fstage = stage;
    r.flevel = level;
    r.cause = cause;
    r.ftable = table_flag;
    r.gva = va;
    r.ipa = ipa;
    return r;
  endfunction

  // One walk under the current version choice
  function rsp_t walk(ctx_t ctx, bit [47:0] va, bit [1:0] acc, bit user);
    rsp_t r;
    bit [47:0] pa;
    bit [1:0] size;
    bit [63:0] leaf;
    int level;
    bit [3:0] cause;
    r = '{default: 0};
    fault_use = -1;
    ad_missing = 0;
    update_keys.delete();
    res_global = 0;
    res_gsize = 0;

    // Host native
    if (ctx.mode == MODE_HOST) begin
      cause = host_walk(ctx.hroot, va, 1, pa, size, leaf, level);
      if (cause != CAUSE_NONE) return make_fault(STAGE_1, level, cause, 0, va, 0);
      res_global = leaf[HD_G];
      res_gsize  = size;
      if (user && !leaf[HD_U]) return make_fault(STAGE_1, level, CAUSE_PERM_USER, 0, va, 0);
      if (acc == ACC_STORE && !leaf[HD_W])
        return make_fault(STAGE_1, level, CAUSE_PERM_WRITE, 0, va, 0);
      if (acc == ACC_FETCH && !leaf[HD_X])
        return make_fault(STAGE_1, level, CAUSE_PERM_EXEC, 0, va, 0);
      if (acc == ACC_LOAD && !leaf[HD_R])
        return make_fault(STAGE_1, level, CAUSE_PERM_READ, 0, va, 0);
      r.status = STATUS_OK;
      r.pa = pa;
      r.size = size;
      r.mt = leaf[HD_MT_MSB:HD_MT_LSB];
      r.perm = {leaf[HD_U], leaf[HD_X], leaf[HD_W], leaf[HD_R]};
      return r;
    end

    // Guest modes
    begin
      bit nested = (ctx.mode == MODE_NESTED);
      bit [35:0] table_ipa = ctx.groot;
      bit [47:0] desc_ipa[4];
      bit [47:0] desc_pa;
      bit tbl_w[4];
      int tbl_lvl[4];
      bit acc_a[4];
      bit gw = 1, gu = 1, gnx = 0;
      bit [63:0] d;
      int leaf_lv = 3;
      bit [1:0] gsize = SIZE_4K;
      bit [47:0] final_ipa;
      bit [2:0] gmt;
      bit [63:0] s2leaf;
      bit [1:0] s2size;
      int s2lvl;
      bit [47:0] final_pa;

      for (int lv = 0; lv < 4; lv++) begin
        desc_ipa[lv] = {table_ipa, 12'h000} + {va_index(va, lv), 3'b000};
        tbl_w[lv] = 1;
        tbl_lvl[lv] = 0;
        if (nested) begin
          cause = host_walk(ctx.s2root, desc_ipa[lv], 0, desc_pa, size, s2leaf, level);
          if (cause != CAUSE_NONE) return make_fault(STAGE_2, level, cause, 1, va, desc_ipa[lv]);
          if (!s2leaf[HD_R])
            return make_fault(STAGE_2, level, CAUSE_PERM_READ, 1, va, desc_ipa[lv]);
          tbl_w[lv]   = s2leaf[HD_W];
          tbl_lvl[lv] = level;
        end else desc_pa = desc_ipa[lv];
        d = rd(desc_pa, ROLE_S1_TABLE, lv, va[47:12], FMT_GUEST);
        if (!d[GD_P] || d[51:48] != 0 || (lv == 0 && d[GD_PS]) || (lv == 3) || d[GD_PS]) begin
          used[used.size()-1].role = ROLE_S1_LEAF;
          fault_use = used.size() - 1;
        end
        if (!d[GD_P]) return make_fault(STAGE_1, lv, CAUSE_NOT_PRESENT, 0, va, 0);
        if (d[51:48] != 0) return make_fault(STAGE_1, lv, CAUSE_RESERVED, 0, va, 0);
        if (lv == 0 && d[GD_PS]) return make_fault(STAGE_1, lv, CAUSE_RESERVED, 0, va, 0);
        if (lv == 1 && d[GD_PS] && d[29:13] != 0)
          return make_fault(STAGE_1, lv, CAUSE_RESERVED, 0, va, 0);
        if (lv == 2 && d[GD_PS] && d[20:13] != 0)
          return make_fault(STAGE_1, lv, CAUSE_RESERVED, 0, va, 0);
        fault_use = -1;
        acc_a[lv] = d[GD_A];
        if (!d[GD_A]) begin
          ad_missing = 1;
          update_keys.push_back(read_keys[rd_idx-1]);
        end
        gw  = gw & d[GD_RW];
        gu  = gu & d[GD_US];
        gnx = gnx | d[GD_NX];
        if (lv == 3 || d[GD_PS]) begin
          leaf_lv = lv;
          gsize   = level_size(lv);
          break;
        end
        used[used.size()-1].is_table = 1;
        table_ipa = d[47:12];
      end

      // Guest leaf checks
      res_global = d[GD_G];
      res_gsize  = gsize;
      if (user && !gu) return make_fault(STAGE_1, leaf_lv, CAUSE_PERM_USER, 0, va, 0);
      if (acc == ACC_STORE && !gw) return make_fault(STAGE_1, leaf_lv, CAUSE_PERM_WRITE, 0, va, 0);
      if (acc == ACC_FETCH && gnx) return make_fault(STAGE_1, leaf_lv, CAUSE_PERM_EXEC, 0, va, 0);
      if (acc == ACC_STORE && !d[GD_D]) ad_missing = 1;

      // A store merged into this walk may set D on the leaf
      if (!d[GD_D] && d[GD_A]) update_keys.push_back(read_keys[rd_idx-1]);
      final_ipa = ({d[47:12], 12'h000} & ~size_mask(gsize)) | (va & size_mask(gsize));
      gmt = d[GD_PCD] ? MT_UC : (d[GD_PWT] ? MT_WT : MT_WB);

      // Final IPA through stage 2
      final_pa = final_ipa;
      s2size = SIZE_1G;
      s2leaf = 64'h0;
      s2leaf[HD_R] = 1;
      s2leaf[HD_W] = 1;
      s2leaf[HD_X] = 1;
      s2leaf[HD_MT_MSB:HD_MT_LSB] = MT_WB;
      if (nested) begin
        cause = host_walk(ctx.s2root, final_ipa, 0, final_pa, s2size, s2leaf, s2lvl);
        if (cause != CAUSE_NONE) return make_fault(STAGE_2, s2lvl, cause, 0, va, final_ipa);
        if (acc == ACC_STORE && !s2leaf[HD_W])
          return make_fault(STAGE_2, s2lvl, CAUSE_PERM_WRITE, 0, va, final_ipa);
        if (acc == ACC_FETCH && !s2leaf[HD_X])
          return make_fault(STAGE_2, s2lvl, CAUSE_PERM_EXEC, 0, va, final_ipa);
        if (acc == ACC_LOAD && !s2leaf[HD_R])
          return make_fault(STAGE_2, s2lvl, CAUSE_PERM_READ, 0, va, final_ipa);

        // Update permission on the guest table pages
        for (int lv = 0; lv <= leaf_lv; lv++)
        if (!acc_a[lv] && !tbl_w[lv])
          return make_fault(STAGE_2, tbl_lvl[lv], CAUSE_PERM_WRITE, 1, va, desc_ipa[lv]);
        if (acc == ACC_STORE && !d[GD_D] && !tbl_w[leaf_lv])
          return make_fault(STAGE_2, tbl_lvl[leaf_lv], CAUSE_PERM_WRITE, 1, va, desc_ipa[leaf_lv]);
      end

      // Combined entry
      r.status = STATUS_OK;
      r.pa = final_pa;
      r.size = (gsize < s2size) ? gsize : s2size;
      r.mt = (gmt < s2leaf[HD_MT_MSB:HD_MT_LSB]) ? gmt : s2leaf[HD_MT_MSB:HD_MT_LSB];
      r.perm[PERM_R] = s2leaf[HD_R];
      r.perm[PERM_W_BIT] = gw & s2leaf[HD_W];
      r.perm[PERM_X] = !gnx & s2leaf[HD_X];
      r.perm[PERM_U] = gu;
      return r;
    end
  endfunction

  // Coverage of a translation entry by a completed invalidation
  function automatic bit covers_tlb(inv_t inv, ctx_t ctx, bit glob, bit [1:0] gsize, bit [47:0] va);
    bit guest = (ctx.mode == MODE_NESTED) || (ctx.mode == MODE_S2OFF);
    bit host = (ctx.mode == MODE_HOST);
    bit [15:0] vmid = host ? 16'd0 : ctx.vmid;
    bit vm = (inv.vmid == vmid);
    bit tag = (inv.tagid == ctx_tagid(ctx));
    bit [47:0] mask = ~size_mask(gsize);
    bit in_page = (({inv.page, 12'h000} & mask) == (va & mask));
    case (inv.kind)
      INV_GUEST_VA: return guest && vm && (tag || glob) && in_page;
      INV_GUEST_PCID: return guest && vm && tag && !glob;
      INV_GUEST_GLOBAL: return guest && vm;
      INV_GUEST_ALL: return guest && vm && !glob;
      INV_HOST_VA: return host && (tag || glob) && in_page;
      INV_HOST_ASID: return host && tag && !glob;
      INV_S2_IPA: return (ctx.mode == MODE_NESTED) && vm;
      INV_S2_VMID: return guest && vm;
      default: return 0;
    endcase
  endfunction

  // Coverage of a stage-1 table pointer cached for this context
  function automatic bit covers_s1_table(inv_t inv, ctx_t ctx);
    bit guest = (ctx.mode == MODE_NESTED) || (ctx.mode == MODE_S2OFF);
    bit host = (ctx.mode == MODE_HOST);
    bit vm = (inv.vmid == ctx.vmid);
    bit tag = (inv.tagid == ctx_tagid(ctx));
    case (inv.kind)
      INV_GUEST_VA, INV_GUEST_PCID: return guest && vm && tag;
      INV_GUEST_GLOBAL, INV_GUEST_ALL, INV_S2_VMID: return guest && vm;
      INV_HOST_VA, INV_HOST_ASID: return host && tag;
      default: return 0;
    endcase
  endfunction

  function automatic bit region_in_level(bit [35:0] page, bit [35:0] region, int level);
    case (level)
      0: return page[35:27] == region[35:27];
      1: return page[35:18] == region[35:18];
      2: return page[35:9] == region[35:9];
      default: return page == region;
    endcase
  endfunction

  function bit covers_use(use_t u, inv_t inv, ctx_t ctx, bit [47:0] va);
    if (!covers_tlb(inv, ctx, res_global, res_gsize, va)) return 0;
    if (u.role == ROLE_S1_LEAF) return 1;
    if (u.role == ROLE_S1_TABLE) return covers_s1_table(inv, ctx);
    if (inv.kind == INV_S2_VMID) return inv.vmid == ctx.vmid;
    if (inv.kind == INV_S2_IPA)
      return inv.vmid == ctx.vmid && region_in_level(inv.page, u.region, u.level);
    return 0;
  endfunction

  // Versions used by this walk that a completed invalidation removed
  function bit any_killed(ctx_t ctx, bit [47:0] va, longint accept_ps);
    foreach (used[k]) begin
      if (used[k].edit < 0) continue;
      foreach (reset_ps[i])
      if (reset_ps[i] > mem.edits[used[k].edit].time_ps && reset_ps[i] < accept_ps) return 1;
      foreach (invs[i])
      if (invs[i].accept_ps > mem.edits[used[k].edit].time_ps && invs[i].done_ps < accept_ps &&
            covers_use(
              used[k], invs[i], ctx, va
          ))
        return 1;
    end
    return 0;
  endfunction

  function bit same_result(rsp_t exp, rsp_t got);
    if (exp.status != got.status) return 0;
    if (exp.status == STATUS_OK)
      return exp.pa == got.pa && exp.size == got.size && exp.mt == got.mt && exp.perm == got.perm;
    return exp.fstage == got.fstage && exp.flevel == got.flevel && exp.cause == got.cause &&
        exp.ftable == got.ftable && exp.gva == got.gva && exp.ipa == got.ipa;
  endfunction

  // Words of the current walk with their edits, for a failure report
  function string history(lookup_t lk);
    string h = "";
    rsp_t  r;
    choice.delete();
    nver.delete();
    rd_idx = 0;
    used.delete();
    r = walk(lk.ctx, lk.va, lk.acc, lk.user);
    for (int k = 0; k < rd_idx; k++) begin
      bit [44:0] key = read_keys[k];
      h = {h, $sformatf("\n    read %h = %h", {key, 3'b000}, mem.peek({key, 3'b000}))};
      if (mem.edits_of.exists(key))
        foreach (mem.edits_of[key][i])
        h = {
          h,
          $sformatf(
              " | edit at %0t: %h -> %h",
              mem.edits[mem.edits_of[key][i]].time_ps,
              mem.edits[mem.edits_of[key][i]].old_value,
              mem.edits[mem.edits_of[key][i]].new_value
          )
        };
    end
    foreach (invs[i])
    if (invs[i].done_ps + 64'd400000 > lk.accept_ps)
      h = {
        h,
        $sformatf(
            "\n    invalidation type %0d page %h tag %0d vmid %0d accepted %0t done %0t",
            invs[i].kind,
            invs[i].page,
            invs[i].tagid,
            invs[i].vmid,
            invs[i].accept_ps,
            invs[i].done_ps
        )
      };
    return h;
  endfunction

  // Expected result from the current tables alone
  function rsp_t expect_now(ctx_t ctx, bit [47:0] va, bit [1:0] acc, bit user);
    choice.delete();
    nver.delete();
    rd_idx = 0;
    used.delete();
    return walk(ctx, va, acc, user);
  endfunction

  // Earliest memory event that can end the walk answering a lookup. A walk
  // ends within WALK_TIMEOUT + T_end cycles of its start or its last restart
  // by an invalidation, and its result can be on its way to a waiting
  // lookup for F plus the fixed return cycles. Without a limit only the
  // last reset bounds it.
  function longint window_start(lookup_t lk);
    longint from_ps = 0;
    longint lead;
    foreach (reset_ps[i]) if (reset_ps[i] < lk.accept_ps && reset_ps[i] > from_ps) from_ps = reset_ps[i];
    if (timeout_limit != 0) begin
      lead = longint'(timeout_limit) + 8 * num_walkers + 32 + num_waiters * (num_slices + 4) +
          num_slices + 12;
      if (lk.accept_ps - lead * cycle_ps > from_ps) from_ps = lk.accept_ps - lead * cycle_ps;
    end
    return from_ps;
  endfunction

  function bit any_event(int kind, bit [44:0] keys[$], int count, longint from_ps, int more_than);
    for (int k = 0; k < count && k < keys.size(); k++)
    if (mem.events_since(kind, keys[k], from_ps) > more_than) return 1;
    return 0;
  endfunction

  // An error is allowed only when this walk touched the word that caused it.
  // A word the walk read was on its update list too if the block set one of
  // its bits since the window opened, because the tables hold that bit set
  // now.
  function bit error_explained(lookup_t lk, rsp_t exp, bit [3:0] cause);
    longint from_ps = window_start(lk);
    bit updates = (exp.status == STATUS_OK);
    bit [44:0] update_keys_then[$] = update_keys;
    for (int k = 0; k < rd_idx; k++)
    if (mem.set_since(read_keys[k], from_ps)) update_keys_then.push_back(read_keys[k]);
    case (cause)
      CAUSE_BUS_ERROR: begin
        if (any_event(EVENT_BUS_ERROR, read_keys, rd_idx, from_ps, 0)) return 1;
        if (updates && any_event(EVENT_BUS_ERROR, update_keys_then, update_keys_then.size(), from_ps, 0))
          return 1;
      end
      CAUSE_TIMEOUT: begin
        if (timeout_limit == 0) return 0;
        if (any_event(EVENT_STALL, read_keys, rd_idx, from_ps, 0)) return 1;
        if (updates && any_event(EVENT_STALL, update_keys_then, update_keys_then.size(), from_ps, 0))
          return 1;
        if (slow_memory) begin
          if (now_cycle - lk.accept_cycle >= timeout_limit) return 1;
          for (int k = 0; k < rd_idx; k++) if (mem.stall.exists(read_keys[k])) return 1;
        end
      end
      CAUSE_RETRY: begin
        if (updates && any_event(EVENT_LOST, update_keys_then, update_keys_then.size(), from_ps, retry_limit))
          return 1;
      end
      CAUSE_NO_EXCL: begin
        if (updates && any_event(EVENT_NO_EXCL, update_keys_then, update_keys_then.size(), from_ps, 0))
          return 1;
      end
      default: return 0;
    endcase
    return 0;
  endfunction

  // Walk every version choice of one context until a candidate fits
  // A context other than the lookup's own is passed with its index in
  // known_ctx, so that a translation it retired is refused.
  function bit search(lookup_t lk, ctx_t ctx, rsp_t got, bit other_space, output rsp_t first,
                      input int other_k = -1);
    rsp_t exp;
    bit candidate_ok;
    string how;
    retired_how = "";
    choice.delete();
    nver.delete();
    for (int w = 0; w < max_walks; w++) begin
      int k;
      rd_idx = 0;
      used.delete();
      exp = walk(ctx, lk.va, lk.acc, lk.user);
      if (w == 0) first = exp;
      if (got.status == STATUS_ERROR) candidate_ok = error_explained(lk, exp, got.cause);
      else begin
        candidate_ok = same_result(exp, got);
        if (candidate_ok && exp.status == STATUS_OK && ad_missing) candidate_ok = 0;
        if (candidate_ok && exp.status == STATUS_FAULT && fault_use >= 0 &&
            (exp.cause == CAUSE_NOT_PRESENT || exp.cause == CAUSE_RESERVED) &&
            used[fault_use].edit >= 0 && mem.edits[used[fault_use].edit].time_ps < lk.accept_ps)
          candidate_ok = 0;
      end

      // Another address space answers only through a global entry
      if (candidate_ok && other_space && !(exp.status == STATUS_OK && res_global)) candidate_ok = 0;
      if (candidate_ok && w > 0 && any_killed(ctx, lk.va, lk.accept_ps)) candidate_ok = 0;
      if (candidate_ok && other_k >= 0 && retired(other_k, lk, how)) begin
        candidate_ok = 0;
        retired_how = how;
      end
      if (candidate_ok) begin
        if (w > 0) used_old++;
        return 1;
      end
      k = rd_idx - 1;
      while (k >= 0 && choice[k] >= nver[k] - 1) k--;
      if (k < 0) break;
      choice[k]++;
      while (choice.size() > k + 1) void'(choice.pop_back());
    end
    return 0;
  endfunction

  // Every response must lie in the allowed set
  function bit check(lookup_t lk, rsp_t got, output string why);
    rsp_t first, other;
    checked++;
    why = "";
    if (got.status == STATUS_ERROR) begin
      if (got.fstage != 0 || got.flevel != 0 || got.ftable != 0 || got.ipa != 0 || got.gva != lk.va) begin
        why = $sformatf("error record fields wrong: %s", rsp_str(got));
        return 0;
      end
      if (!(got.cause == CAUSE_BUS_ERROR && allow_bus_error) &&
          !(got.cause == CAUSE_TIMEOUT && allow_timeout) &&
          !(got.cause == CAUSE_RETRY && allow_retry) &&
          !(got.cause == CAUSE_NO_EXCL && allow_no_excl)) begin
        why = $sformatf("unexpected error %s", rsp_str(got));
        return 0;
      end
    end else if (got.status != STATUS_OK && got.status != STATUS_FAULT) begin
      why = $sformatf("reserved status %0d", got.status);
      return 0;
    end
    if (search(lk, lk.ctx, got, 0, first)) return 1;

    // Global entries filled by a walk of another context of the same mode and
    // VMID, and any entry filled through another stage-2 root of the VMID
    retired_text = "";
    if (got.status == STATUS_OK)
      foreach (known_ctx[i])
      if (!same_ctx(known_ctx[i], lk.ctx) && known_ctx[i].mode == lk.ctx.mode &&
          known_ctx[i].vmid == lk.ctx.vmid) begin
        if (search(lk, known_ctx[i], got, !other_s2root(known_ctx[i], lk.ctx), other, i))
          return 1;
        if (retired_how != "" && retired_text == "")
          retired_text = $sformatf(" (the translation of %s, last accepted %0t, removed by %s before this lookup)",
                                   ctx_text(known_ctx[i]), known_last_ps[i], retired_how);
      end

    if (got.status == STATUS_ERROR)
      why = $sformatf("no read, stall or refused pair of this walk explains the error (current tables give %s)",
                      rsp_str(first));
    else why = $sformatf("expected %s%s", rsp_str(first), retired_text);
    void'(expect_now(lk.ctx, lk.va, lk.acc, lk.user));
    if (got.status != STATUS_ERROR && first.status == STATUS_OK && ad_missing)
      why = {why, " (A/D/AF not set in memory)"};
    why = {why, history(lk)};
    return 0;
  endfunction
endclass
