-- Desenzano-TLB fence, fill and drain protocol

-- Size and feature switches. Each FIX switch turns off (false) or on (true)
-- the rule that one counterexample of this model led to, or that a rule of
-- the fence design depends on. PROBES adds the L1 holding register and its
-- probe. A probe in its slice is judged by fences of all addresses only, so
-- PROBES runs with a fence budget within HISTORY. TRACK_OPENED marks a slot
-- taken while the probe is out, for two covers only, because it adds states.
const
  NC: 2;
  NS: 2;
  NP: 1;
  NM: 2;
  LIMIT: 2;
  BUDGET: 2;
  HISTORY: 4;
  EDITS: true;
  EDIT_ONE_PAGE: false;
  TOP_EDITS: false;
  TWO_LEVEL: false;
  INIT_SUPER: false;
  AD_UPDATES: true;
  REUSE: false;
  STARVATION: false;
  GUARD: true;
  GSTAGE: false;
  G_SUPER: false;
  G_EDITS: false;
  FENCE_ADDR: true;
  FENCE_ALL: true;
  FENCE_OTHER: false;
  FENCE_GADDR: false;
  FENCE_GALL: false;
  FIX_ABANDON: true;
  FIX_HELD_REQUESTS: true;
  FIX_HOLD_CONTEXT: true;
  FIX_MARK_OUTSTANDING: true;
  FIX_LEAF_SIZE: true;
  FIX_HISTORY: true;
  FIX_JUDGE_WALKING: true;
  FIX_G_START: true;
  FIX_G_UNKNOWN_SIZE: true;
  G_JUDGE_AT_RETURN: false;
  FIX_NTLB_LEAF_SIZE: true;
  PROBES: false;
  FIX_PROBE_HOLD: true;
  FIX_PROBE_JUDGE: true;
  FIX_PROBE_OPEN: true;
  TRACK_OPENED: false;

type
  core_t: scalarset(NC);
  slice_t: 0..NS-1;
  page_t: 0..NP-1;
  gpage_t: 0..1;
  root_t: 0..1;
  ver_t: 0..1;
  count_t: 0..NC;
  starve_t: 0..LIMIT+NC;
  budget_t: 0..BUDGET;
  hist_t: 0..HISTORY+1;
  accepted_t: 0..3;

  ctx_t: enum {CTX_R0, CTX_NONE, CTX_R1};

  -- Fence kinds. F_ADDR and F_ALL are SFENCE.VMA, or HFENCE.VVMA when GSTAGE
  -- is set. F_OTHER names another address space and covers nothing here.
  fence_kind_t: enum {F_ADDR, F_ALL, F_OTHER, F_GADDR, F_GALL};

  -- A translation records every PTE version it was built from. A superpage
  -- leaf is the top-level PTE itself, and gv holds the G-stage leaf versions
  -- of the VS table page (0) and of the data page (1).
  trans_t: record
    root: root_t;
    super: boolean;
    tv: ver_t;
    lv: ver_t;
    gv: array [gpage_t] of ver_t;
  end;

  slot_state_t: enum {
    SL_IDLE,
    SL_NET,
    SL_PEND,
    SL_PRIM,
    SL_WAITER,
    SL_REPLAY,
    SL_RET
  };

  slot_t: record
    st: slot_state_t;
    page: page_t;
    root: root_t;
    l1_nofill: boolean;
    req_nofill: boolean;
    req_stale: array [page_t] of boolean;
    req_seen: hist_t;
    marked: boolean;
    pend: array [page_t] of boolean;
    bogus: boolean;
    rsp: trans_t;
    rsp_fill: boolean;
    count: starve_t;
    opened: boolean;
  end;

  -- Holding register: a held miss, its probe out, or fallen back to an
  -- ordinary held miss that never probes again
  hold_state_t: enum {HR_IDLE, HR_HELD, HR_PROBING, HR_FALLBACK};

  hold_t: record
    st: hold_state_t;
    page: page_t;
    root: root_t;
  end;

  probe_state_t: enum {PR_NONE, PR_NET, PR_RET};

  probe_t: record
    st: probe_state_t;
    page: page_t;
    l1_nofill: boolean;
    req_nofill: boolean;
    marked: boolean;
    pend: array [page_t] of boolean;
    absent: boolean;
    rsp: trans_t;
  end;

  walk_state_t: enum {WK_IDLE, WK_TREAD, WK_LREAD, WK_GREAD, WK_CAS, WK_DONE, WK_BWAIT};

  walk_t: record
    st: walk_state_t;
    nofill: boolean;
    leaf: boolean;
    has: boolean;
    tr: trans_t;
    marked: boolean;
    pend: array [page_t] of boolean;
    gidx: gpage_t;
    gstart: array [gpage_t] of boolean;
    gknown: array [gpage_t] of boolean;
    gpend: array [gpage_t] of boolean;
    seen: array [core_t] of boolean;
  end;

  cas_t: record
    out: boolean;
    owned: boolean;
    r_back: boolean;
    b_back: boolean;
    ok: boolean;
    cmp: ver_t;
    root: root_t;
    super: boolean;
    marked: boolean;
    mark: core_t;
    seen: array [core_t] of boolean;
  end;

  walk_cache_t: record
    valid: boolean;
    root: root_t;
    tv: ver_t;
  end;

  nested_tlb_t: record
    valid: boolean;
    gpage: gpage_t;
    ver: ver_t;
  end;

  top_pte_t: record
    super: boolean;
    ver: ver_t;
  end;

  fence_t: record
    held: boolean;
    kind: fence_kind_t;
    page: page_t;
    gpage: gpage_t;
    reuse: boolean;
    snap_top: array [root_t] of ver_t;
    snap_leaf: array [root_t] of array [page_t] of ver_t;
    snap_g: array [gpage_t] of ver_t;
  end;

var
  ctx: array [core_t] of ctx_t;
  l1_valid: array [core_t] of boolean;
  l1_page: array [core_t] of page_t;
  l1_tr: array [core_t] of trans_t;
  slot: array [core_t] of slot_t;
  hold: array [core_t] of hold_t;
  probe: array [core_t] of probe_t;
  accepted: array [core_t] of accepted_t;

  l2_valid: array [page_t] of boolean;
  l2_tr: array [page_t] of trans_t;
  filter: array [page_t] of boolean;
  walk: array [page_t] of walk_t;
  cas: array [page_t] of cas_t;
  wcache: array [page_t] of walk_cache_t;
  ntlb: array [page_t] of nested_tlb_t;

  fence: array [core_t] of fence_t;
  order: array [count_t] of core_t;
  streamed: count_t;
  slice_acked: array [slice_t] of count_t;
  slice_settled: array [slice_t] of count_t;
  l1_sent: count_t;
  l1_acked: array [core_t] of count_t;
  drained: count_t;

  mem_top: array [root_t] of top_pte_t;
  mem_leaf: array [root_t] of array [page_t] of ver_t;
  mem_g: array [gpage_t] of ver_t;
  need_top: array [root_t] of ver_t;
  need_super: array [root_t] of ver_t;
  need_leaf: array [root_t] of array [page_t] of ver_t;
  need_g: array [gpage_t] of ver_t;
  bound: root_t;
  reuse_done: boolean;
  fences_left: budget_t;

-- Helpers
function starving(): boolean;
begin
  for c: core_t do
    if GUARD & slot[c].count >= LIMIT then
      return true;
    endif;
  endfor;
  return false;
end;

-- Ready of the core's request port. A full holding register closes it,
-- except that a free slot opens it while the probe is out (FIX_PROBE_OPEN).
function ready(c: core_t): boolean;
begin
  if hold[c].st = HR_IDLE then
    return true;
  endif;
  return PROBES & hold[c].st = HR_PROBING & (slot[c].st = SL_IDLE | !FIX_PROBE_OPEN);
end;

function ctx_root(c: core_t): root_t;
begin
  if ctx[c] = CTX_R0 then
    return 0;
  endif;
  return 1;
end;

-- Requests in a slice that a fence is judged against. FIX_JUDGE_WALKING
-- includes primaries whose walk is running, as every MSHR entry is judged.
function held(st: slot_state_t): boolean;
begin
  return st = SL_NET | st = SL_PEND | st = SL_WAITER | st = SL_REPLAY |
         (FIX_JUDGE_WALKING & st = SL_PRIM);
end;

function mshr_used(s: page_t): count_t;
var n: count_t;
begin
  n := 0;
  for c: core_t do
    if (slot[c].st = SL_PEND | slot[c].st = SL_PRIM |
        slot[c].st = SL_WAITER | slot[c].st = SL_REPLAY) & slot[c].page = s then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function has_primary(s: page_t): boolean;
begin
  return exists c: core_t do slot[c].st = SL_PRIM & slot[c].page = s endexists;
end;

-- G-stage leaf PTE that maps a guest-physical page
function gpte(g: gpage_t): gpage_t;
begin
  if G_SUPER then
    return 0;
  endif;
  return g;
end;

-- Page of a translation overlaps a fenced page, at the leaf size
function overlaps(super: boolean; page: page_t; q: page_t): boolean;
begin
  return super | page = q;
end;

-- Recorded G-stage translation overlaps a fenced guest-physical page.
-- G_JUDGE_AT_RETURN records the fence against a translation whose leaf is
-- still unknown and judges it when the leaf returns. Otherwise such a
-- translation is compared at the largest leaf size (FIX_G_UNKNOWN_SIZE) or
-- at 4 KiB.
function g_overlaps(s: page_t; t: gpage_t; g: gpage_t): boolean;
begin
  if !walk[s].gstart[t] then
    return false;
  endif;
  if walk[s].gknown[t] then
    return gpte(t) = gpte(g);
  endif;
  if G_JUDGE_AT_RETURN then
    return false;
  endif;
  return FIX_G_UNKNOWN_SIZE | t = g;
end;

function pte_ver(r: root_t; super: boolean; s: page_t): ver_t;
begin
  if super then
    return mem_top[r].ver;
  endif;
  return mem_leaf[r][s];
end;

-- Check a translation answered to a core
procedure check_answer(root: root_t; page: page_t; tr: trans_t);
begin
  if tr.root != root then
    error "answer from another root under a reused ASID";
  endif;
  if tr.tv < need_top[tr.root] |
     (tr.super & tr.tv < need_super[tr.root]) |
     (!tr.super & tr.lv < need_leaf[tr.root][page]) then
    error "answer that an acknowledged fence covered";
  endif;
  if GSTAGE then
    for t: gpage_t do
      if tr.gv[t] < need_g[gpte(t)] then
        error "answer through a G-stage leaf that an acknowledged fence covered";
      endif;
    endfor;
  endif;
end;

-- Record a fence against a request in its slice
procedure held_record(c: core_t; f: core_t);
begin
  -- Count only where the fence budget can overflow the history
  if BUDGET > HISTORY & slot[c].req_seen <= HISTORY then
    slot[c].req_seen := slot[c].req_seen + 1;
  endif;
  if BUDGET > HISTORY & slot[c].req_seen > HISTORY then
    if FIX_HISTORY then
      slot[c].req_nofill := true;
    else
      -- Judge by the newest HISTORY fences only (HISTORY of one)
      slot[c].req_nofill := slot[c].l1_nofill;
      for q: page_t do
        slot[c].req_stale[q] := false;
      endfor;
    endif;
  endif;
  switch fence[f].kind
  case F_ALL, F_GALL:
    slot[c].req_nofill := true;
  case F_ADDR:
    slot[c].req_stale[fence[f].page] := true;
  else
  endswitch;
end;

-- L1 sends or resends a miss, with nofill if the context moved
procedure send(c: core_t);
var s: page_t;
begin
  s := slot[c].page;
  slot[c].l1_nofill := ctx[c] = CTX_NONE | ctx_root(c) != slot[c].root;
  slot[c].req_nofill := slot[c].l1_nofill;
  if BUDGET > HISTORY then
    slot[c].req_seen := 0;
  endif;
  for q: page_t do
    slot[c].req_stale[q] := false;
    slot[c].pend[q] := false;
  endfor;
  slot[c].marked := false;
  slot[c].st := SL_NET;

  -- Fences that entered the slice after the L1's epoch
  if FIX_HELD_REQUESTS then
    for i: count_t do
      if i >= l1_acked[c] & i < slice_acked[s] then
        held_record(c, order[i]);
      endif;
    endfor;
  endif;
end;

-- Record a fence against a probe in its slice
procedure probe_record(c: core_t; f: core_t);
begin
  switch fence[f].kind
  case F_ALL, F_GALL:
    probe[c].req_nofill := true;
  else
  endswitch;
end;

-- L1 sends its held miss as a probe, with nofill if the context moved
procedure send_probe(c: core_t);
var s: page_t;
begin
  s := hold[c].page;
  probe[c].st := PR_NET;
  probe[c].page := s;
  probe[c].l1_nofill := ctx[c] = CTX_NONE | ctx_root(c) != hold[c].root;
  probe[c].req_nofill := probe[c].l1_nofill;
  probe[c].marked := false;
  for q: page_t do
    probe[c].pend[q] := false;
  endfor;
  undefine probe[c].absent;
  undefine probe[c].rsp;
  hold[c].st := HR_PROBING;

  -- Fences that entered the slice after the L1's epoch
  if FIX_HELD_REQUESTS then
    for i: count_t do
      if i >= l1_acked[c] & i < slice_acked[s] then
        probe_record(c, order[i]);
      endif;
    endfor;
  endif;
end;

-- Slice answers a request on the return bus
procedure respond(c: core_t; tr: trans_t; fill: boolean);
begin
  slot[c].st := SL_RET;
  slot[c].bogus := false;
  slot[c].rsp := tr;
  slot[c].rsp_fill := fill;
end;

-- Marked walk with no result answers anyway (FIX_ABANDON off)
procedure respond_abandoned(c: core_t);
begin
  slot[c].st := SL_RET;
  slot[c].bogus := true;
  undefine slot[c].rsp;
  slot[c].rsp_fill := false;
end;

procedure release_walk(s: page_t);
begin
  if FIX_HOLD_CONTEXT & cas[s].out then
    undefine walk[s];
    walk[s].st := WK_BWAIT;
  else
    if cas[s].out then
      cas[s].owned := false;
    endif;
    undefine walk[s];
    walk[s].st := WK_IDLE;
  endif;
end;

procedure retire_cas(s: page_t);
begin
  undefine cas[s];
  cas[s].out := false;
  if walk[s].st = WK_BWAIT then
    undefine walk[s];
    walk[s].st := WK_IDLE;
  endif;
end;

-- Walk steps. A read takes its value from memory when it is issued, the
-- earliest point, and the walk issues its next read in the step that
-- returns the previous one.
procedure abandon(s: page_t);
begin
  walk[s].has := false;
  walk[s].leaf := false;
  undefine walk[s].tr;
  undefine walk[s].pend;
  undefine walk[s].gidx;
  undefine walk[s].gstart;
  undefine walk[s].gknown;
  undefine walk[s].gpend;
  undefine walk[s].seen;
  walk[s].st := WK_DONE;
end;

procedure clear_pend(s: page_t);
begin
  for q: page_t do
    walk[s].pend[q] := false;
  endfor;
  if AD_UPDATES then
    for k: core_t do
      walk[s].seen[k] := false;
    endfor;
  endif;
end;

procedure issue_top(s: page_t);
begin
  walk[s].tr.super := mem_top[walk[s].tr.root].super;
  walk[s].tr.tv := mem_top[walk[s].tr.root].ver;
  clear_pend(s);
  walk[s].st := WK_TREAD;
end;

procedure issue_leaf(s: page_t);
begin
  walk[s].tr.lv := mem_leaf[walk[s].tr.root][s];
  clear_pend(s);
  walk[s].st := WK_LREAD;
end;

procedure walk_done(s: page_t);
begin
  walk[s].has := true;
  undefine walk[s].pend;
  undefine walk[s].gidx;
  walk[s].st := WK_DONE;
end;

procedure g_next(s: page_t; t: gpage_t);
begin
  if t = 0 then
    walk[s].tr.super := false;
    walk[s].tr.tv := mem_top[walk[s].tr.root].ver;
    issue_leaf(s);
  else
    walk_done(s);
  endif;
end;

-- Start the G-stage translation of one guest-physical page
procedure g_translate(s: page_t; t: gpage_t);
begin
  if FIX_G_START then
    walk[s].gstart[t] := true;
  endif;
  if !walk[s].nofill & ntlb[s].valid & gpte(ntlb[s].gpage) = gpte(t) then
    walk[s].gstart[t] := true;
    walk[s].gknown[t] := true;
    walk[s].tr.gv[t] := ntlb[s].ver;
    g_next(s, t);
  else
    walk[s].tr.gv[t] := mem_g[gpte(t)];
    undefine walk[s].pend;
    if G_JUDGE_AT_RETURN then
      for g: gpage_t do
        walk[s].gpend[g] := false;
      endfor;
    endif;
    walk[s].gidx := t;
    walk[s].st := WK_GREAD;
  endif;
end;

-- Stage-1 leaf is known
procedure leaf_found(s: page_t);
begin
  walk[s].leaf := true;
  if AD_UPDATES then
    cas[s].out := true;
    cas[s].owned := true;
    cas[s].r_back := false;
    cas[s].b_back := false;
    cas[s].super := walk[s].tr.super;
    if walk[s].tr.super then
      cas[s].cmp := walk[s].tr.tv;
    else
      cas[s].cmp := walk[s].tr.lv;
    endif;
    cas[s].root := walk[s].tr.root;
    cas[s].marked := false;
    undefine cas[s].mark;
    cas[s].seen := walk[s].seen;
    undefine walk[s].seen;
    undefine walk[s].pend;
    walk[s].st := WK_CAS;
  elsif GSTAGE then
    g_translate(s, 1);
  else
    walk_done(s);
  endif;
end;

procedure walk_begin(s: page_t);
begin
  if GSTAGE then
    g_translate(s, 0);
  elsif TWO_LEVEL & !walk[s].nofill & wcache[s].valid then
    -- The cache is keyed by ASID, so the table may be another root's
    walk[s].tr.root := wcache[s].root;
    walk[s].tr.super := false;
    walk[s].tr.tv := wcache[s].tv;
    issue_leaf(s);
  elsif TWO_LEVEL then
    issue_top(s);
  else
    walk[s].tr.super := false;
    walk[s].tr.tv := mem_top[walk[s].tr.root].ver;
    issue_leaf(s);
  endif;
end;

-- Fence covers a walk's own A/D update. The slice compares as it marks
-- walks (exact false), the ghost check at the leaf size.
function covers_cas(f: core_t; s: page_t; exact: boolean): boolean;
begin
  switch fence[f].kind
  case F_ALL:
    return true;
  case F_ADDR:
    return overlaps(cas[s].super & (FIX_LEAF_SIZE | exact), s, fence[f].page);
  else
    return false;
  endswitch;
end;

-- Fence marks a walk when it enters the slice
procedure mark_walk(s: page_t; f: core_t);
begin
  if walk[s].st = WK_IDLE | walk[s].st = WK_BWAIT | walk[s].marked then
    return;
  endif;
  switch fence[f].kind
  case F_ALL, F_GALL:
    walk[s].marked := true;
  case F_ADDR:
    if walk[s].leaf then
      if overlaps(walk[s].tr.super & FIX_LEAF_SIZE, s, fence[f].page) then
        walk[s].marked := true;
      endif;
    elsif (walk[s].st = WK_TREAD | walk[s].st = WK_LREAD) & FIX_MARK_OUTSTANDING then
      walk[s].pend[fence[f].page] := true;
    endif;
  case F_GADDR:
    if exists t: gpage_t do g_overlaps(s, t, fence[f].gpage) endexists then
      walk[s].marked := true;
    elsif G_JUDGE_AT_RETURN & walk[s].st = WK_GREAD then
      if walk[s].gstart[walk[s].gidx] then
        walk[s].gpend[fence[f].gpage] := true;
      endif;
    endif;
  else
  endswitch;
end;

-- Phase 1 in one slice
procedure slice_fence(slice: slice_t; f: core_t);
var s: page_t;
var hit: boolean;
begin
  if slice >= NP then
    return;
  endif;
  s := slice;

  mark_walk(s, f);
  if cas[s].out & cas[s].owned & !cas[s].marked & covers_cas(f, s, false) then
    cas[s].marked := true;
    cas[s].mark := f;
  endif;

  -- Record the fence against every request in the slice
  if FIX_HELD_REQUESTS then
    for c: core_t do
      if held(slot[c].st) & slot[c].page = s then
        held_record(c, f);
      endif;
    endfor;
  endif;

  if PROBES & FIX_HELD_REQUESTS then
    for c: core_t do
      if probe[c].st = PR_NET & probe[c].page = s then
        probe_record(c, f);
      endif;
    endfor;
  endif;

  -- Clear the arrays
  switch fence[f].kind
  case F_ALL, F_GADDR, F_GALL:
    if filter[s] then
      l2_valid[s] := false;
      undefine l2_tr[s];
      filter[s] := false;
    else
      filter[s] := true;
    endif;
  case F_ADDR:
    if l2_valid[s] then
      if overlaps(l2_tr[s].super, s, fence[f].page) then
        l2_valid[s] := false;
        undefine l2_tr[s];
      endif;
    endif;
  else
  endswitch;

  -- Clear the walk caches. Address fences keep the non-leaf cache.
  if fence[f].kind = F_ALL then
    undefine wcache[s];
    wcache[s].valid := false;
  endif;
  if ntlb[s].valid then
    hit := fence[f].kind = F_GALL;
    if fence[f].kind = F_GADDR then
      if FIX_NTLB_LEAF_SIZE then
        hit := gpte(ntlb[s].gpage) = gpte(fence[f].gpage);
      else
        hit := ntlb[s].gpage = fence[f].gpage;
      endif;
    endif;
    if hit then
      undefine ntlb[s];
      ntlb[s].valid := false;
    endif;
  endif;
end;

-- Phase 2 in one L1
procedure l1_fence(c: core_t; f: core_t);
begin
  if l1_valid[c] then
    if fence[f].kind = F_ADDR then
      if overlaps(l1_tr[c].super, l1_page[c], fence[f].page) then
        l1_valid[c] := false;
      endif;
    elsif fence[f].kind != F_OTHER then
      l1_valid[c] := false;
    endif;
    if !l1_valid[c] then
      undefine l1_page[c];
      undefine l1_tr[c];
    endif;
  endif;

  -- Judge the slot by the page it receives
  if slot[c].st != SL_IDLE then
    switch fence[f].kind
    case F_ADDR:
      slot[c].pend[fence[f].page] := true;
    case F_OTHER:
    else
      slot[c].marked := true;
    endswitch;
  endif;

  -- Judge a probe that is out or answered
  if PROBES & FIX_PROBE_JUDGE & probe[c].st != PR_NONE then
    switch fence[f].kind
    case F_ADDR:
      probe[c].pend[fence[f].page] := true;
    case F_OTHER:
    else
      probe[c].marked := true;
    endswitch;
  endif;
end;

-- Sequencer takes a fence
procedure accept(c: core_t; kind: fence_kind_t; page: page_t; gpage: gpage_t; reuse: boolean);
begin
  fences_left := fences_left - 1;
  fence[c].held := true;
  fence[c].kind := kind;
  if kind = F_ADDR then
    fence[c].page := page;
  else
    undefine fence[c].page;
  endif;
  if kind = F_GADDR then
    fence[c].gpage := gpage;
  else
    undefine fence[c].gpage;
  endif;
  fence[c].reuse := reuse;
  for r: root_t do
    fence[c].snap_top[r] := mem_top[r].ver;
    for p: page_t do
      fence[c].snap_leaf[r][p] := mem_leaf[r][p];
    endfor;
  endfor;
  for g: gpage_t do
    fence[c].snap_g[g] := mem_g[g];
  endfor;
  order[streamed] := c;
  streamed := streamed + 1;

  -- Note every leaf read and A/D write in flight for the ghost checks
  for s: page_t do
    if AD_UPDATES & (walk[s].st = WK_TREAD | walk[s].st = WK_LREAD) then
      walk[s].seen[c] := true;
    endif;
    if cas[s].out then
      cas[s].seen[c] := true;
    endif;
  endfor;
end;

startstate
begin
  for c: core_t do
    ctx[c] := CTX_R0;
    l1_valid[c] := false;
    undefine l1_page[c];
    undefine l1_tr[c];
    undefine slot[c];
    slot[c].st := SL_IDLE;
    slot[c].count := 0;
    undefine hold[c];
    hold[c].st := HR_IDLE;
    undefine probe[c];
    probe[c].st := PR_NONE;
    accepted[c] := 0;
    undefine fence[c];
    fence[c].held := false;
  endfor;
  for s: page_t do
    l2_valid[s] := false;
    undefine l2_tr[s];
    filter[s] := false;
    undefine walk[s];
    walk[s].st := WK_IDLE;
    undefine cas[s];
    cas[s].out := false;
    undefine wcache[s];
    wcache[s].valid := false;
    undefine ntlb[s];
    ntlb[s].valid := false;
  endfor;
  for s: slice_t do
    slice_acked[s] := 0;
    slice_settled[s] := 0;
  endfor;
  undefine order;
  streamed := 0;
  l1_sent := 0;
  for c: core_t do
    l1_acked[c] := 0;
  endfor;
  drained := 0;
  for r: root_t do
    mem_top[r].super := INIT_SUPER;
    mem_top[r].ver := 0;
    need_top[r] := 0;
    need_super[r] := 0;
    for p: page_t do
      mem_leaf[r][p] := 0;
      need_leaf[r][p] := 0;
    endfor;
  endfor;
  for g: gpage_t do
    mem_g[g] := 0;
    need_g[g] := 0;
  endfor;
  bound := 0;
  reuse_done := false;
  fences_left := BUDGET;
end;

-- Cores. A configuration without probes counts each probe cover as hit.
ruleset c: core_t; p: page_t do
  rule "core hits in its L1"
    ctx[c] != CTX_NONE & ready(c) & l1_valid[c] &
    overlaps(l1_tr[c].super, l1_page[c], p)
  ==>
  begin
    cover "core hits while the probe is out" !PROBES | hold[c].st = HR_PROBING;
    check_answer(ctx_root(c), p, l1_tr[c]);
  end;

  rule "core misses and takes the slot"
    ctx[c] != CTX_NONE & slot[c].st = SL_IDLE & ready(c) &
    !(l1_valid[c] & overlaps(l1_tr[c].super, l1_page[c], p))
  ==>
  begin
    cover "core miss takes a slot freed while the probe is out" !PROBES | hold[c].st = HR_PROBING;
    slot[c].opened := TRACK_OPENED & hold[c].st = HR_PROBING;
    accepted[c] := accepted[c] + 1;
    slot[c].page := p;
    slot[c].root := ctx_root(c);
    send(c);
  end;

  -- Write the register over the probing miss if ready opens without a free
  -- slot (FIX_PROBE_OPEN off)
  rule "core misses into the holding register"
    PROBES & ctx[c] != CTX_NONE & slot[c].st != SL_IDLE & ready(c) &
    !(l1_valid[c] & overlaps(l1_tr[c].super, l1_page[c], p))
  ==>
  begin
    accepted[c] := accepted[c] + 1;
    if hold[c].st = HR_IDLE then
      hold[c].st := HR_HELD;
    endif;
    hold[c].page := p;
    hold[c].root := ctx_root(c);
  end;
end;

-- L1 holding register and its probe. FIX_PROBE_HOLD keeps a held miss out
-- of a free slot while its probe is out, where a new request may take it.
ruleset c: core_t do
  rule "L1 sends the held miss as a probe"
    PROBES & hold[c].st = HR_HELD & slot[c].st != SL_IDLE & probe[c].st = PR_NONE
  ==>
  begin
    send_probe(c);
  end;

  rule "held miss takes the free slot"
    PROBES & slot[c].st = SL_IDLE &
    (hold[c].st = HR_HELD | hold[c].st = HR_FALLBACK |
     (!FIX_PROBE_HOLD & hold[c].st = HR_PROBING))
  ==>
  begin
    slot[c].page := hold[c].page;
    slot[c].root := hold[c].root;
    slot[c].opened := false;
    send(c);
    undefine hold[c];
    hold[c].st := HR_IDLE;
  end;

  rule "slice looks the probe up"
    probe[c].st = PR_NET
  ==>
  var s: page_t;
  begin
    s := probe[c].page;
    probe[c].st := PR_RET;
    if !probe[c].req_nofill & l2_valid[s] & !filter[s] then
      probe[c].absent := false;
      probe[c].rsp := l2_tr[s];
    else
      probe[c].absent := true;
    endif;
  end;

  rule "L1 takes the probe answer"
    probe[c].st = PR_RET
  ==>
  var stale: boolean;
  begin
    if hold[c].st != HR_PROBING then
      error "probe answer for a holding register that no longer waits for it";
    endif;
    stale := probe[c].marked;
    if !probe[c].absent then
      for q: page_t do
        if probe[c].pend[q] & overlaps(probe[c].rsp.super, hold[c].page, q) then
          stale := true;
        endif;
      endfor;
    endif;
    if probe[c].absent | stale then
      hold[c].st := HR_FALLBACK;
    else
      check_answer(hold[c].root, hold[c].page, probe[c].rsp);
      accepted[c] := accepted[c] - 1;
      if !probe[c].l1_nofill & ctx[c] != CTX_NONE & ctx_root(c) = hold[c].root then
        l1_valid[c] := true;
        l1_page[c] := hold[c].page;
        l1_tr[c] := probe[c].rsp;
      endif;
      undefine hold[c];
      hold[c].st := HR_IDLE;
    endif;
    if slot[c].st != SL_IDLE then
      slot[c].opened := false;
    endif;
    undefine probe[c];
    probe[c].st := PR_NONE;
  end;
end;

ruleset c: core_t do
  rule "core leaves its address space"
    REUSE & ctx[c] = CTX_R0
  ==>
  begin
    ctx[c] := CTX_NONE;
  end;

  rule "core enters the new address space"
    ctx[c] = CTX_NONE & reuse_done
  ==>
  begin
    ctx[c] := CTX_R1;
  end;
end;

-- L1 miss slot
ruleset c: core_t do
  rule "L1 answers or discards"
    slot[c].st = SL_RET
  ==>
  var restart: boolean;
  begin
    restart := slot[c].marked;
    if !slot[c].bogus then
      for q: page_t do
        if slot[c].pend[q] & overlaps(slot[c].rsp.super, slot[c].page, q) then
          restart := true;
        endif;
      endfor;
    endif;
    if restart then
      undefine slot[c].rsp;
      undefine slot[c].rsp_fill;
      undefine slot[c].bogus;
      if STARVATION then
        if slot[c].count = LIMIT + NC then
          error "slot marked more often than the starvation guard allows";
        endif;
        slot[c].count := slot[c].count + 1;
      endif;
      send(c);
    else
      if slot[c].bogus then
        error "core answered with an abandoned walk";
      endif;
      check_answer(slot[c].root, slot[c].page, slot[c].rsp);
      accepted[c] := accepted[c] - 1;
      if slot[c].rsp_fill & !slot[c].l1_nofill then
        l1_valid[c] := true;
        l1_page[c] := slot[c].page;
        l1_tr[c] := slot[c].rsp;
      endif;
      undefine slot[c];
      slot[c].st := SL_IDLE;
      slot[c].count := 0;
    endif;
  end;
end;

-- Slice lookups, new and replayed
ruleset c: core_t do
  rule "slice looks the request up"
    (slot[c].st = SL_NET | slot[c].st = SL_REPLAY) &
    (slot[c].st = SL_REPLAY | mshr_used(slot[c].page) < NM |
     (!slot[c].req_nofill & l2_valid[slot[c].page] & !filter[slot[c].page]))
  ==>
  var s: page_t;
  begin
    s := slot[c].page;
    if !slot[c].req_nofill & l2_valid[s] & !filter[s] then
      respond(c, l2_tr[s], true);
    elsif !slot[c].req_nofill & has_primary(s) then
      slot[c].st := SL_WAITER;
    else
      slot[c].st := SL_PEND;
    endif;
  end;

  rule "walker takes a waiting miss"
    slot[c].st = SL_PEND & walk[slot[c].page].st = WK_IDLE
  ==>
  var s: page_t;
  begin
    s := slot[c].page;
    slot[c].st := SL_PRIM;
    walk[s].nofill := slot[c].req_nofill;
    walk[s].leaf := false;
    walk[s].marked := false;
    for t: gpage_t do
      walk[s].gstart[t] := false;
      walk[s].gknown[t] := false;
    endfor;
    undefine walk[s].tr;
    walk[s].tr.root := slot[c].root;
    walk_begin(s);
  end;
end;

-- Walker
ruleset s: page_t do
  rule "walker receives the top-level PTE"
    walk[s].st = WK_TREAD
  ==>
  begin
    if walk[s].marked then
      abandon(s);
    elsif walk[s].tr.super then
      if exists q: page_t do walk[s].pend[q] & overlaps(FIX_LEAF_SIZE, s, q) endexists then
        walk[s].marked := true;
        abandon(s);
      else
        leaf_found(s);
      endif;
    else
      if !walk[s].nofill then
        wcache[s].valid := true;
        wcache[s].root := walk[s].tr.root;
        wcache[s].tv := walk[s].tr.tv;
      endif;
      issue_leaf(s);
    endif;
  end;

  rule "walker receives the leaf PTE"
    walk[s].st = WK_LREAD
  ==>
  begin
    if walk[s].marked | walk[s].pend[s] then
      walk[s].marked := true;
      abandon(s);
    else
      leaf_found(s);
    endif;
  end;

  rule "walker receives a G-stage leaf"
    walk[s].st = WK_GREAD
  ==>
  var t: gpage_t;
  begin
    t := walk[s].gidx;
    if G_JUDGE_AT_RETURN then
      if exists g: gpage_t do walk[s].gpend[g] & gpte(g) = gpte(t) endexists then
        walk[s].marked := true;
      endif;
      undefine walk[s].gpend;
    endif;
    if walk[s].marked then
      abandon(s);
    else
      walk[s].gstart[t] := true;
      walk[s].gknown[t] := true;
      if !walk[s].nofill then
        ntlb[s].valid := true;
        ntlb[s].gpage := t;
        ntlb[s].ver := walk[s].tr.gv[t];
      endif;
      g_next(s, t);
    endif;
  end;

  rule "memory returns the AtomicCompare read data"
    cas[s].out & !cas[s].r_back
  ==>
  begin
    cas[s].r_back := true;
    cas[s].ok := pte_ver(cas[s].root, cas[s].super, s) = cas[s].cmp &
                 (!cas[s].super | mem_top[cas[s].root].super);
    if cas[s].owned then
      if walk[s].st != WK_CAS then
        error "AtomicCompare data for a walk that is not waiting";
      endif;
      if cas[s].ok then
        walk_done(s);
      elsif walk[s].marked then
        abandon(s);
      elsif walk[s].tr.super then
        walk[s].leaf := false;
        issue_top(s);
      else
        walk[s].leaf := false;
        issue_leaf(s);
      endif;
    endif;
    if cas[s].b_back then
      retire_cas(s);
    endif;
  end;

  rule "memory returns the AtomicCompare write response"
    cas[s].out & !cas[s].b_back
  ==>
  begin
    cas[s].b_back := true;
    if cas[s].r_back then
      retire_cas(s);
    endif;
  end;

  rule "walk completion enters the pipeline"
    walk[s].st = WK_DONE
  ==>
  var fill: boolean;
  begin
    if !has_primary(s) then
      error "walk completion without a primary request";
    endif;

    for prim: core_t do
      if slot[prim].st = SL_PRIM & slot[prim].page = s then
        -- Judge the request's fence records at the leaf size
        fill := !walk[s].nofill & !slot[prim].req_nofill;
        if walk[s].has then
          for q: page_t do
            if slot[prim].req_stale[q] & overlaps(walk[s].tr.super, s, q) then
              fill := false;
            endif;
          endfor;
        endif;

        if walk[s].marked then
          if FIX_ABANDON & !walk[s].has then
            slot[prim].st := SL_REPLAY;
          elsif walk[s].has then
            respond(prim, walk[s].tr, false);
          else
            respond_abandoned(prim);
          endif;
        elsif !fill then
          respond(prim, walk[s].tr, false);
        else
          l2_valid[s] := true;
          l2_tr[s] := walk[s].tr;
          respond(prim, walk[s].tr, true);
        endif;
      endif;
    endfor;
    for k: core_t do
      if slot[k].st = SL_WAITER & slot[k].page = s then
        slot[k].st := SL_REPLAY;
      endif;
    endfor;
    release_walk(s);
  end;

  rule "sweep clears the set and retires the filter entry"
    filter[s]
  ==>
  begin
    l2_valid[s] := false;
    undefine l2_tr[s];
    filter[s] := false;
  end;
end;

-- Second agent edits PTEs of the bound page tables
ruleset p: page_t do
  rule "second agent remaps a 4 KiB page"
    EDITS & !mem_top[bound].super & mem_leaf[bound][p] = 0 & (p = 0 | !EDIT_ONE_PAGE)
  ==>
  begin
    mem_leaf[bound][p] := 1;
  end;
end;

rule "second agent remaps the superpage"
  EDITS & mem_top[bound].super & mem_top[bound].ver = 0
==>
begin
  mem_top[bound].ver := 1;
end;

rule "second agent splits or merges the superpage"
  TOP_EDITS & mem_top[bound].ver = 0
==>
begin
  mem_top[bound].super := !mem_top[bound].super;
  mem_top[bound].ver := 1;
end;

ruleset g: gpage_t do
  rule "hypervisor remaps a guest-physical page"
    G_EDITS & gpte(g) = g & mem_g[g] = 0
  ==>
  begin
    mem_g[g] := 1;
  end;
end;

-- Fence channels
ruleset c: core_t; p: page_t do
  rule "core issues an address fence"
    FENCE_ADDR & !fence[c].held & !starving() & fences_left > 0
  ==>
  begin
    accept(c, F_ADDR, p, 0, false);
  end;
end;

ruleset c: core_t; g: gpage_t do
  rule "core issues an address HFENCE.GVMA"
    FENCE_GADDR & !fence[c].held & !starving() & fences_left > 0
  ==>
  begin
    accept(c, F_GADDR, 0, g, false);
  end;
end;

ruleset c: core_t do
  rule "core issues a fence of all addresses"
    FENCE_ALL & !fence[c].held & !starving() & fences_left > 0
  ==>
  begin
    accept(c, F_ALL, 0, 0, false);
  end;

  rule "core issues a fence of another address space"
    FENCE_OTHER & !fence[c].held & !starving() & fences_left > 0
  ==>
  begin
    accept(c, F_OTHER, 0, 0, false);
  end;

  rule "core issues an HFENCE.GVMA of the VMID"
    FENCE_GALL & !fence[c].held & !starving() & fences_left > 0
  ==>
  begin
    accept(c, F_GALL, 0, 0, false);
  end;

  rule "core recycles the ASID and fences it"
    REUSE & !fence[c].held & !starving() & fences_left > 0 & bound = 0 &
    forall k: core_t do ctx[k] != CTX_R0 endforall
  ==>
  begin
    bound := 1;
    accept(c, F_ALL, 0, 0, true);
  end;
end;

-- Phase 1
ruleset s: slice_t do
  rule "slice runs the next fence operation"
    slice_acked[s] < streamed
  ==>
  begin
    slice_fence(s, order[slice_acked[s]]);
    slice_acked[s] := slice_acked[s] + 1;

    -- Settle at once where no A/D write can be outstanding
    if !AD_UPDATES then
      slice_settled[s] := slice_acked[s];
    endif;
  end;

  rule "slice settles the next fence"
    AD_UPDATES & slice_settled[s] < slice_acked[s] &
    (s >= NP | !(cas[s].out & cas[s].marked & cas[s].mark = order[slice_settled[s]]))
  ==>
  begin
    slice_settled[s] := slice_settled[s] + 1;
  end;
end;

-- Phase 2
rule "sequencer sends the next fence to the L1s"
  l1_sent < streamed & forall s: slice_t do slice_acked[s] > l1_sent endforall
==>
begin
  l1_sent := l1_sent + 1;
end;

ruleset c: core_t do
  rule "L1 applies the next fence"
    l1_acked[c] < l1_sent
  ==>
  begin
    l1_fence(c, order[l1_acked[c]]);
    l1_acked[c] := l1_acked[c] + 1;
  end;
end;

-- Phase 3
rule "cores finish the next drain"
  drained < l1_sent &
  forall c: core_t do l1_acked[c] > drained endforall
==>
begin
  drained := drained + 1;
end;

rule "sequencer answers the oldest fence"
  streamed > 0 & drained > 0 &
  forall s: slice_t do slice_settled[s] > 0 endforall
==>
var f: core_t;
begin
  f := order[0];

  -- Raise the bar for every translation the fence covered
  for r: root_t do
    switch fence[f].kind
    case F_ALL:
      if need_top[r] < fence[f].snap_top[r] then
        need_top[r] := fence[f].snap_top[r];
      endif;
      for p: page_t do
        if need_leaf[r][p] < fence[f].snap_leaf[r][p] then
          need_leaf[r][p] := fence[f].snap_leaf[r][p];
        endif;
      endfor;
    case F_ADDR:
      if need_super[r] < fence[f].snap_top[r] then
        need_super[r] := fence[f].snap_top[r];
      endif;
      if need_leaf[r][fence[f].page] < fence[f].snap_leaf[r][fence[f].page] then
        need_leaf[r][fence[f].page] := fence[f].snap_leaf[r][fence[f].page];
      endif;
    else
    endswitch;
  endfor;
  for g: gpage_t do
    if (fence[f].kind = F_GALL | (fence[f].kind = F_GADDR & gpte(fence[f].gpage) = g)) &
       need_g[g] < fence[f].snap_g[g] then
      need_g[g] := fence[f].snap_g[g];
    endif;
  endfor;
  if fence[f].reuse then
    reuse_done := true;
  endif;

  -- Check that no A/D write of a covered leaf read before the fence is still on its way
  for s: page_t do
    if cas[s].out & !cas[s].b_back & cas[s].seen[f] & covers_cas(f, s, true) then
      error "A/D write from a walk older than the fence lands after done";
    endif;
    if cas[s].out then
      cas[s].seen[f] := false;
    endif;
    if AD_UPDATES & (walk[s].st = WK_TREAD | walk[s].st = WK_LREAD) then
      walk[s].seen[f] := false;
    endif;
    if cas[s].out & cas[s].marked & cas[s].mark = f then
      cas[s].marked := false;
      undefine cas[s].mark;
    endif;
  endfor;

  -- Pop the stream
  for i: count_t do
    if i + 1 < streamed then
      order[i] := order[i + 1];
    else
      undefine order[i];
    endif;
  endfor;
  streamed := streamed - 1;
  for s: slice_t do
    slice_acked[s] := slice_acked[s] - 1;
    slice_settled[s] := slice_settled[s] - 1;
  endfor;
  l1_sent := l1_sent - 1;
  for c: core_t do
    l1_acked[c] := l1_acked[c] - 1;
  endfor;
  drained := drained - 1;
  undefine fence[f];
  fence[f].held := false;
end;

-- Ownership and order
invariant "every accepted request waits in exactly one place until answered"
  forall c: core_t do
    accepted[c] = (slot[c].st = SL_IDLE ? 0 : 1) + (hold[c].st = HR_IDLE ? 0 : 1)
  endforall;

invariant "every slot request is held in exactly one place"
  forall s: page_t do
    (walk[s].st = WK_IDLE | walk[s].st = WK_BWAIT) = !has_primary(s)
  endforall;

invariant "MSHR count within its size"
  forall s: page_t do mshr_used(s) <= NM endforall;

invariant "acknowledgements never pass the stream"
  l1_sent <= streamed &
  drained <= l1_sent &
  forall s: slice_t do slice_settled[s] <= slice_acked[s] & slice_acked[s] <= streamed endforall &
  forall c: core_t do l1_acked[c] <= l1_sent endforall;

invariant "stream holds exactly the held fences"
  forall c: core_t do
    fence[c].held = exists i: count_t do i < streamed & order[i] = c endexists
  endforall;

-- Progress
liveness "every held fence can complete"
  forall c: core_t do !fence[c].held endforall;

liveness "every miss slot and held miss can answer its core"
  forall c: core_t do slot[c].st = SL_IDLE & hold[c].st = HR_IDLE endforall;

-- Probe answers beside a request taken under the probe
cover "probe answer from the L2 beside a request taken under the probe"
  !TRACK_OPENED | exists c: core_t do
    probe[c].st = PR_RET & !probe[c].absent & slot[c].st != SL_IDLE & slot[c].opened
  endexists;

cover "absent probe answer beside a request taken under the probe"
  !TRACK_OPENED | exists c: core_t do
    probe[c].st = PR_RET & probe[c].absent & slot[c].st != SL_IDLE & slot[c].opened
  endexists;
