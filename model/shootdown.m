-- Shootdown epochs against walks and fills

const
  NUM_CORES: 2;
  NUM_PAGES: 2;
  NUM_WALKERS: 2;
  MAX_EDITS: 2;
  EPOCH_MOD: 8;

  -- Switches that run.sh sets per configuration
  WALKER_EPOCH_AT_FIRST: 0;
  HIT_EPOCH_CURRENT: 0;
  NO_OLD_FILL_GATE: 0;
  WIDE_STALE: 0;
  MAX_BARE_INVS: 0;
  CHECK_PROGRESS: 1;

type
  core_t: 0..NUM_CORES-1;
  page_t: 0..NUM_PAGES-1;
  stamp_t: 0..MAX_EDITS;
  epoch_t: 0..EPOCH_MOD-1;
  slot_t: 0..1;
  walker_t: 0..NUM_WALKERS-1;
  count_t: 0..2;
  bare_t: 0..MAX_BARE_INVS;

  inv_kind_t: enum { INV_VA, INV_ALL };

  desc_t: record
    kind: inv_kind_t;
    page: page_t;
    target: stamp_t;
    owner: core_t;
  end;

  fill_t: record
    valid: boolean;
    page: page_t;
    stamp: stamp_t;
    epoch: epoch_t;
  end;

  entry_t: record
    valid: boolean;
    stamp: stamp_t;
  end;

  lookup_state_t: enum { LK_IDLE, LK_REQ, LK_WAIT };
  inv_state_t: enum { INV_IDLE, INV_QUEUED, INV_BATCH };

  core_rec_t: record
    lookup: lookup_state_t;
    lookup_page: page_t;
    lookup_min: stamp_t;
    inv: inv_state_t;
    inv_desc: desc_t;
    l1: array [page_t] of entry_t;
  end;

  mshr_state_t: enum { MSHR_IDLE, MSHR_WALK_REQ, MSHR_WALKING };

  mshr_t: record
    state: mshr_state_t;
    waiting: array [core_t] of boolean;
  end;

  walk_step_t: enum { WALK_UPPER, WALK_LEAF, WALK_DONE };

  walk_t: record
    busy: boolean;
    page: page_t;
    step: walk_step_t;
    path: slot_t;
    used_pwc: boolean;
    stamp: stamp_t;
    stale: boolean;
  end;

  pwc_t: record
    valid: boolean;
    path: slot_t;
  end;

var
  -- Page tables and the software's view
  mem_stamp: array [page_t] of stamp_t;
  mem_path: slot_t;
  old_leaf: array [page_t] of stamp_t;
  edits: stamp_t;
  path_edits: slot_t;
  bare_invs: bare_t;
  required: array [page_t] of stamp_t;

  core: array [core_t] of core_rec_t;
  fill_to_l1: array [core_t] of fill_t;

  -- Slices, one page homed in each
  l2: array [page_t] of entry_t;
  mshr: array [page_t] of mshr_t;
  probe_pending: array [page_t] of boolean;
  walk_result: array [page_t] of fill_t;

  walker: array [walker_t] of walk_t;
  walker_epoch: epoch_t;
  pwc: pwc_t;

  -- Shootdown unit and the last batch as every agent sees it
  epoch: epoch_t;
  batch_active: boolean;
  batch: array [slot_t] of desc_t;
  batch_count: count_t;
  broadcast_count: count_t;
  last_single: boolean;
  last_desc: desc_t;

function older(e: epoch_t): boolean;
begin
  return e != epoch;
end;

function covers_page(d: desc_t; p: page_t): boolean;
begin
  if d.kind = INV_ALL then
    return true;
  end;
  return d.page = p;
end;

-- pst_epoch_accept with the caller's coverage of the last batch
function epoch_accept(fill_epoch: epoch_t; p: page_t): boolean;
var delta: epoch_t;
begin
  delta := (fill_epoch + EPOCH_MOD - epoch) % EPOCH_MOD;
  if delta = 0 | delta = 1 then
    return true;
  end;
  if delta = EPOCH_MOD - 1 then
    return last_single & !covers_page(last_desc, p);
  end;
  return false;
end;

function pwc_accept(fill_epoch: epoch_t): boolean;
var delta: epoch_t;
begin
  delta := (fill_epoch + EPOCH_MOD - epoch) % EPOCH_MOD;
  if delta = 0 | delta = 1 then
    return true;
  end;
  -- Both invalidation kinds cover the single walk-cache entry
  return false;
end;

function hit_epoch(p: page_t): epoch_t;
begin
  if HIT_EPOCH_CURRENT = 1 then
    return epoch;
  end;
  if probe_pending[p] | (batch_active & broadcast_count < batch_count) then
    return (epoch + EPOCH_MOD - 1) % EPOCH_MOD;
  end;
  return epoch;
end;

function any_old_fill(): boolean;
begin
  for p: page_t do
    if walk_result[p].valid & older(walk_result[p].epoch) then
      return true;
    end;
  end;
  for c: core_t do
    if fill_to_l1[c].valid & older(fill_to_l1[c].epoch) then
      return true;
    end;
  end;
  return false;
end;

function stales_walk(d: desc_t; w: walker_t): boolean;
begin
  if d.kind = INV_ALL | WIDE_STALE = 1 | d.page = walker[w].page then
    return true;
  end;
  if walker[w].step = WALK_UPPER then
    return false;
  end;
  return walker[w].used_pwc;
end;

procedure clear_fill(var f: fill_t);
begin
  undefine f;
  f.valid := false;
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure walker_take_epoch();
begin
  walker_epoch := epoch;
end;

-- Apply one broadcast descriptor at every agent
procedure apply_desc(d: desc_t);
begin
  for c: core_t do
    for p: page_t do
      if covers_page(d, p) then
        clear_entry(core[c].l1[p]);
      end;
    end;
  end;

  undefine pwc;
  pwc.valid := false;

  if d.kind = INV_VA then
    probe_pending[d.page] := true;
  else
    for p: page_t do
      clear_entry(l2[p]);
    end;
  end;

  for w: walker_t do
    if walker[w].busy then
      if stales_walk(d, w) then
        walker[w].stale := true;
      end;
    end;
  end;
end;

procedure finish_walk(w: walker_t);
begin
  undefine walker[w];
  walker[w].busy := false;
end;

ruleset c: core_t; p: page_t do

  rule "lookup hits L1"
    core[c].lookup = LK_IDLE & core[c].l1[p].valid
  ==>
  begin
    assert core[c].l1[p].stamp >= required[p] "L1 hit returns a translation older than a completed invalidation";
  end;

  rule "lookup misses L1"
    core[c].lookup = LK_IDLE & !core[c].l1[p].valid
  ==>
  begin
    core[c].lookup := LK_REQ;
    core[c].lookup_page := p;
    core[c].lookup_min := required[p];
  end;

  rule "software edits a leaf and invalidates it"
    core[c].inv = INV_IDLE & edits < MAX_EDITS
  ==>
  begin
    edits := edits + 1;
    mem_stamp[p] := edits;
    core[c].inv := INV_QUEUED;
    core[c].inv_desc.kind := INV_VA;
    core[c].inv_desc.page := p;
    core[c].inv_desc.target := edits;
    core[c].inv_desc.owner := c;
  end;

  rule "software invalidates a page without an edit"
    core[c].inv = INV_IDLE & bare_invs < MAX_BARE_INVS
  ==>
  begin
    bare_invs := bare_invs + 1;
    core[c].inv := INV_QUEUED;
    core[c].inv_desc.kind := INV_VA;
    core[c].inv_desc.page := p;
    core[c].inv_desc.target := mem_stamp[p];
    core[c].inv_desc.owner := c;
  end;

end;

ruleset c: core_t do

  rule "software edits the upper table and flushes all"
    core[c].inv = INV_IDLE & edits < MAX_EDITS & path_edits = 0
  ==>
  begin
    edits := edits + 1;
    path_edits := 1;
    for p: page_t do
      old_leaf[p] := mem_stamp[p];
      mem_stamp[p] := edits;
    end;
    mem_path := 1;
    core[c].inv := INV_QUEUED;
    core[c].inv_desc.kind := INV_ALL;
    core[c].inv_desc.page := 0;
    core[c].inv_desc.target := edits;
    core[c].inv_desc.owner := c;
  end;

  rule "slice takes a miss request"
    core[c].lookup = LK_REQ
  ==>
  var p: page_t;
  begin
    p := core[c].lookup_page;
    core[c].lookup := LK_WAIT;
    if l2[p].valid then
      assert !fill_to_l1[c].valid "fill slot of the core already full";
      fill_to_l1[c].valid := true;
      fill_to_l1[c].page := p;
      fill_to_l1[c].stamp := l2[p].stamp;
      fill_to_l1[c].epoch := hit_epoch(p);
    else
      if mshr[p].state = MSHR_IDLE then
        mshr[p].state := MSHR_WALK_REQ;
      end;
      mshr[p].waiting[c] := true;
    end;
  end;

  rule "L1 takes a fill"
    fill_to_l1[c].valid
  ==>
  var p: page_t;
  begin
    p := fill_to_l1[c].page;
    assert core[c].lookup = LK_WAIT & core[c].lookup_page = p "fill without a waiting lookup";
    if epoch_accept(fill_to_l1[c].epoch, p) then
      core[c].l1[p].valid := true;
      core[c].l1[p].stamp := fill_to_l1[c].stamp;
      assert fill_to_l1[c].stamp >= core[c].lookup_min "fill answers with a translation older than a completed invalidation";
      core[c].lookup := LK_IDLE;
      undefine core[c].lookup_page;
      undefine core[c].lookup_min;
    else
      core[c].lookup := LK_REQ;
    end;
    clear_fill(fill_to_l1[c]);
  end;

end;

ruleset p: page_t do

  rule "slice takes a walk result"
    walk_result[p].valid
  ==>
  begin
    assert mshr[p].state = MSHR_WALKING "walk result without a walking MSHR";
    if epoch_accept(walk_result[p].epoch, p) then
      l2[p].valid := true;
      l2[p].stamp := walk_result[p].stamp;
      for c: core_t do
        if mshr[p].waiting[c] then
          assert !fill_to_l1[c].valid "fill slot of the core already full";
          fill_to_l1[c].valid := true;
          fill_to_l1[c].page := p;
          fill_to_l1[c].stamp := walk_result[p].stamp;
          fill_to_l1[c].epoch := walk_result[p].epoch;
          mshr[p].waiting[c] := false;
        end;
      end;
      mshr[p].state := MSHR_IDLE;
    else
      mshr[p].state := MSHR_WALK_REQ;
    end;
    clear_fill(walk_result[p]);
  end;

  rule "slice probe clears a page"
    probe_pending[p]
  ==>
  begin
    clear_entry(l2[p]);
    probe_pending[p] := false;
  end;

end;

ruleset w: walker_t do

  ruleset p: page_t do

    rule "walker takes a walk request"
      mshr[p].state = MSHR_WALK_REQ & !walker[w].busy
    ==>
    begin
      mshr[p].state := MSHR_WALKING;
      walker[w].busy := true;
      walker[w].page := p;
      walker[w].step := WALK_UPPER;
      walker[w].stale := false;
    end;

  end;

  rule "walker reads the upper level"
    walker[w].busy & walker[w].step = WALK_UPPER
  ==>
  begin
    if pwc.valid then
      walker[w].path := pwc.path;
      walker[w].used_pwc := true;
    else
      walker[w].path := mem_path;
      walker[w].used_pwc := false;
    end;
    walker[w].step := WALK_LEAF;
  end;

  rule "walker reads the leaf"
    walker[w].busy & walker[w].step = WALK_LEAF
  ==>
  begin
    if walker[w].path = mem_path then
      walker[w].stamp := mem_stamp[walker[w].page];
    else
      walker[w].stamp := old_leaf[walker[w].page];
    end;
    walker[w].step := WALK_DONE;
  end;

  rule "walker completes"
    walker[w].busy & walker[w].step = WALK_DONE
  ==>
  var p: page_t;
  begin
    p := walker[w].page;
    if walker[w].stale then
      walker[w].stale := false;
      walker[w].step := WALK_UPPER;
      undefine walker[w].path;
      undefine walker[w].used_pwc;
      undefine walker[w].stamp;
    else
      assert !walk_result[p].valid "second result for one walk";
      walk_result[p].valid := true;
      walk_result[p].page := p;
      walk_result[p].stamp := walker[w].stamp;
      walk_result[p].epoch := walker_epoch;
      if !walker[w].used_pwc & pwc_accept(walker_epoch) then
        pwc.valid := true;
        pwc.path := walker[w].path;
      end;
      finish_walk(w);
    end;
  end;

end;

rule "shootdown starts a batch"
  !batch_active
  & exists c: core_t do core[c].inv = INV_QUEUED endexists
  & (NO_OLD_FILL_GATE = 1 | !any_old_fill())
==>
var n: count_t;
begin
  n := 0;
  for c: core_t do
    if core[c].inv = INV_QUEUED then
      batch[n] := core[c].inv_desc;
      core[c].inv := INV_BATCH;
      n := n + 1;
    end;
  end;
  batch_active := true;
  batch_count := n;
  epoch := (epoch + 1) % EPOCH_MOD;
  last_single := (n = 1);
  if n = 1 then
    last_desc := batch[0];
  else
    undefine last_desc;
  end;

  apply_desc(batch[0]);
  broadcast_count := 1;
  if n = 1 | WALKER_EPOCH_AT_FIRST = 1 then
    walker_take_epoch();
  end;
end;

rule "shootdown broadcasts the next descriptor"
  batch_active & broadcast_count < batch_count
==>
begin
  apply_desc(batch[broadcast_count]);
  broadcast_count := broadcast_count + 1;
  walker_take_epoch();
end;

rule "shootdown completes the batch"
  batch_active & broadcast_count = batch_count
  & forall p: page_t do !probe_pending[p] endforall
==>
var d: desc_t;
begin
  for i: slot_t do
    if i < batch_count then
      d := batch[i];
      for p: page_t do
        if covers_page(d, p) & required[p] < d.target then
          required[p] := d.target;
        end;
      end;
      core[d.owner].inv := INV_IDLE;
      undefine core[d.owner].inv_desc;
    end;
  end;
  batch_active := false;
  undefine batch;
  batch_count := 0;
  broadcast_count := 0;
end;

startstate
begin
  for p: page_t do
    mem_stamp[p] := 0;
    old_leaf[p] := 0;
    required[p] := 0;
    clear_entry(l2[p]);
    mshr[p].state := MSHR_IDLE;
    for c: core_t do
      mshr[p].waiting[c] := false;
    end;
    probe_pending[p] := false;
    clear_fill(walk_result[p]);
  end;
  mem_path := 0;
  edits := 0;
  path_edits := 0;
  bare_invs := 0;

  for c: core_t do
    core[c].lookup := LK_IDLE;
    core[c].inv := INV_IDLE;
    for p: page_t do
      clear_entry(core[c].l1[p]);
    end;
    clear_fill(fill_to_l1[c]);
  end;

  for w: walker_t do
    finish_walk(w);
  end;
  walker_epoch := 0;
  undefine pwc;
  pwc.valid := false;

  epoch := 0;
  batch_active := false;
  batch_count := 0;
  broadcast_count := 0;
  last_single := false;
end;

-- Completed invalidations leave no covered entry behind
invariant "L2 holds a translation older than a completed invalidation"
  forall p: page_t do
    (l2[p].valid & !probe_pending[p]) -> l2[p].stamp >= required[p]
  endforall;

-- Progress from every reachable state
liveness "core 0 lookup is answered" CHECK_PROGRESS = 0 | (core[0].lookup = LK_IDLE);
liveness "core 1 lookup is answered" CHECK_PROGRESS = 0 | (core[1].lookup = LK_IDLE);
liveness "core 0 invalidation completes" CHECK_PROGRESS = 0 | (core[0].inv = INV_IDLE);
liveness "core 1 invalidation completes" CHECK_PROGRESS = 0 | (core[1].inv = INV_IDLE);
liveness "walker 0 returns" CHECK_PROGRESS = 0 | (!walker[0].busy);
liveness "walker 1 returns" CHECK_PROGRESS = 0 | (NUM_WALKERS < 2 | !walker[NUM_WALKERS-1].busy);
