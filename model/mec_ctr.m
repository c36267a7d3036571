-- ============================================================================
-- mec_ctr.m : tree unit counter pipeline, cycle by cycle
-- ============================================================================

-- Eight lines, arity two: level-0 nodes 0 to 3, level-1 nodes 4 and 5, whose
-- counters are the two root counters. Counter k of the ghost array is line k
-- for k < 8 and the counter of node k - 8 otherwise.

const
  ENTRIES  : 3;
  WRITES   : 3;
  WB_SLOTS : 2;
  LINES    : 8;
  NODES    : 6;
  COUNTERS : 14;

  -- forwarding from the update that was written in the previous cycle
  FWD_LAST : true;

type
  entry_t   : scalarset(ENTRIES);
  ctr_t     : 0..WRITES;
  line_t    : 0..LINES-1;
  node_t    : 0..NODES-1;
  cid_t     : 0..COUNTERS-1;
  slot_t    : 0..1;
  wb_t      : 0..WB_SLOTS-1;
  pin_t     : 0..4;
  kids_t    : 0..2;
  op_t      : enum { OP_READ, OP_WRITE, OP_PARENT };
  ctrs_t    : array [slot_t] of ctr_t;

  entry_rec : record
    valid    : boolean;
    fetching : boolean;
    node     : node_t;
    dirty    : boolean;
    pins     : pin_t;
    kids     : kids_t;
    ctr      : ctrs_t;
  end;

  stage_rec : record
    valid    : boolean;
    op       : op_t;
    entry    : entry_t;
    slot     : slot_t;
    cid      : cid_t;
    expect   : ctr_t;
    value    : ctr_t;
    wb       : wb_t;
  end;

  wb_state_t : enum { WB_FREE, WB_INC, WB_PIPE, WB_SIGNED, WB_SENT };

  wb_rec : record
    state  : wb_state_t;
    node   : node_t;
    ctr    : ctrs_t;
    parent : ctr_t;
  end;

  mem_rec : record
    ctr : ctrs_t;
    sig : ctr_t;
  end;

  walk_state_t : enum { WALK_IDLE, WALK_RUN, WALK_FETCH };

  walk_rec : record
    state  : walk_state_t;
    target : node_t;
    node   : node_t;
    entry  : entry_t;
    pinned : boolean;
    pin    : entry_t;
  end;

var
  cache : array [entry_t] of entry_rec;
  s1    : stage_rec;
  s2    : stage_rec;
  s3    : stage_rec;
  last  : stage_rec;
  wb    : array [wb_t] of wb_rec;
  mem   : array [node_t] of mem_rec;
  root  : array [slot_t] of ctr_t;
  walk  : walk_rec;
  ghost : array [cid_t] of ctr_t;
  writes : 0..WRITES;

-- ----------------------------------------------------------------------------
-- Tree geometry
-- ----------------------------------------------------------------------------

function is_top(n : node_t) : boolean;
begin
  return n >= 4;
end;

function parent_of(n : node_t) : node_t;
begin
  return 4 + n / 2;
end;

-- Lines 0 and 1 share a node, line 2 shares its parent, and line 4 has
-- another parent. The other lines stay unwritten to keep the state small.
function active(l : line_t) : boolean;
begin
  return l = 0 | l = 1 | l = 2 | l = 4;
end;

function line_node(l : line_t) : node_t;
begin
  return l / 2;
end;

function node_cid(n : node_t) : cid_t;
begin
  return LINES + n;
end;

-- owner node of a counter, and its slot
function cid_node(k : cid_t) : node_t;
begin
  if k < LINES then
    return k / 2;
  else
    return parent_of(k - LINES);
  endif;
end;

function cid_slot(k : cid_t) : slot_t;
begin
  if k < LINES then
    return k % 2;
  else
    return (k - LINES) % 2;
  endif;
end;

-- A run takes at most WRITES line writes, so no counter, line or node, can
-- pass WRITES and every counter is exact.
function inc(c : ctr_t) : ctr_t;
begin
  assert c < WRITES "counter above the write budget";
  return c + 1;
end;

-- ----------------------------------------------------------------------------
-- Lookups
-- ----------------------------------------------------------------------------

function cached(n : node_t) : boolean;
begin
  return exists e : entry_t do cache[e].valid & cache[e].node = n endexists;
end;

function entry_of(n : node_t) : entry_t;
begin
  for e : entry_t do
    if cache[e].valid & cache[e].node = n then
      return e;
    endif;
  endfor;
  error "entry_of: node not cached";
end;

function in_wb(n : node_t) : boolean;
begin
  return exists w : wb_t do wb[w].state != WB_FREE & wb[w].node = n endexists;
end;

function wb_of(n : node_t) : wb_t;
begin
  for w : wb_t do
    if wb[w].state != WB_FREE & wb[w].node = n then
      return w;
    endif;
  endfor;
  error "wb_of: node not in the write-back table";
end;

-- the counter value held for counter k wherever it lives now
function stored(k : cid_t) : ctr_t;
var
  n : node_t;
begin
  if k >= LINES & is_top(k - LINES) then
    return root[k - LINES - 4];
  endif;
  n := cid_node(k);
  if cached(n) then
    return cache[entry_of(n)].ctr[cid_slot(k)];
  elsif in_wb(n) & wb[wb_of(n)].state != WB_SENT then
    return wb[wb_of(n)].ctr[cid_slot(k)];
  else
    return mem[n].ctr[cid_slot(k)];
  endif;
end;

-- the parent counter of node n as the cache or the root holds it
function parent_ctr(n : node_t) : ctr_t;
begin
  if is_top(n) then
    return root[n - 4];
  else
    return cache[entry_of(parent_of(n))].ctr[n % 2];
  endif;
end;

function stage_on(s : stage_rec; e : entry_t) : boolean;
begin
  return s.valid & s.entry = e;
end;

function busy_cid(k : cid_t) : boolean;
begin
  return (s1.valid & s1.cid = k) | (s2.valid & s2.cid = k) | (s3.valid & s3.cid = k);
end;

procedure clear_stage(var s : stage_rec);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_entry(e : entry_t);
begin
  undefine cache[e];
  cache[e].valid := false;
  cache[e].fetching := false;
end;

procedure clear_wb(w : wb_t);
begin
  undefine wb[w];
  wb[w].state := WB_FREE;
end;

procedure clear_walk();
begin
  undefine walk;
  walk.state := WALK_IDLE;
end;

-- ----------------------------------------------------------------------------
-- Pipeline clock
-- ----------------------------------------------------------------------------

-- The clock advances every stage at once. The RAM read of S1 sees the RAM as
-- it was at the start of the cycle, and the write of S3 lands at its end.
procedure clock(present : boolean; op : op_t; k : cid_t; w : wb_t);
var
  base   : ctr_t;
  n1     : stage_rec;
  n2     : stage_rec;
  n3     : stage_rec;
  nl     : stage_rec;
  e      : entry_t;
  hit    : boolean;
  parent : node_t;
begin
  -- S2 to S3: increment with forwarding
  clear_stage(n3);
  if s2.valid then
    n3 := s2;
    base := s2.value;
    if s3.valid & s3.op != OP_READ & s3.entry = s2.entry & s3.slot = s2.slot then
      base := s3.value;
    elsif FWD_LAST & last.valid & last.entry = s2.entry & last.slot = s2.slot then
      base := last.value;
    endif;
    if s2.op = OP_READ then
      n3.value := base;
    else
      n3.value := inc(base);
    endif;
    assert n3.value = s2.expect "counter pipeline: lost increment or stale read";
  endif;

  -- S1 to S2: RAM read
  clear_stage(n2);
  if s1.valid then
    n2 := s1;
    n2.value := cache[s1.entry].ctr[s1.slot];
  endif;

  -- S3: RAM write, dirty bit, unpin
  clear_stage(nl);
  if s3.valid then
    e := s3.entry;
    if s3.op != OP_READ then
      cache[e].ctr[s3.slot] := s3.value;
      cache[e].dirty := true;
      nl := s3;
    endif;
    assert cache[e].pins > 0 "counter pipeline: unpinned entry at write";
    cache[e].pins := cache[e].pins - 1;
    if s3.op = OP_PARENT then
      -- the child leaves the parent's count only now
      assert cache[e].kids > 0 "counter pipeline: child count underflow";
      cache[e].kids := cache[e].kids - 1;
      wb[s3.wb].parent := s3.value;
      wb[s3.wb].state := WB_SIGNED;
    endif;
  endif;

  -- S0 to S1: tag compare
  clear_stage(n1);
  if present then
    hit := false;
    parent := cid_node(k);
    for x : entry_t do
      if cache[x].valid & cache[x].node = parent then
        hit := true;
        e := x;
      endif;
    endfor;
    assert hit "counter pipeline: lookup presented on a miss";
    n1.valid := true;
    n1.op := op;
    n1.entry := e;
    n1.slot := cid_slot(k);
    n1.cid := k;
    if op = OP_READ then
      n1.expect := ghost[k];
    else
      ghost[k] := inc(ghost[k]);
      n1.expect := ghost[k];
    endif;
    if op = OP_PARENT then
      n1.wb := w;
    endif;
    cache[e].pins := cache[e].pins + 1;
  endif;

  s1 := n1;
  s2 := n2;
  s3 := n3;
  last := nl;
end;

ruleset l : line_t; op : op_t do
  rule "clock with a line lookup"
    active(l) & op != OP_PARENT & cached(line_node(l)) &
    (op = OP_WRITE -> writes < WRITES) & (op = OP_READ -> l = 0)
  ==>
  begin
    if op = OP_WRITE then
      writes := writes + 1;
    endif;
    clock(true, op, l, 0);
  endrule;
endruleset;

rule "clock idle"
  s1.valid | s2.valid | s3.valid | last.valid
==>
begin
  clock(false, OP_READ, 0, 0);
endrule;

-- A parent increment of a top node goes to its root register at once.
ruleset w : wb_t do
  rule "clock with a parent increment"
    wb[w].state = WB_INC & !is_top(wb[w].node) & cached(parent_of(wb[w].node))
  ==>
  begin
    wb[w].state := WB_PIPE;
    clock(true, OP_PARENT, node_cid(wb[w].node), w);
  endrule;

  rule "root increment"
    wb[w].state = WB_INC & is_top(wb[w].node)
  ==>
  var
    k : cid_t;
  begin
    k := node_cid(wb[w].node);
    ghost[k] := inc(ghost[k]);
    root[wb[w].node - 4] := inc(root[wb[w].node - 4]);
    wb[w].parent := root[wb[w].node - 4];
    wb[w].state := WB_SIGNED;
  endrule;

  rule "write-back sent"
    wb[w].state = WB_SIGNED
  ==>
  begin
    mem[wb[w].node].ctr := wb[w].ctr;
    mem[wb[w].node].sig := wb[w].parent;
    wb[w].state := WB_SENT;
  endrule;

  rule "write-back returned"
    wb[w].state = WB_SENT
  ==>
  begin
    clear_wb(w);
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Walk, eviction and fetch
-- ----------------------------------------------------------------------------

function free_entry() : boolean;
begin
  return exists e : entry_t do !cache[e].valid & !cache[e].fetching endexists;
end;

function walk_node() : node_t;
begin
  if cached(parent_of(walk.target)) then
    return walk.target;
  else
    return parent_of(walk.target);
  endif;
end;

ruleset l : line_t do
  rule "walk start"
    active(l) & walk.state = WALK_IDLE & !cached(line_node(l))
  ==>
  begin
    walk.state := WALK_RUN;
    walk.target := line_node(l);
  endrule;
endruleset;

rule "walk done"
  walk.state = WALK_RUN & cached(walk.target)
==>
begin
  clear_walk();
endrule;

ruleset e : entry_t do
  rule "fetch start"
    walk.state = WALK_RUN & !cached(walk.target) & !cache[e].valid & !cache[e].fetching &
    !in_wb(walk_node())
  ==>
  var
    n : node_t;
  begin
    n := walk_node();
    cache[e].fetching := true;
    cache[e].node := n;
    walk.node := n;
    walk.entry := e;
    walk.pinned := !is_top(n);
    if !is_top(n) then
      walk.pin := entry_of(parent_of(n));
      cache[walk.pin].pins := cache[walk.pin].pins + 1;
    endif;
    walk.state := WALK_FETCH;
  endrule;

  -- Any evictable entry may be the victim, which covers the round-robin pointer.
  rule "evict"
    walk.state = WALK_RUN & !cached(walk.target) & !free_entry() &
    cache[e].valid & cache[e].pins = 0 & cache[e].kids = 0 &
    (!cache[e].dirty | exists w : wb_t do wb[w].state = WB_FREE endexists)
  ==>
  var
    n : node_t;
    p : entry_t;
  begin
    n := cache[e].node;
    assert !stage_on(s1, e) & !stage_on(s2, e) & !stage_on(s3, e)
      "evict: entry has an update in flight";
    assert !exists x : entry_t do cache[x].valid & !is_top(cache[x].node) &
      parent_of(cache[x].node) = n endexists "evict: entry has cached children";
    if cache[e].dirty then
      for w : wb_t do
        if wb[w].state = WB_FREE & !in_wb(n) then
          wb[w].state := WB_INC;
          wb[w].node := n;
          wb[w].ctr := cache[e].ctr;
        endif;
      endfor;
    elsif !is_top(n) then
      p := entry_of(parent_of(n));
      cache[p].kids := cache[p].kids - 1;
    endif;
    clear_entry(e);
  endrule;
endruleset;

rule "fetch lands"
  walk.state = WALK_FETCH
==>
var
  n : node_t;
  e : entry_t;
begin
  n := walk.node;
  e := walk.entry;
  assert !in_wb(n) "fetch: node write-back still in flight";
  assert mem[n].sig = parent_ctr(n) "fetch: node MAC check failed";
  cache[e].fetching := false;
  cache[e].valid := true;
  cache[e].dirty := false;
  cache[e].pins := 0;
  cache[e].kids := 0;
  cache[e].ctr := mem[n].ctr;
  if walk.pinned then
    cache[walk.pin].kids := cache[walk.pin].kids + 1;
    cache[walk.pin].pins := cache[walk.pin].pins - 1;
  endif;
  walk.state := WALK_RUN;
  undefine walk.node;
  undefine walk.entry;
  undefine walk.pinned;
  undefine walk.pin;
endrule;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate
begin
  for e : entry_t do
    clear_entry(e);
  endfor;
  for w : wb_t do
    clear_wb(w);
  endfor;
  for n : node_t do
    mem[n].ctr[0] := 0;
    mem[n].ctr[1] := 0;
    mem[n].sig := 0;
  endfor;
  root[0] := 0;
  root[1] := 0;
  writes := 0;
  for k : cid_t do
    ghost[k] := 0;
  endfor;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  clear_stage(last);
  clear_walk();
endstartstate;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function stage_pins(e : entry_t) : pin_t;
var
  count : pin_t;
begin
  count := 0;
  if stage_on(s1, e) then count := count + 1; endif;
  if stage_on(s2, e) then count := count + 1; endif;
  if stage_on(s3, e) then count := count + 1; endif;
  if walk.state = WALK_FETCH & walk.pinned then
    if walk.pin = e then count := count + 1; endif;
  endif;
  return count;
end;

function child_count(n : node_t) : kids_t;
var
  count : 0..4;
begin
  count := 0;
  for x : entry_t do
    if cache[x].valid & !is_top(cache[x].node) then
      if parent_of(cache[x].node) = n then count := count + 1; endif;
    endif;
  endfor;
  for w : wb_t do
    if wb[w].state = WB_INC | wb[w].state = WB_PIPE then
      if !is_top(wb[w].node) then
        if parent_of(wb[w].node) = n then count := count + 1; endif;
      endif;
    endif;
  endfor;
  return count;
end;

invariant "no lost increment"
  forall k : cid_t do !busy_cid(k) -> stored(k) = ghost[k] endforall;

invariant "pin counts exact"
  forall e : entry_t do cache[e].valid -> cache[e].pins = stage_pins(e) endforall;

invariant "child counts exact"
  forall e : entry_t do cache[e].valid -> cache[e].kids = child_count(cache[e].node) endforall;

invariant "cache inclusive"
  forall e : entry_t do
    (cache[e].valid | cache[e].fetching) & !is_top(cache[e].node) -> cached(parent_of(cache[e].node))
  endforall;

invariant "parent of a pending write-back cached"
  forall w : wb_t do
    (wb[w].state = WB_INC | wb[w].state = WB_PIPE) & !is_top(wb[w].node) -> cached(parent_of(wb[w].node))
  endforall;

invariant "tags unique"
  forall a : entry_t do forall b : entry_t do
    a != b & (cache[a].valid | cache[a].fetching) & (cache[b].valid | cache[b].fetching) ->
    cache[a].node != cache[b].node
  endforall endforall;

liveness "quiescence reachable"
  !s1.valid & !s2.valid & !s3.valid & walk.state = WALK_IDLE &
  forall w : wb_t do wb[w].state = WB_FREE endforall;
