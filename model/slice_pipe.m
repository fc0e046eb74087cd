-- L2 slice pipeline, cycle by cycle

const
  NUM_SETS: 2;
  NUM_WAYS: 1;
  NUM_CTX: 2;
  NUM_FILTERS: 1;
  NUM_MSHRS: 1;
  CHECK_PROGRESS: 1;

  -- Contexts that lookups use, the others only appear in descriptors
  LOOKUP_CTX: NUM_CTX;

  -- Access types of a lookup: 1 for loads only, 2 for loads and stores. A
  -- store needs the write permission of the translation it uses.
  NUM_ACC: 1;

  -- Reserved S0 slot period, 0 lets any cycle be a reserved one
  RESERVE_PERIOD: 0;

  -- Sweep bound in cycles from filter install to retirement, 0 to skip
  SWEEP_BOUND: 0;

  -- Switches that run.sh sets per configuration
  VALID_READ_S1: 0;
  BULK_NO_SLOT: 0;
  SWEEP_COUNTS_IN_FLIGHT: 0;
  FILL_CHECK_AT_ARRIVAL: 0;
  RESERVED_SLOT_LOST: 0;

  -- Arbitration of the RTL: the reserved slot beats probes, which wait in a
  -- queue, fills wait in a broadcast cycle holding their S0 slot, and a lookup
  -- takes its hit epoch in S0
  ARB_RTL: 0;

  -- Park queue with oldest-first admission, checked without invalidations.
  -- A walk result arrives at most WALK_MAX cycles after its MSHR is
  -- allocated, and no parked miss may wait more than PARK_BOUND cycles.
  PARK_CHECK: 0;
  NUM_PARK: 2;
  WALK_MAX: 3;
  PARK_BOUND: 0;

  -- Flawed variant: a newer miss may take a freed MSHR while others are parked
  NO_RESERVE: 0;

  -- MSHRs, fill window and park queue of pst_l2slice, with invalidations.
  -- Needs ARB_RTL=1. WINDOW_AFTER_WRITE is the number of cycles the window
  -- stays open after the fill's S0 cycle, and FAULTS lets a walk end in a
  -- fault, after which its MSHR may walk again for other waiters.
  WINDOW: 0;
  WINDOW_AFTER_WRITE: 2;
  FAULTS: 0;

  -- Flawed variants of the window rules
  JOIN_OLD_EPOCH: 0;
  JOIN_IN_BROADCAST: 0;
  NO_WINDOW_PARK: 0;
  SECOND_WRITER: 0;

type
  set_t: 0..NUM_SETS-1;
  way_t: 0..NUM_WAYS-1;
  ctx_t: 0..NUM_CTX-1;
  acc_t: 0..NUM_ACC-1;
  filter_t: 0..NUM_FILTERS-1;
  mshr_t: 0..NUM_MSHRS-1;
  -- Epochs are kept as ages relative to the slice's current epoch
  age_epoch_t: 0..2;
  slot_t: 0..RESERVE_PERIOD;
  remain_t: 0..NUM_SETS;
  age_t: 0..SWEEP_BOUND+1;
  batch_left_t: 0..1;
  park_index_t: 0..NUM_PARK-1;
  park_count_t: 0..NUM_PARK;
  park_age_t: 0..PARK_BOUND+1;
  walk_age_t: 0..WALK_MAX;
  settle_t: 0..WINDOW_AFTER_WRITE;

  op_kind_t: enum { OP_LOOKUP, OP_FILL, OP_PROBE, OP_SWEEP };

  -- Ghost: cov is the age of the first descriptor that covered the data
  -- after it was accepted into the slice, undefined while none has
  entry_t: record
    ctx: ctx_t;
    store: boolean;
    cov: age_epoch_t;
  end;

  op_t: record
    valid: boolean;
    kind: op_kind_t;
    set: set_t;
    ctx: ctx_t;
    acc: acc_t;
    mshr: mshr_t;
    store: boolean;
    mask: array [filter_t] of boolean;
    rd_valid: array [way_t] of boolean;
    rd: array [way_t] of entry_t;
    cov: age_epoch_t;
    hit: boolean;
    ep: age_epoch_t;
    replay: boolean;
  end;

  filter_rec_t: record
    active: boolean;
    ctx: ctx_t;
    remain: remain_t;
    age: age_t;
  end;

  -- open: takes merges until its walk result is accepted, done: holds an
  -- accepted result. The rest is the window's: the held record, a fill
  -- still to be written, the cycles left after the write and the no-fill mark.
  mshr_rec_t: record
    valid: boolean;
    set: set_t;
    ctx: ctx_t;
    open: boolean;
    done: boolean;
    age: walk_age_t;
    ok: boolean;
    lag: age_epoch_t;
    store: boolean;
    cov: age_epoch_t;
    fill: boolean;
    settle: settle_t;
    nofill: boolean;
  end;

  park_rec_t: record
    valid: boolean;
    set: set_t;
    ctx: ctx_t;
    acc: acc_t;
    age: park_age_t;
  end;

  lookup_in_t: record
    valid: boolean;
    set: set_t;
    ctx: ctx_t;
    acc: acc_t;
  end;

  fill_in_t: record
    valid: boolean;
    mshr: mshr_t;
    lag: age_epoch_t;
    checked: boolean;
    cov: age_epoch_t;
    ok: boolean;
    store: boolean;
  end;

  -- Descriptor input: 0 none, 1..NUM_SETS*NUM_CTX by-VA, then one bulk per context
  inv_in_t: 0..NUM_SETS*NUM_CTX+NUM_CTX;

var
  -- Array: valid flops beside an SRAM word per way
  vld: array [set_t] of array [way_t] of boolean;
  sram: array [set_t] of array [way_t] of entry_t;

  s1: op_t;
  s2: op_t;
  s3: op_t;

  lookup_q: lookup_in_t;
  fill_q: fill_in_t;
  mshr: array [mshr_t] of mshr_rec_t;
  filters: array [filter_t] of filter_rec_t;
  sweep_ptr: set_t;
  slot: slot_t;
  owed: boolean;
  probe_q: array [0..1] of inv_in_t;
  probe_count: 0..2;

  -- Park queue in arrival order from index 0, the head replaying when busy
  park: array [park_index_t] of park_rec_t;
  park_busy: boolean;

  -- Window mode: the fill prepared for the next S0 slot, and an MSHR that
  -- takes the park queue's head, found one cycle ahead
  fill_ready: boolean;
  fill_sel: mshr_t;
  head_ready: boolean;

  -- Epochs and the last batch
  hit_lag: 0..1;
  batch_left: batch_left_t;
  last_single: boolean;
  last_kind_bulk: boolean;
  last_set: set_t;
  last_ctx: ctx_t;
  batch_started: boolean;

function older(age: age_epoch_t): age_epoch_t;
begin
  if age = 2 then
    return 2;
  end;
  return age + 1;
end;

function is_bulk(code: inv_in_t): boolean;
begin
  return code > NUM_SETS * NUM_CTX;
end;

function desc_set(code: inv_in_t): set_t;
begin
  return (code - 1) % NUM_SETS;
end;

function desc_ctx(code: inv_in_t): ctx_t;
begin
  if is_bulk(code) then
    return code - NUM_SETS * NUM_CTX - 1;
  end;
  return (code - 1) / NUM_SETS;
end;

function desc_covers(code: inv_in_t; set: set_t; ctx: ctx_t): boolean;
begin
  if code = 0 then
    return false;
  end;
  if is_bulk(code) then
    return desc_ctx(code) = ctx;
  end;
  return desc_set(code) = set & desc_ctx(code) = ctx;
end;

function last_covers(set: set_t; ctx: ctx_t): boolean;
begin
  if last_kind_bulk then
    return last_ctx = ctx;
  end;
  return last_set = set & last_ctx = ctx;
end;

-- pst_epoch_accept for a translation of the given key
function fill_accept(lag: age_epoch_t; set: set_t; ctx: ctx_t): boolean;
begin
  if lag = 0 then
    return true;
  end;
  if lag = 1 then
    return last_single & !last_covers(set, ctx);
  end;
  return false;
end;

function filtered(set: set_t; ctx: ctx_t): boolean;
begin
  for f: filter_t do
    if filters[f].active & filters[f].ctx = ctx then
      return true;
    end;
  end;
  return false;
end;

function any_filter(): boolean;
begin
  return exists f: filter_t do filters[f].active endexists;
end;

function free_mshrs(): 0..NUM_MSHRS;
var n: 0..NUM_MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if !mshr[m].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function lookups_in_flight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if s1.valid then if s1.kind = OP_LOOKUP then n := n + 1; end; end;
  if s2.valid then if s2.kind = OP_LOOKUP then n := n + 1; end; end;
  if s3.valid then if s3.kind = OP_LOOKUP then n := n + 1; end; end;
  return n;
end;

function park_count(): park_count_t;
var n: park_count_t;
begin
  n := 0;
  for i: park_index_t do
    if park[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function new_in_flight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if s1.valid then if s1.kind = OP_LOOKUP & !s1.replay then n := n + 1; end; end;
  if s2.valid then if s2.kind = OP_LOOKUP & !s2.replay then n := n + 1; end; end;
  if s3.valid then if s3.kind = OP_LOOKUP & !s3.replay then n := n + 1; end; end;
  return n;
end;

-- A walk at its limit must deliver its result before the next clock edge
function walk_overdue(): boolean;
begin
  if PARK_CHECK = 0 | fill_q.valid then
    return false;
  end;
  for m: mshr_t do
    if mshr[m].valid then
      if !mshr[m].done then
        if mshr[m].age = WALK_MAX then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- Window from an accepted translation until WINDOW_AFTER_WRITE cycles after
-- the fill's S0 cycle, closed at once when the write is dropped
function in_window(m: mshr_t): boolean;
begin
  return mshr[m].valid & (mshr[m].fill | mshr[m].settle != 0);
end;

-- The held translation passes the permission check of the access
function window_allows(m: mshr_t; acc: acc_t): boolean;
begin
  if !in_window(m) then
    return false;
  end;
  return acc = 0 | mshr[m].store;
end;

-- A miss joins only a translation of the current epoch, and not in a
-- broadcast cycle
function join_ok(m: mshr_t; inv_in: inv_in_t): boolean;
begin
  return (mshr[m].lag = 0 | JOIN_OLD_EPOCH = 1) & (inv_in = 0 | JOIN_IN_BROADCAST = 1);
end;

-- An MSHR that may still write the array: walking, holding a fault, or in
-- its window, unless it is no-fill
function writer(m: mshr_t): boolean;
begin
  if !mshr[m].valid | mshr[m].nofill then
    return false;
  end;
  return !(mshr[m].done & mshr[m].ok & !in_window(m));
end;

function same_key(m: mshr_t; set: set_t; ctx: ctx_t): boolean;
begin
  return mshr[m].valid & mshr[m].set = set & mshr[m].ctx = ctx;
end;

-- The head's key has an MSHR that takes it now
function head_merges(inv_in: inv_in_t): boolean;
begin
  if !park[0].valid then
    return false;
  end;
  for m: mshr_t do
    if same_key(m, park[0].set, park[0].ctx) then
      if mshr[m].open then
        return true;
      end;
      if WINDOW = 1 then
        if window_allows(m, park[0].acc) then
          if join_ok(m, inv_in) then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- Append a miss to the park queue. The window configurations leave its age
-- undefined because only the park check counts it.
procedure park_push(set: set_t; ctx: ctx_t; acc: acc_t; clear_age: boolean);
var tail: park_count_t;
begin
  tail := park_count();
  assert tail < NUM_PARK "park queue overflow";
  park[tail].valid := true;
  park[tail].set := set;
  park[tail].ctx := ctx;
  park[tail].acc := acc;
  if clear_age then
    park[tail].age := 0;
  end;
end;

procedure park_pop();
begin
  for i: park_index_t do
    if i < NUM_PARK - 1 then
      park[i] := park[i + 1];
    end;
  end;
  undefine park[NUM_PARK - 1];
  park[NUM_PARK - 1].valid := false;
end;

-- A walk result or a held translation older than the current epoch
function fill_old(): boolean;
begin
  if fill_q.valid & fill_q.lag != 0 then
    return true;
  end;
  if WINDOW = 1 then
    for m: mshr_t do
      if mshr[m].valid & mshr[m].done then
        if mshr[m].ok then
          if mshr[m].lag != 0 then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

procedure copy_epoch(var dst: age_epoch_t; src: age_epoch_t);
begin
  if isundefined(src) then
    undefine dst;
  else
    dst := src;
  end;
end;

-- The data of an invalid entry is never used, so drop it from the state
procedure clear_valid(s: set_t; w: way_t);
begin
  vld[s][w] := false;
  undefine sram[s][w];
end;

procedure clear_op(var op: op_t);
begin
  undefine op;
  op.valid := false;
end;

procedure free_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].valid := false;
  mshr[m].settle := 0;
end;

procedure mark_cov(var cov: age_epoch_t);
begin
  if isundefined(cov) then
    cov := 0;
  end;
end;

procedure age_cov(var cov: age_epoch_t);
begin
  if !isundefined(cov) then
    cov := older(cov);
  end;
end;

procedure age_op(var op: op_t);
begin
  if op.valid then
    age_cov(op.cov);
    for w: way_t do
      age_cov(op.rd[w].cov);
    end;
    age_cov(op.ep);
  end;
end;

procedure mark_op(var op: op_t; code: inv_in_t);
begin
  if op.valid then
    if op.kind = OP_FILL then
      if desc_covers(code, op.set, op.ctx) then
        mark_cov(op.cov);
      end;
    elsif op.kind = OP_LOOKUP then
      for w: way_t do
        if !isundefined(op.rd[w].ctx) then
          if desc_covers(code, op.set, op.rd[w].ctx) then
            mark_cov(op.rd[w].cov);
          end;
        end;
      end;
    end;
  end;
end;

-- A way of the set that holds an entry of the context, for the lookup in S2
function s2_match(w: way_t): boolean;
begin
  if isundefined(s2.rd[w].ctx) then
    return false;
  end;
  if s2.rd[w].ctx != s2.ctx then
    return false;
  end;
  if VALID_READ_S1 = 1 then
    return s2.rd_valid[w];
  end;
  return vld[s2.set][w];
end;

-- One clock edge with the inputs of this cycle
ruleset inv_in: inv_in_t; two: boolean; any_slot: boolean; victim: way_t do
  rule "clock"
    (inv_in = 0 | batch_left = 1 | (!batch_started & hit_lag = 0 & !fill_old()))
    & (batch_left = 0 | inv_in != 0)
    & (inv_in != 0 | !two)
    & (batch_left = 0 | !two)
    & (RESERVE_PERIOD = 0 | !any_slot)
    & (!any_slot | any_filter())
    & (victim = 0 | LOOKUP_CTX > 1)
    & (PARK_CHECK = 0 | (inv_in = 0 & !two & !any_slot))
    & !walk_overdue()
  ==>
  var n1: op_t;
      n2: op_t;
      n3: op_t;
      grant_probe: boolean;
      grant_fill: boolean;
      grant_lookup: boolean;
      grant_sweep: boolean;
      grant_replay: boolean;
      replay_ok: boolean;
      lookup_ok: boolean;
      served: boolean;
      reserved: boolean;
      probe_code: inv_in_t;
      installed: boolean;
      free: boolean;
      m: mshr_t;
      done: boolean;
      hit_way: way_t;
      found: boolean;
      way: way_t;
      joined: boolean;
      join_mshr: mshr_t;
      waits: boolean;
      answers: boolean;
      key_writer: boolean;
      next_head: boolean;
      pick: mshr_t;
      picked: boolean;
  begin
    clear_op(n1);
    clear_op(n2);
    clear_op(n3);
    installed := false;
    joined := false;
    next_head := false;
    if WINDOW = 1 then
      next_head := head_merges(inv_in);
    end;

    -- S3 response or MSHR, with the park queue
    if WINDOW = 1 & s3.valid then
      if s3.kind = OP_LOOKUP then
        served := s3.hit;
        if !s3.hit then
          waits := false;
          answers := false;
          key_writer := false;
          for i: mshr_t do
            if same_key(i, s3.set, s3.ctx) then
              if writer(i) then
                key_writer := true;
              end;
              if mshr[i].open & !served then
                served := true;
              elsif window_allows(i, s3.acc) then
                answers := true;
                if join_ok(i, inv_in) then
                  if !served then
                    served := true;
                    joined := true;
                    join_mshr := i;
                  end;
                else
                  waits := true;
                end;
              end;
            end;
          end;
          -- MSHRs are kept for the parked misses by count
          if !served & (!waits | NO_WINDOW_PARK = 1)
             & (s3.replay | free_mshrs() > park_count()) then
            for i: mshr_t do
              if !served & !mshr[i].valid then
                assert !answers "miss walks although a held translation answers it";
                mshr[i].valid := true;
                mshr[i].set := s3.set;
                mshr[i].ctx := s3.ctx;
                mshr[i].open := true;
                mshr[i].done := false;
                mshr[i].fill := false;
                mshr[i].settle := 0;
                mshr[i].nofill := key_writer & SECOND_WRITER = 0;
                served := true;
              end;
            end;
          end;
          if !served & !s3.replay then
            park_push(s3.set, s3.ctx, s3.acc, false);
          end;
        end;
        if s3.replay then
          park_busy := false;
          if served then
            park_pop();
          end;
        end;
      end;
    elsif PARK_CHECK = 1 & s3.valid then
      if s3.kind = OP_LOOKUP then
        served := true;
        if !s3.hit then
          served := false;
          for i: mshr_t do
            if !served & mshr[i].valid & mshr[i].open & mshr[i].set = s3.set
               & mshr[i].ctx = s3.ctx then
              served := true;
            end;
          end;
          -- MSHRs are kept for the parked misses by count
          if !served & (s3.replay | free_mshrs() > park_count() | NO_RESERVE = 1) then
            for i: mshr_t do
              if !served & !mshr[i].valid then
                mshr[i].valid := true;
                mshr[i].set := s3.set;
                mshr[i].ctx := s3.ctx;
                mshr[i].open := true;
                mshr[i].done := false;
                mshr[i].age := 0;
                served := true;
              end;
            end;
          end;
          if !served & !s3.replay then
            park_push(s3.set, s3.ctx, s3.acc, true);
          end;
        end;
        if s3.replay then
          park_busy := false;
          if served then
            park_pop();
          end;
        end;
      end;
    elsif s3.valid then
      if s3.kind = OP_LOOKUP then
        if !s3.hit then
          done := false;
          -- Merge only into an MSHR that is not retiring in this cycle
          for i: mshr_t do
            if !done & mshr[i].valid & mshr[i].set = s3.set & mshr[i].ctx = s3.ctx
               & !(s1.valid & s1.kind = OP_FILL & s1.mshr = i) then
              done := true;
            end;
          end;
          for i: mshr_t do
            if !done & !mshr[i].valid then
              mshr[i].valid := true;
              mshr[i].set := s3.set;
              mshr[i].ctx := s3.ctx;
              done := true;
            end;
          end;
          assert done "miss finds no MSHR";
        end;
      end;
    end;

    -- S2 compare, filter check, clears
    if s2.valid then
      n3 := s2;
      if s2.kind = OP_LOOKUP then
        found := false;
        for w: way_t do
          if s2_match(w) then
            if filtered(s2.set, s2.ctx) then
              -- Clear a hidden hit so that the walk does not write a second copy
              if WINDOW = 1 then
                clear_valid(s2.set, w);
              end;
            elsif !found then
              found := true;
              hit_way := w;
            end;
          end;
        end;
        n3.hit := found;
        if found then
          if s2.acc = 1 & !s2.rd[hit_way].store then
            -- Clear a failed permission check so that the walk replaces the entry
            n3.hit := false;
            clear_valid(s2.set, hit_way);
          elsif ARB_RTL = 0 then
            assert isundefined(s2.rd[hit_way].cov) | s2.rd[hit_way].cov < hit_lag
              "hit returned with an epoch whose descriptor covered it";
          else
            assert isundefined(s2.rd[hit_way].cov) | s2.rd[hit_way].cov < s2.ep
              "hit returned with an epoch whose descriptor covered it";
          end;
        end;
        undefine n3.rd;
        undefine n3.rd_valid;
      elsif s2.kind = OP_PROBE then
        for w: way_t do
          if !isundefined(s2.rd[w].ctx) then
            if s2.rd[w].ctx = s2.ctx then
              clear_valid(s2.set, w);
            end;
          end;
        end;
        clear_op(n3);
      elsif s2.kind = OP_SWEEP then
        for w: way_t do
          if !isundefined(s2.rd[w].ctx) then
            if filtered(s2.set, s2.rd[w].ctx) then
              clear_valid(s2.set, w);
            end;
          end;
        end;
        for f: filter_t do
          if s2.mask[f] & filters[f].active then
            filters[f].remain := filters[f].remain - 1;
            if filters[f].remain = 0 then
              undefine filters[f];
              filters[f].active := false;
            end;
          end;
        end;
        clear_op(n3);
      else
        clear_op(n3);
      end;
    end;

    -- S1 SRAM read or fill write, an invalid way first
    if s1.valid then
      n2 := s1;
      if s1.kind = OP_FILL then
        found := false;
        for w: way_t do
          if !found & !vld[s1.set][w] then
            found := true;
            way := w;
          end;
        end;
        if !found then
          way := victim;
        end;
        sram[s1.set][way].ctx := s1.ctx;
        sram[s1.set][way].store := s1.store;
        copy_epoch(sram[s1.set][way].cov, s1.cov);
        vld[s1.set][way] := true;
        if WINDOW = 0 then
          free_mshr(s1.mshr);
        end;
        clear_op(n2);
      else
        for w: way_t do
          n2.rd[w] := sram[s1.set][w];
          if VALID_READ_S1 = 1 then
            n2.rd_valid[w] := vld[s1.set][w];
          end;
        end;
      end;
    end;

    -- Window mode: the fill for the next S0 slot, from the MSHRs before this edge
    picked := false;
    if WINDOW = 1 then
      for i: mshr_t do
        if !picked & mshr[i].valid & mshr[i].fill then
          picked := true;
          pick := i;
        end;
      end;
    end;

    -- S0 arbitration: invalidation, fill, lookup, sweep
    -- A reserved slot taken by a probe is owed to the sweep until granted
    if RESERVE_PERIOD = 0 then
      reserved := any_slot & any_filter();
    else
      reserved := (slot = RESERVE_PERIOD - 1 | owed) & any_filter();
    end;
    grant_fill := false;
    grant_lookup := false;
    grant_sweep := false;
    probe_code := 0;
    grant_replay := false;
    if PARK_CHECK = 1 | WINDOW = 1 then
      replay_ok := park_count() > 0 & !park_busy;
      if WINDOW = 1 then
        replay_ok := replay_ok & (free_mshrs() > 0 | head_ready);
      else
        replay_ok := replay_ok & (free_mshrs() > 0 | head_merges(0));
      end;
      lookup_ok := NUM_PARK - park_count() > new_in_flight();
    else
      replay_ok := false;
      lookup_ok := free_mshrs() > lookups_in_flight();
    end;
    if ARB_RTL = 1 then
      grant_probe := false;
      if reserved then
        grant_sweep := true;
      elsif probe_count > 0 then
        grant_probe := true;
        probe_code := probe_q[0];
        probe_q[0] := probe_q[1];
        probe_q[1] := 0;
        probe_count := probe_count - 1;
      elsif (WINDOW = 0 & fill_q.valid) | (WINDOW = 1 & fill_ready) then
        -- The fill keeps the slot in a broadcast cycle and writes nothing
        grant_fill := inv_in = 0;
      elsif replay_ok then
        grant_replay := true;
      elsif lookup_q.valid & lookup_ok then
        grant_lookup := true;
      elsif any_filter() then
        grant_sweep := true;
      end;
    else
      grant_probe := inv_in != 0 & !is_bulk(inv_in);
      probe_code := inv_in;
    end;
    if ARB_RTL = 0 & !grant_probe & (inv_in = 0 | BULK_NO_SLOT = 1) then
      if reserved then
        grant_sweep := true;
      elsif fill_q.valid then
        grant_fill := true;
      elsif replay_ok then
        grant_replay := true;
      elsif lookup_q.valid & lookup_ok then
        grant_lookup := true;
      elsif any_filter() then
        grant_sweep := true;
      end;
    end;

    if reserved & !grant_sweep & RESERVED_SLOT_LOST = 0 & ARB_RTL = 0 then
      owed := true;
    end;
    if !any_filter() then
      owed := false;
    end;

    if grant_probe then
      n1.valid := true;
      n1.kind := OP_PROBE;
      n1.set := desc_set(probe_code);
      n1.ctx := desc_ctx(probe_code);
    elsif grant_fill & WINDOW = 1 then
      m := fill_sel;
      n1.valid := true;
      n1.kind := OP_FILL;
      n1.set := mshr[m].set;
      n1.ctx := mshr[m].ctx;
      n1.mshr := m;
      n1.store := mshr[m].store;
      copy_epoch(n1.cov, mshr[m].cov);
      mshr[m].fill := false;
    elsif grant_fill then
      m := fill_q.mshr;
      if fill_q.checked | fill_accept(fill_q.lag, mshr[m].set, mshr[m].ctx) then
        n1.valid := true;
        n1.kind := OP_FILL;
        n1.set := mshr[m].set;
        n1.ctx := mshr[m].ctx;
        n1.mshr := m;
        n1.store := fill_q.store;
        copy_epoch(n1.cov, fill_q.cov);
      end;
      undefine fill_q;
      fill_q.valid := false;
    elsif grant_replay then
      n1.valid := true;
      n1.kind := OP_LOOKUP;
      n1.set := park[0].set;
      n1.ctx := park[0].ctx;
      n1.acc := park[0].acc;
      n1.replay := true;
      if ARB_RTL = 1 then
        n1.ep := hit_lag;
      end;
      park_busy := true;
    elsif grant_lookup then
      n1.valid := true;
      n1.kind := OP_LOOKUP;
      n1.set := lookup_q.set;
      n1.ctx := lookup_q.ctx;
      n1.acc := lookup_q.acc;
      n1.replay := false;
      if ARB_RTL = 1 then
        n1.ep := hit_lag;
      end;
      undefine lookup_q;
      lookup_q.valid := false;
    elsif grant_sweep then
      owed := false;
      n1.valid := true;
      n1.kind := OP_SWEEP;
      n1.set := sweep_ptr;
      for f: filter_t do
        n1.mask[f] := filters[f].active;
      end;
      sweep_ptr := (sweep_ptr + 1) % NUM_SETS;
    end;

    if WINDOW = 1 then
      -- Count down the window after the write
      for i: mshr_t do
        if mshr[i].settle != 0 then
          mshr[i].settle := mshr[i].settle - 1;
        end;
      end;
      if grant_fill then
        mshr[fill_sel].settle := WINDOW_AFTER_WRITE;
      end;

      -- Check the picked fill again, dropping it and closing its window on failure
      fill_ready := false;
      undefine fill_sel;
      if picked then
        if !fill_accept(mshr[pick].lag, mshr[pick].set, mshr[pick].ctx) then
          mshr[pick].fill := false;
        elsif !grant_fill & inv_in = 0 then
          fill_ready := true;
          fill_sel := pick;
        end;
      end;

      -- Take the walk result under the epoch rule. A translation that fails
      -- it leaves the MSHR open while it walks again.
      if fill_q.valid then
        m := fill_q.mshr;
        if !fill_q.ok | fill_accept(fill_q.lag, mshr[m].set, mshr[m].ctx) then
          mshr[m].done := true;
          mshr[m].open := false;
          mshr[m].ok := fill_q.ok;
          if fill_q.ok then
            mshr[m].lag := fill_q.lag;
            mshr[m].store := fill_q.store;
            undefine mshr[m].cov;
            mshr[m].fill := !mshr[m].nofill;
          end;
        end;
        undefine fill_q;
        fill_q.valid := false;
      end;
    end;

    -- Descriptor received: epoch, filter or whole clear, ghost marks
    if inv_in != 0 then
      if batch_left = 0 then
        hit_lag := 1;
        batch_started := true;
        if fill_q.valid then
          fill_q.lag := older(fill_q.lag);
          age_cov(fill_q.cov);
        end;
        for s: set_t do
          for w: way_t do
            age_cov(sram[s][w].cov);
          end;
        end;
        for i: mshr_t do
          if WINDOW = 1 & mshr[i].valid & mshr[i].done then
            if mshr[i].ok then
              mshr[i].lag := older(mshr[i].lag);
              age_cov(mshr[i].cov);
            end;
          end;
        end;
        age_op(n1);
        age_op(n2);
        age_op(n3);
        last_single := !two;
        undefine last_set;
        undefine last_ctx;
        last_kind_bulk := false;
        if two then
          batch_left := 1;
        else
          last_kind_bulk := is_bulk(inv_in);
          last_ctx := desc_ctx(inv_in);
          if !is_bulk(inv_in) then
            last_set := desc_set(inv_in);
          end;
        end;
      else
        batch_left := 0;
      end;

      for s: set_t do
        for w: way_t do
          if !isundefined(sram[s][w].ctx) then
            if desc_covers(inv_in, s, sram[s][w].ctx) then
              mark_cov(sram[s][w].cov);
            end;
          end;
        end;
      end;
      for i: mshr_t do
        if WINDOW = 1 & mshr[i].valid & mshr[i].done then
          if mshr[i].ok then
            if desc_covers(inv_in, mshr[i].set, mshr[i].ctx) then
              mark_cov(mshr[i].cov);
            end;
          end;
        end;
      end;
      mark_op(n1, inv_in);
      mark_op(n2, inv_in);
      mark_op(n3, inv_in);
      if fill_q.valid & fill_q.checked then
        if desc_covers(inv_in, mshr[fill_q.mshr].set, mshr[fill_q.mshr].ctx) then
          mark_cov(fill_q.cov);
        end;
      end;

      if ARB_RTL = 1 & !is_bulk(inv_in) then
        probe_q[probe_count] := inv_in;
        probe_count := probe_count + 1;
      end;

      if is_bulk(inv_in) then
        free := false;
        for f: filter_t do
          if !free & !filters[f].active then
            free := true;
            installed := true;
            filters[f].active := true;
            filters[f].ctx := desc_ctx(inv_in);
            filters[f].remain := NUM_SETS;
            if SWEEP_BOUND > 0 then
              filters[f].age := 0;
            end;
          end;
        end;
        if !free then
          for s: set_t do
            for w: way_t do
              clear_valid(s, w);
            end;
          end;
          for f: filter_t do
            undefine filters[f];
            filters[f].active := false;
          end;
        end;
      end;
    end;

    -- The L1 takes a joined translation under its own epoch rule, with this
    -- cycle's descriptor in effect, and would send the miss again on a drop
    if joined then
      assert fill_accept(mshr[join_mshr].lag, mshr[join_mshr].set, mshr[join_mshr].ctx)
        "joined miss gets a translation that its L1 drops";
    end;

    -- In-flight sweeps started before a filter existed do not count for it
    if SWEEP_COUNTS_IN_FLIGHT = 1 then
      for f: filter_t do
        if n1.valid then
          if n1.kind = OP_SWEEP & filters[f].active then
            n1.mask[f] := true;
          end;
        end;
        if n2.valid then
          if n2.kind = OP_SWEEP & filters[f].active then
            n2.mask[f] := true;
          end;
        end;
      end;
    end;

    -- Walk and park ages for the park bound
    if PARK_CHECK = 1 then
      for i: mshr_t do
        if mshr[i].valid & !mshr[i].done & mshr[i].age < WALK_MAX then
          mshr[i].age := mshr[i].age + 1;
        end;
      end;
      for i: park_index_t do
        if park[i].valid then
          if PARK_BOUND > 0 then
            assert park[i].age < PARK_BOUND "parked miss waits past its bound";
          end;
          if park[i].age <= PARK_BOUND then
            park[i].age := park[i].age + 1;
          end;
        end;
      end;
    end;

    -- Filter ages for the sweep bound
    if SWEEP_BOUND > 0 then
      for f: filter_t do
        if filters[f].active then
          assert filters[f].age < SWEEP_BOUND "sweep runs past its bound";
          filters[f].age := filters[f].age + 1;
        end;
      end;
    end;

    -- Hit epoch once every descriptor of the batch is in effect
    if batch_started & batch_left = 0 then
      done := true;
      if n1.valid then if n1.kind = OP_PROBE then done := false; end; end;
      if n2.valid then if n2.kind = OP_PROBE then done := false; end; end;
      if probe_count > 0 then
        done := false;
      end;
      if done then
        hit_lag := 0;
        batch_started := false;
      end;
    end;

    -- The RTL restarts the slot count at every install, so the next slot is reserved
    if RESERVE_PERIOD > 0 then
      if ARB_RTL = 1 & (installed | !any_filter()) then
        slot := RESERVE_PERIOD - 1;
      else
        slot := (slot + 1) % RESERVE_PERIOD;
      end;
    end;
    if WINDOW = 1 then
      head_ready := next_head;
    end;
    s1 := n1;
    s2 := n2;
    s3 := n3;
  end;
end;

-- Inputs between clock edges, sampled by S0 at the next edge. A walk
-- result carries the new epoch only after the last descriptor of a batch.
ruleset set: set_t; ctx: ctx_t; acc: acc_t do
  rule "lookup arrives"
    !lookup_q.valid & ctx < LOOKUP_CTX
  ==>
  begin
    lookup_q.valid := true;
    lookup_q.set := set;
    lookup_q.ctx := ctx;
    lookup_q.acc := acc;
  end;
end;

ruleset m: mshr_t; lag: 0..1 do
  rule "walk result arrives"
    WINDOW = 0
    & !fill_q.valid & mshr[m].valid & !(s1.valid & s1.kind = OP_FILL & s1.mshr = m)
    & (lag = 1 | batch_left = 0)
    & (PARK_CHECK = 0 | (!mshr[m].done & lag = 0))
  ==>
  begin
    if PARK_CHECK = 1 then
      mshr[m].done := true;
      mshr[m].open := false;
      undefine mshr[m].age;
    end;
    fill_q.valid := true;
    fill_q.mshr := m;
    fill_q.lag := lag;
    fill_q.store := true;
    if FILL_CHECK_AT_ARRIVAL = 1 then
      fill_q.checked := fill_accept(lag, mshr[m].set, mshr[m].ctx);
      if !fill_q.checked then
        undefine fill_q;
        fill_q.valid := false;
      end;
    else
      fill_q.checked := false;
    end;
  end;
end;

-- Window mode: a translation with or without write permission, or a fault,
-- which is not epoch checked
ruleset m: mshr_t; lag: 0..1; ok: boolean; store: boolean do
  rule "walk result arrives at its MSHR"
    WINDOW = 1
    & !fill_q.valid & mshr[m].valid & !mshr[m].done
    & (ok | FAULTS = 1)
    & (ok | (lag = 0 & !store))
    & (!store | NUM_ACC = 2)
    & (lag = 1 | batch_left = 0 | !ok)
  ==>
  begin
    fill_q.valid := true;
    fill_q.mshr := m;
    fill_q.lag := lag;
    fill_q.ok := ok;
    fill_q.store := store | NUM_ACC = 1;
    fill_q.checked := false;
  end;
end;

-- Window mode: forwarding abstracted to an MSHR that is done at any time
-- after its window, or walks again after a fault
ruleset m: mshr_t do
  rule "MSHR answers its last waiter"
    WINDOW = 1
    & mshr[m].valid & mshr[m].done & !mshr[m].fill & mshr[m].settle = 0
  ==>
  begin
    free_mshr(m);
  end;

  rule "MSHR walks again after a fault"
    WINDOW = 1
    & mshr[m].valid & mshr[m].done & !mshr[m].ok
  ==>
  begin
    mshr[m].done := false;
    undefine mshr[m].ok;
  end;
end;

startstate
begin
  for s: set_t do
    for w: way_t do
      vld[s][w] := false;
      undefine sram[s][w];
    end;
  end;
  clear_op(s1);
  clear_op(s2);
  clear_op(s3);
  undefine lookup_q;
  lookup_q.valid := false;
  undefine fill_q;
  fill_q.valid := false;
  for m: mshr_t do
    free_mshr(m);
  end;
  for f: filter_t do
    undefine filters[f];
    filters[f].active := false;
  end;
  sweep_ptr := 0;
  slot := 0;
  owed := false;
  probe_q[0] := 0;
  probe_q[1] := 0;
  probe_count := 0;
  for i: park_index_t do
    undefine park[i];
    park[i].valid := false;
  end;
  park_busy := false;
  fill_ready := false;
  undefine fill_sel;
  head_ready := false;
  hit_lag := 0;
  batch_left := 0;
  batch_started := false;
  last_single := false;
  last_kind_bulk := false;
  undefine last_set;
  undefine last_ctx;
end;

-- A page is never held in two ways of its set
invariant "two valid ways hold one page"
  forall s: set_t do
    forall w: way_t do
      forall v: way_t do
        w >= v | !vld[s][w] | !vld[s][v] | sram[s][w].ctx != sram[s][v].ctx
      endforall
    endforall
  endforall;

-- Progress from every reachable state
liveness "filters retire" CHECK_PROGRESS = 0 | (!any_filter());
liveness "batch takes effect" CHECK_PROGRESS = 0 | (hit_lag = 0);
liveness "MSHR 0 is freed" CHECK_PROGRESS = 0 | (!mshr[0].valid);
liveness "last MSHR is freed" CHECK_PROGRESS = 0 | NUM_MSHRS = 1 | (!mshr[NUM_MSHRS-1].valid);
liveness "park queue drains" CHECK_PROGRESS = 0 | (PARK_CHECK = 0 & WINDOW = 0) | (!park[0].valid);
