-- ============================================================================
-- mec_msg.m : request, tree and memory messages of the controller
-- ============================================================================

-- Four lines, arity two: level-0 nodes 0 and 1, level-1 node 2, whose parent
-- counter is the root counter on chip. One master keeps at most two requests
-- in flight, counted from AR or AW until R or B.

const
  REQS    : 2;
  LINES   : 4;
  NODES   : 3;
  ENTRIES : 2;
  WALKS   : 2;
  WBS     : 2;
  WRITES  : 2;

type
  req_t    : 0..REQS-1;
  line_t   : 0..LINES-1;
  node_t   : 0..NODES-1;
  entry_t  : scalarset(ENTRIES);
  walk_t   : scalarset(WALKS);
  wb_t     : scalarset(WBS);
  slot_t   : 0..1;
  ctr_t    : 0..WRITES;
  data_t   : 0..WRITES;
  pin_t    : 0..WALKS;
  kids_t   : 0..2;
  ctrs_t   : array [slot_t] of ctr_t;

  -- R_ISSUE waits for its turn and its hazards, R_WALK for a walk, R_MEM for
  -- its data and MAC reads, R_RESP for release on R
  req_state_t : enum { R_FREE, R_ISSUE, R_WALK, R_MEM, R_RESP };

  req_rec : record
    state    : req_state_t;
    write    : boolean;
    line     : line_t;
    value    : data_t;
    ctr      : ctr_t;
    walk     : walk_t;
    rd_data  : boolean;
    rd_mac   : boolean;
    got_data : data_t;
    got_mv   : data_t;
    got_mc   : ctr_t;
    ok       : array [data_t] of boolean;
  end;

  -- write completion queue: the write has left the table, its memory writes
  -- have not all returned
  wcq_rec : record
    valid   : boolean;
    line    : line_t;
    value   : data_t;
    ctr     : ctr_t;
    wr_data : boolean;
    wr_mac  : boolean;
  end;

  entry_rec : record
    valid    : boolean;
    fetching : boolean;
    node     : node_t;
    dirty    : boolean;
    pins     : pin_t;
    kids     : kids_t;
    ctr      : ctrs_t;
  end;

  walk_state_t : enum { W_FREE, W_RUN, W_FETCH };

  walk_rec : record
    state  : walk_state_t;
    target : node_t;
    node   : node_t;
    entry  : entry_t;
  end;

  wb_state_t : enum { B_FREE, B_INC, B_SIGNED, B_SENT };

  wb_rec : record
    state  : wb_state_t;
    node   : node_t;
    ctr    : ctrs_t;
    parent : ctr_t;
  end;

  mem_line_rec : record
    value   : data_t;
    mac_val : data_t;
    mac_ctr : ctr_t;
  end;

  mem_node_rec : record
    ctr     : ctrs_t;
    mac_ctr : ctrs_t;
    mac_par : ctr_t;
  end;

var
  req       : array [req_t] of req_rec;
  older     : req_t;
  wcq       : array [req_t] of wcq_rec;
  cache     : array [entry_t] of entry_rec;
  walks     : array [walk_t] of walk_rec;
  wb        : array [wb_t] of wb_rec;
  root      : ctr_t;
  mem_line  : array [line_t] of mem_line_rec;
  mem_node  : array [node_t] of mem_node_rec;
  writes    : 0..WRITES;
  committed : array [line_t] of data_t;
  signed    : array [line_t] of array [ctr_t] of data_t;
  nsigned   : array [node_t] of array [ctr_t] of ctrs_t;

-- ----------------------------------------------------------------------------
-- Geometry and lookups
-- ----------------------------------------------------------------------------

function is_top(n : node_t) : boolean;
begin
  return n = 2;
end;

function parent_of(n : node_t) : node_t;
begin
  return 2;
end;

function line_node(l : line_t) : node_t;
begin
  return l / 2;
end;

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

function parent_ctr(n : node_t) : ctr_t;
begin
  if is_top(n) then
    return root;
  else
    return cache[entry_of(parent_of(n))].ctr[n % 2];
  endif;
end;

function in_wb(n : node_t) : boolean;
begin
  return exists b : wb_t do wb[b].state != B_FREE & wb[b].node = n endexists;
end;

function in_fetch(n : node_t) : boolean;
begin
  return exists w : walk_t do walks[w].state = W_FETCH & walks[w].node = n endexists;
end;

function inc(c : ctr_t) : ctr_t;
begin
  assert c < WRITES "counter above the write budget";
  return c + 1;
end;

-- ----------------------------------------------------------------------------
-- Memory ordering
-- ----------------------------------------------------------------------------

-- Addresses: data line, MAC entry of a line, node. MAC entries of two lines
-- never share a byte.
type
  addr_kind_t : enum { A_DATA, A_MAC, A_NODE };

function write_in_flight(kind : addr_kind_t; index : 0..LINES-1) : boolean;
begin
  switch kind
  case A_DATA:
    return exists q : req_t do wcq[q].valid & wcq[q].wr_data & wcq[q].line = index endexists;
  case A_MAC:
    return exists q : req_t do wcq[q].valid & wcq[q].wr_mac & wcq[q].line = index endexists;
  case A_NODE:
    return exists b : wb_t do wb[b].state = B_SENT & wb[b].node = index endexists;
  endswitch;
end;

procedure issue(kind : addr_kind_t; index : 0..LINES-1);
begin
  assert !write_in_flight(kind, index) "memory request to bytes of an in-flight write";
end;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function in_flight() : 0..4;
var
  count : 0..4;
begin
  count := 0;
  for r : req_t do
    if req[r].state != R_FREE then count := count + 1; endif;
  endfor;
  for q : req_t do
    if wcq[q].valid then count := count + 1; endif;
  endfor;
  return count;
end;

procedure clear_req(r : req_t);
begin
  undefine req[r];
  req[r].state := R_FREE;
end;

procedure clear_wcq(q : req_t);
begin
  undefine wcq[q];
  wcq[q].valid := false;
end;

procedure clear_entry(e : entry_t);
begin
  undefine cache[e];
  cache[e].valid := false;
  cache[e].fetching := false;
end;

procedure clear_walk(w : walk_t);
begin
  undefine walks[w];
  walks[w].state := W_FREE;
end;

procedure clear_wb(b : wb_t);
begin
  undefine wb[b];
  wb[b].state := B_FREE;
end;

-- a read may return the committed value or that of any write in flight
procedure note_write(l : line_t; v : data_t);
begin
  for r : req_t do
    if req[r].state != R_FREE & !req[r].write & req[r].line = l then
      req[r].ok[v] := true;
    endif;
  endfor;
end;

procedure sign_line(l : line_t; c : ctr_t; v : data_t);
begin
  if !isundefined(signed[l][c]) then
    assert signed[l][c] = v "data IV signed twice with different content";
  endif;
  signed[l][c] := v;
end;

procedure sign_node(n : node_t; p : ctr_t; content : ctrs_t);
begin
  if !isundefined(nsigned[n][p][0]) then
    assert nsigned[n][p][0] = content[0] & nsigned[n][p][1] = content[1]
      "node IV signed twice with different content";
  endif;
  nsigned[n][p] := content;
end;

-- ----------------------------------------------------------------------------
-- Host master
-- ----------------------------------------------------------------------------

ruleset r : req_t; l : line_t; write : boolean do
  rule "host request"
    req[r].state = R_FREE & in_flight() < REQS & (write -> writes < WRITES)
  ==>
  var
    other : req_t;
  begin
    other := 1 - r;
    req[r].state := R_ISSUE;
    req[r].write := write;
    req[r].line := l;
    req[r].rd_data := false;
    req[r].rd_mac := false;
    if req[other].state = R_FREE then
      older := r;
    else
      older := other;
    endif;
    if write then
      writes := writes + 1;
      req[r].value := writes;
      note_write(l, writes);
    else
      for v : data_t do
        req[r].ok[v] := false;
      endfor;
      req[r].ok[committed[l]] := true;
      for q : req_t do
        if wcq[q].valid & wcq[q].line = l then
          req[r].ok[wcq[q].value] := true;
        endif;
      endfor;
      if req[other].state != R_FREE & req[other].write & req[other].line = l then
        req[r].ok[req[other].value] := true;
      endif;
    endif;
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Request unit
-- ----------------------------------------------------------------------------

-- Issue in join order. A request waits while an earlier request to its line,
-- one of the two writing, is in the table or the write completion queue.
function may_issue(r : req_t) : boolean;
var
  other : req_t;
begin
  other := 1 - r;
  if req[other].state = R_ISSUE & older = other then
    return false;
  endif;
  if req[other].state != R_FREE & older = other & req[other].line = req[r].line &
     (req[other].write | req[r].write) then
    return false;
  endif;
  return !exists q : req_t do wcq[q].valid & wcq[q].line = req[r].line endexists;
end;

procedure lookup_hit(r : req_t);
var
  e : entry_t;
  l : line_t;
  q : req_t;
begin
  l := req[r].line;
  e := entry_of(line_node(l));
  if req[r].write then
    cache[e].ctr[l % 2] := inc(cache[e].ctr[l % 2]);
    cache[e].dirty := true;
    req[r].ctr := cache[e].ctr[l % 2];
    sign_line(l, req[r].ctr, req[r].value);

    -- data and MAC beats leave, the entry moves to the completion queue
    issue(A_DATA, l);
    issue(A_MAC, l);
    assert exists x : req_t do !wcq[x].valid endexists "write completion queue full";
    q := !wcq[0].valid ? 0 : 1;
    wcq[q].valid := true;
    wcq[q].line := l;
    wcq[q].value := req[r].value;
    wcq[q].ctr := req[r].ctr;
    wcq[q].wr_data := true;
    wcq[q].wr_mac := true;
    clear_req(r);
  else
    req[r].ctr := cache[e].ctr[l % 2];
    if req[r].ctr = 0 then
      req[r].got_data := 0;
      req[r].state := R_RESP;
    else
      issue(A_DATA, l);
      issue(A_MAC, l);
      req[r].rd_data := true;
      req[r].rd_mac := true;
      req[r].state := R_MEM;
    endif;
  endif;
end;

ruleset r : req_t do
  rule "lookup hit"
    req[r].state = R_ISSUE & may_issue(r) & cached(line_node(req[r].line))
  ==>
  begin
    lookup_hit(r);
  endrule;

  -- A miss joins the walk for its node or starts one.
  rule "lookup miss"
    req[r].state = R_ISSUE & may_issue(r) & !cached(line_node(req[r].line)) &
    (exists w : walk_t do walks[w].state != W_FREE & walks[w].target = line_node(req[r].line) endexists |
     exists w : walk_t do walks[w].state = W_FREE endexists)
  ==>
  var
    n    : node_t;
    done : boolean;
  begin
    n := line_node(req[r].line);
    done := false;
    for w : walk_t do
      if !done & walks[w].state != W_FREE & walks[w].target = n then
        req[r].walk := w;
        done := true;
      endif;
    endfor;
    for w : walk_t do
      if !done & walks[w].state = W_FREE then
        walks[w].state := W_RUN;
        walks[w].target := n;
        req[r].walk := w;
        done := true;
      endif;
    endfor;
    req[r].state := R_WALK;
  endrule;

  rule "memory returns a data read"
    req[r].state != R_FREE & req[r].rd_data
  ==>
  begin
    if req[r].state != R_MEM then
      error "data read response in an unexpected state";
    endif;
    req[r].got_data := mem_line[req[r].line].value;
    req[r].rd_data := false;
  endrule;

  rule "memory returns a MAC read"
    req[r].state != R_FREE & req[r].rd_mac
  ==>
  begin
    if req[r].state != R_MEM then
      error "MAC read response in an unexpected state";
    endif;
    req[r].got_mv := mem_line[req[r].line].mac_val;
    req[r].got_mc := mem_line[req[r].line].mac_ctr;
    req[r].rd_mac := false;
  endrule;

  -- The MAC is a function of the ciphertext and the counter.
  rule "MAC compare"
    req[r].state = R_MEM & !req[r].rd_data & !req[r].rd_mac
  ==>
  var
    l : line_t;
  begin
    l := req[r].line;
    assert req[r].got_mv = req[r].got_data & req[r].got_mc = req[r].ctr
      "data MAC check failed without an attacker";
    req[r].state := R_RESP;
  endrule;

  rule "read released"
    req[r].state = R_RESP
  ==>
  begin
    assert req[r].ok[req[r].got_data] "read returned neither the last completed write nor a concurrent one";
    clear_req(r);
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Write completion queue
-- ----------------------------------------------------------------------------

ruleset q : req_t do
  rule "memory returns a data write"
    wcq[q].valid & wcq[q].wr_data
  ==>
  begin
    mem_line[wcq[q].line].value := wcq[q].value;
    wcq[q].wr_data := false;
  endrule;

  rule "memory returns a MAC write"
    wcq[q].valid & wcq[q].wr_mac
  ==>
  begin
    mem_line[wcq[q].line].mac_val := wcq[q].value;
    mem_line[wcq[q].line].mac_ctr := wcq[q].ctr;
    wcq[q].wr_mac := false;
  endrule;

  rule "write response on B"
    wcq[q].valid & !wcq[q].wr_data & !wcq[q].wr_mac
  ==>
  begin
    committed[wcq[q].line] := wcq[q].value;
    clear_wcq(q);
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Walks
-- ----------------------------------------------------------------------------

function walk_node(w : walk_t) : node_t;
begin
  if cached(parent_of(walks[w].target)) then
    return walks[w].target;
  else
    return parent_of(walks[w].target);
  endif;
end;

function free_entry() : boolean;
begin
  return exists e : entry_t do !cache[e].valid & !cache[e].fetching endexists;
end;

-- The walk hands the lookups to its waiting requests as it ends, with its
-- node still cached.
procedure walk_done(w : walk_t);
begin
  for r : req_t do
    if req[r].state = R_WALK then
      if req[r].walk = w then
        req[r].state := R_ISSUE;
        undefine req[r].walk;
        lookup_hit(r);
      endif;
    endif;
  endfor;
  clear_walk(w);
end;

ruleset w : walk_t do
  rule "walk finds its node cached"
    walks[w].state = W_RUN & cached(walks[w].target)
  ==>
  begin
    walk_done(w);
  endrule;

  -- A node in fetch by another walk or in the write-back table is waited for.
  ruleset e : entry_t do
    rule "fetch start"
      walks[w].state = W_RUN & !cached(walks[w].target) & !in_fetch(walk_node(w)) &
      !in_wb(walk_node(w)) & !cache[e].valid & !cache[e].fetching
    ==>
    var
      n : node_t;
    begin
      n := walk_node(w);
      cache[e].fetching := true;
      cache[e].node := n;
      if !is_top(n) then
        cache[entry_of(parent_of(n))].pins := cache[entry_of(parent_of(n))].pins + 1;
      endif;
      issue(A_NODE, n);
      walks[w].node := n;
      walks[w].entry := e;
      walks[w].state := W_FETCH;
    endrule;

    rule "evict"
      walks[w].state = W_RUN & !cached(walks[w].target) & !in_fetch(walk_node(w)) &
      !in_wb(walk_node(w)) & !free_entry() &
      cache[e].valid & cache[e].pins = 0 & cache[e].kids = 0 &
      (!cache[e].dirty | exists b : wb_t do wb[b].state = B_FREE endexists)
    ==>
    var
      n    : node_t;
      p    : entry_t;
      done : boolean;
    begin
      n := cache[e].node;
      if cache[e].dirty then
        done := false;
        for b : wb_t do
          if !done & wb[b].state = B_FREE then
            wb[b].state := B_INC;
            wb[b].node := n;
            wb[b].ctr := cache[e].ctr;
            done := true;
          endif;
        endfor;
      elsif !is_top(n) then
        p := entry_of(parent_of(n));
        cache[p].kids := cache[p].kids - 1;
      endif;
      clear_entry(e);
    endrule;
  endruleset;

  rule "memory returns a node read"
    walks[w].state != W_FREE & walks[w].state = W_FETCH
  ==>
  var
    n : node_t;
    e : entry_t;
    p : entry_t;
  begin
    n := walks[w].node;
    e := walks[w].entry;
    assert mem_node[n].mac_ctr[0] = mem_node[n].ctr[0] & mem_node[n].mac_ctr[1] = mem_node[n].ctr[1] &
      mem_node[n].mac_par = parent_ctr(n) "node MAC check failed without an attacker";
    cache[e].fetching := false;
    cache[e].valid := true;
    cache[e].dirty := false;
    cache[e].pins := 0;
    cache[e].kids := 0;
    cache[e].ctr := mem_node[n].ctr;
    if !is_top(n) then
      p := entry_of(parent_of(n));
      cache[p].kids := cache[p].kids + 1;
      cache[p].pins := cache[p].pins - 1;
    endif;
    undefine walks[w].node;
    undefine walks[w].entry;
    walks[w].state := W_RUN;
    if n = walks[w].target then
      walk_done(w);
    endif;
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Write-back
-- ----------------------------------------------------------------------------

ruleset b : wb_t do
  -- The parent counter is incremented, and only then does the child leave
  -- the parent's count.
  rule "parent increment"
    wb[b].state = B_INC
  ==>
  var
    n : node_t;
    p : entry_t;
  begin
    n := wb[b].node;
    if is_top(n) then
      root := inc(root);
      wb[b].parent := root;
    else
      p := entry_of(parent_of(n));
      cache[p].ctr[n % 2] := inc(cache[p].ctr[n % 2]);
      cache[p].dirty := true;
      wb[b].parent := cache[p].ctr[n % 2];
      cache[p].kids := cache[p].kids - 1;
    endif;
    sign_node(n, wb[b].parent, wb[b].ctr);
    wb[b].state := B_SIGNED;
  endrule;

  rule "write-back sent"
    wb[b].state = B_SIGNED
  ==>
  begin
    issue(A_NODE, wb[b].node);
    wb[b].state := B_SENT;
  endrule;

  rule "memory returns a node write"
    wb[b].state = B_SENT
  ==>
  var
    n : node_t;
  begin
    n := wb[b].node;
    mem_node[n].ctr := wb[b].ctr;
    mem_node[n].mac_ctr := wb[b].ctr;
    mem_node[n].mac_par := wb[b].parent;
    clear_wb(b);
  endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Start after INIT
-- ----------------------------------------------------------------------------

startstate
begin
  for r : req_t do
    clear_req(r);
    clear_wcq(r);
  endfor;
  older := 0;
  for e : entry_t do
    clear_entry(e);
  endfor;
  for w : walk_t do
    clear_walk(w);
  endfor;
  for b : wb_t do
    clear_wb(b);
  endfor;
  root := 0;
  writes := 0;
  for l : line_t do
    mem_line[l].value := 0;
    mem_line[l].mac_val := 0;
    mem_line[l].mac_ctr := 0;
    committed[l] := 0;
    for c : ctr_t do
      undefine signed[l][c];
    endfor;
  endfor;
  for n : node_t do
    for s : slot_t do
      mem_node[n].ctr[s] := 0;
      mem_node[n].mac_ctr[s] := 0;
    endfor;
    mem_node[n].mac_par := 0;
    for c : ctr_t do
      undefine nsigned[n][c];
    endfor;
    nsigned[n][0][0] := 0;
    nsigned[n][0][1] := 0;
  endfor;
endstartstate;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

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
  for b : wb_t do
    if wb[b].state = B_INC & !is_top(wb[b].node) then
      if parent_of(wb[b].node) = n then count := count + 1; endif;
    endif;
  endfor;
  return count;
end;

invariant "child counts exact"
  forall e : entry_t do cache[e].valid -> cache[e].kids = child_count(cache[e].node) endforall;

invariant "cache inclusive"
  forall e : entry_t do
    (cache[e].valid | cache[e].fetching) & !is_top(cache[e].node) -> cached(parent_of(cache[e].node))
  endforall;

invariant "parent of a pending write-back cached"
  forall b : wb_t do
    wb[b].state = B_INC & !is_top(wb[b].node) -> cached(parent_of(wb[b].node))
  endforall;

invariant "tags unique"
  forall a : entry_t do forall c : entry_t do
    a != c & (cache[a].valid | cache[a].fetching) & (cache[c].valid | cache[c].fetching) ->
    cache[a].node != cache[c].node
  endforall endforall;

liveness "quiescence reachable"
  forall r : req_t do req[r].state = R_FREE & !wcq[r].valid endforall &
  forall w : walk_t do walks[w].state = W_FREE endforall &
  forall b : wb_t do wb[b].state = B_FREE endforall;
