-- Desenzano-TLB slice pipeline, cycle by cycle

-- Stage A arbitrates and reads the set, stage B compares ways and reads the
-- valid bits with bypass from stage C, stage C writes valid bits and the SRAM.
-- SWEEP_COMPARE_AT_C selects where a sweep read compares its ways with the
-- filter (false compares in stage B, true in stage C).
-- FILL_BYPASS selects whether a fill in stage B sees the fill in stage C.
const
  NSET: 2;
  NWAY: 2;
  NASID: 2;
  NF: 2;
  SWEEP_COMPARE_AT_C: true;
  FILL_BYPASS: true;

type
  set_t: 0..NSET-1;
  way_t: 0..NWAY-1;
  asid_t: 0..NASID-1;
  fence_n_t: 0..NF;
  lap_t: 0..NSET;

  way_rec_t: record
    valid: boolean;
    asid: asid_t;
    stale: fence_n_t;
  end;

  op_kind_t: enum {OP_NONE, OP_LOOKUP, OP_FILL, OP_FENCE, OP_SWEEP};

  op_t: record
    kind: op_kind_t;
    set: set_t;
    asid: asid_t;
    seen: fence_n_t;
    stale: fence_n_t;
    all: boolean;
    hit: boolean;
    way: way_t;
    wipe: array [way_t] of boolean;
  end;

  walk_state_t: enum {WK_IDLE, WK_BUSY, WK_DONE};

  walk_t: record
    st: walk_state_t;
    set: set_t;
    asid: asid_t;
    marked: boolean;
  end;

  filter_t: record
    active: boolean;
    asid: asid_t;
    start: set_t;
    swept: lap_t;
  end;

var
  ways: array [set_t] of array [way_t] of way_rec_t;
  stage_a: op_t;
  stage_b: op_t;
  stage_c: op_t;
  walk: walk_t;
  filter: filter_t;
  issue_ptr: set_t;
  done_ptr: set_t;
  fences: fence_n_t;

-- Helpers
function next_set(s: set_t): set_t;
begin
  if s = NSET - 1 then
    return 0;
  endif;
  return s + 1;
end;

function swept_for_filter(s: set_t): boolean;
var p: set_t;
begin
  p := filter.start;
  for i: lap_t do
    if i < filter.swept then
      if p = s then
        return true;
      endif;
      p := next_set(p);
    endif;
  endfor;
  return false;
end;

function reads_set(k: op_kind_t): boolean;
begin
  return k = OP_LOOKUP | k = OP_FILL | k = OP_SWEEP;
end;

procedure clear_op(var o: op_t);
begin
  undefine o;
  o.kind := OP_NONE;
end;

-- Stage C: writes
procedure stage_c_write();
begin
  switch stage_c.kind
  case OP_FILL:
    ways[stage_c.set][stage_c.way].valid := true;
    ways[stage_c.set][stage_c.way].asid := stage_c.asid;
    ways[stage_c.set][stage_c.way].stale := stage_c.stale;
  case OP_FENCE:
    if stage_c.all then
      if filter.active then
        for s: set_t do
          for w: way_t do
            ways[s][w].valid := false;
            undefine ways[s][w].asid;
            ways[s][w].stale := 0;
          endfor;
        endfor;
        undefine filter;
        filter.active := false;
      else
        filter.active := true;
        filter.asid := stage_c.asid;
        filter.start := done_ptr;
        filter.swept := 0;
      endif;
    else
      for w: way_t do
        ways[stage_c.set][w].valid := false;
        undefine ways[stage_c.set][w].asid;
        ways[stage_c.set][w].stale := 0;
      endfor;
    endif;
  case OP_SWEEP:
    if stage_c.set != done_ptr then
      error "sweep reads completed out of order";
    endif;
    for w: way_t do
      if SWEEP_COMPARE_AT_C then
        if filter.active & ways[stage_c.set][w].valid &
            ways[stage_c.set][w].asid = filter.asid then
          ways[stage_c.set][w].valid := false;
          undefine ways[stage_c.set][w].asid;
          ways[stage_c.set][w].stale := 0;
        endif;
      elsif stage_c.wipe[w] then
        ways[stage_c.set][w].valid := false;
        undefine ways[stage_c.set][w].asid;
        ways[stage_c.set][w].stale := 0;
      endif;
    endfor;
    done_ptr := next_set(done_ptr);
    if filter.active then
      filter.swept := filter.swept + 1;
      if filter.swept = NSET then
        undefine filter;
        filter.active := false;
      endif;
    endif;
  else
  endswitch;
end;

-- Stage C: lookup answer with the filter check
procedure stage_c_answer();
begin
  if stage_c.kind = OP_LOOKUP & stage_c.hit then
    if filter.active & filter.asid = stage_c.asid &
        !swept_for_filter(stage_c.set) then
      return;
    endif;
    if ways[stage_c.set][stage_c.way].stale != 0 &
        ways[stage_c.set][stage_c.way].stale <= stage_c.seen then
      error "lookup younger than a fence hit a translation the fence covered";
    endif;
  endif;
end;

-- Stage B: compare ways, seeing stage C writes by bypass
procedure stage_b_compare();
var found: boolean;
var valid_now: boolean;
var asid_now: asid_t;
begin
  found := false;
  if stage_b.kind = OP_LOOKUP | stage_b.kind = OP_FILL then
    for w: way_t do
      valid_now := ways[stage_b.set][w].valid;
      if valid_now then
        asid_now := ways[stage_b.set][w].asid;
      endif;

      -- Bypass of this cycle's stage C writes to the same set
      if stage_c.kind = OP_FENCE & !stage_c.all & stage_c.set = stage_b.set then
        valid_now := false;
      endif;
      if stage_c.kind = OP_SWEEP & stage_c.set = stage_b.set & valid_now &
          ((SWEEP_COMPARE_AT_C & filter.active & asid_now = filter.asid) |
           (!SWEEP_COMPARE_AT_C & stage_c.wipe[w])) then
        valid_now := false;
      endif;
      if stage_c.kind = OP_FENCE & stage_c.all & filter.active then
        valid_now := false;
      endif;
      if stage_c.kind = OP_FILL & stage_c.set = stage_b.set & stage_c.way = w &
          (stage_b.kind = OP_LOOKUP | FILL_BYPASS) then
        valid_now := true;
        asid_now := stage_c.asid;
      endif;

      if !found & valid_now & asid_now = stage_b.asid then
        found := true;
        stage_b.hit := true;
        stage_b.way := w;
      endif;
    endfor;

    -- Fill takes the matching way, else an invalid way, else way 0
    if stage_b.kind = OP_FILL & !found then
      stage_b.way := 0;
      for w: way_t do
        valid_now := ways[stage_b.set][w].valid;
        if stage_c.kind = OP_FILL & stage_c.set = stage_b.set & stage_c.way = w &
            FILL_BYPASS then
          valid_now := true;
        endif;
        if !found & !valid_now then
          found := true;
          stage_b.way := w;
        endif;
      endfor;
    endif;
  endif;

  if stage_b.kind = OP_SWEEP & !SWEEP_COMPARE_AT_C then
    for w: way_t do
      stage_b.wipe[w] := filter.active & ways[stage_b.set][w].valid &
        ways[stage_b.set][w].asid = filter.asid;
    endfor;
  endif;
end;

-- Fence entry marks walks and the older fills in stages B and C
procedure fence_enters(all: boolean; set: set_t; asid: asid_t);
begin
  fences := fences + 1;
  for s: set_t do
    for w: way_t do
      if ways[s][w].valid & ways[s][w].asid = asid & (all | s = set) &
          ways[s][w].stale = 0 then
        ways[s][w].stale := fences;
      endif;
    endfor;
  endfor;
  if stage_b.kind = OP_FILL & stage_b.asid = asid & (all | stage_b.set = set) &
      stage_b.stale = 0 then
    stage_b.stale := fences;
  endif;
  if stage_c.kind = OP_FILL & stage_c.asid = asid & (all | stage_c.set = set) &
      stage_c.stale = 0 then
    stage_c.stale := fences;
  endif;
  -- An address fence marks a walk by its leaf, which is the walk's set here
  if walk.st != WK_IDLE & walk.asid = asid & (all | walk.set = set) then
    walk.marked := true;
  endif;
end;

-- New operation into stage A
procedure enter(kind: op_kind_t; set: set_t; asid: asid_t; all: boolean);
begin
  clear_op(stage_a);
  switch kind
  case OP_LOOKUP:
    stage_a.kind := OP_LOOKUP;
    stage_a.set := set;
    stage_a.asid := asid;
    stage_a.seen := fences;
    stage_a.hit := false;
  case OP_FILL:
    if !walk.marked then
      stage_a.kind := OP_FILL;
      stage_a.set := walk.set;
      stage_a.asid := walk.asid;
      stage_a.stale := 0;
      stage_a.hit := false;
    endif;
    undefine walk;
    walk.st := WK_IDLE;
  case OP_FENCE:
    fence_enters(all, set, asid);
    stage_a.kind := OP_FENCE;
    stage_a.all := all;
    stage_a.asid := asid;
    if !all then
      stage_a.set := set;
    endif;
  case OP_SWEEP:
    stage_a.kind := OP_SWEEP;
    stage_a.set := issue_ptr;
    issue_ptr := next_set(issue_ptr);
  else
  endswitch;
end;

-- One clock cycle
procedure clock(kind: op_kind_t; set: set_t; asid: asid_t; all: boolean);
begin
  stage_c_answer();
  stage_b_compare();
  stage_c_write();
  stage_c := stage_b;
  stage_b := stage_a;
  enter(kind, set, asid, all);
end;

startstate
begin
  for s: set_t do
    for w: way_t do
      ways[s][w].valid := false;
      undefine ways[s][w].asid;
      ways[s][w].stale := 0;
    endfor;
  endfor;
  clear_op(stage_a);
  clear_op(stage_b);
  clear_op(stage_c);
  undefine walk;
  walk.st := WK_IDLE;
  undefine filter;
  filter.active := false;
  issue_ptr := 0;
  done_ptr := 0;
  fences := 0;
end;

-- Walker, outside the pipeline
ruleset s: set_t; a: asid_t do
  rule "walk starts"
    walk.st = WK_IDLE
  ==>
  begin
    walk.st := WK_BUSY;
    walk.set := s;
    walk.asid := a;
    walk.marked := false;
  end;
end;

rule "walk ends"
  walk.st = WK_BUSY
==>
begin
  walk.st := WK_DONE;
end;

-- Clock cycles, one per operation entering stage A. The arbiter never
-- issues a set read into the cycle where a fill writes.
ruleset s: set_t; a: asid_t do
  rule "lookup enters"
    stage_b.kind != OP_FILL
  ==>
  begin
    clock(OP_LOOKUP, s, a, false);
  end;

  rule "address fence enters"
    fences < NF
  ==>
  begin
    clock(OP_FENCE, s, a, false);
  end;
end;

ruleset a: asid_t do
  rule "ASID-wide fence enters"
    fences < NF
  ==>
  begin
    clock(OP_FENCE, 0, a, true);
  end;
end;

rule "walk completion enters"
  walk.st = WK_DONE & stage_b.kind != OP_FILL
==>
begin
  clock(OP_FILL, 0, 0, false);
end;

rule "sweep read enters"
  filter.active & stage_b.kind != OP_FILL
==>
begin
  clock(OP_SWEEP, 0, 0, false);
end;

rule "bubble"
  true
==>
begin
  clock(OP_NONE, 0, 0, false);
end;

invariant "no set read in a fill write cycle"
  !(reads_set(stage_a.kind) & stage_c.kind = OP_FILL);

invariant "no translation held twice in a set"
  forall s: set_t do
    forall w: way_t do
      forall v: way_t do
        w = v | !ways[s][w].valid | !ways[s][v].valid |
        ways[s][w].asid != ways[s][v].asid
      endforall
    endforall
  endforall;

invariant "sweep pointers agree when idle"
  (stage_a.kind = OP_SWEEP | stage_b.kind = OP_SWEEP | stage_c.kind = OP_SWEEP) |
  issue_ptr = done_ptr;
