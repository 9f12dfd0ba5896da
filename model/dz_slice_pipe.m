-- Desenzano-TLB slice pipeline, cycle by cycle

-- The fence head register holds the next fence step ahead of stage A. Stage A
-- arbitrates and reads the set, stage B compares ways and reads the valid bits
-- with bypass from stage C, stage C writes valid bits, the SRAM and the
-- superpage flops.
-- SWEEP_COMPARE_AT_C selects where a sweep read compares its ways with the
-- filter (false compares in stage B, true in stage C).
-- FILL_BYPASS selects whether a fill in stage B sees the fill in stage C.
-- FENCE_BYPASS selects whether a page fence in stage B sees the fill in stage C.
-- FENCE_READ_IN_WRITE lets a page fence read its set in a fill's write cycle,
-- where the single-port macros return the words of the set being written.
-- MARKS_AFTER_STEP marks walks one cycle after the fence step enters stage A.
-- WAIT_LIMIT bounds the write cycles that the head register waits out.
-- A side step is a single-page fence of a page that hashes to another slice.
-- SIDE_EPOCH_AFTER counts the side step in the answer epoch of the lookup
-- that shares its cycle, SIDE_ANSWER_AFTER sends that lookup's answer after
-- the step's acknowledgement, and SIDE_WITH_COMPLETION lets a walk
-- completion share the step's cycle instead of a lookup.
const
  NSET: 2;
  NWAY: 2;
  NSP: 2;
  NASID: 2;
  NF: 2;
  SUPERPAGES: true;
  PAGE_FENCES: true;
  SIDE_FENCES: true;
  RANGE_FENCES: true;
  SPACE_FENCES: true;
  SWEEP_COMPARE_AT_C: true;
  FILL_BYPASS: true;
  FENCE_BYPASS: true;
  FENCE_READ_IN_WRITE: false;
  MARKS_AFTER_STEP: false;
  WAIT_LIMIT: 2;
  SIDE_EPOCH_AFTER: false;
  SIDE_ANSWER_AFTER: false;
  SIDE_WITH_COMPLETION: false;

type
  set_t: 0..NSET-1;
  way_t: 0..NWAY-1;
  entry_t: 0..NSP-1;
  asid_t: 0..NASID-1;
  fence_n_t: 0..NF;
  lap_t: 0..NSET;
  wait_t: 0..3;

  way_rec_t: record
    valid: boolean;
    asid: asid_t;
    stale: fence_n_t;
  end;

  op_kind_t: enum {OP_NONE, OP_LOOKUP, OP_FILL, OP_FENCE, OP_SWEEP};

  -- Single page of this slice (reads its set), single page of another
  -- slice (side step), range over every set, address space (sweep)
  fence_kind_t: enum {FK_PAGE, FK_SIDE, FK_RANGE, FK_SPACE};

  -- A side step rides in the register of the operation that shares its
  -- cycle (step, step_asid), or of an empty one
  op_t: record
    kind: op_kind_t;
    fence: fence_kind_t;
    set: set_t;
    read_set: set_t;
    asid: asid_t;
    super: boolean;
    seen: fence_n_t;
    stale: fence_n_t;
    hit: boolean;
    way: way_t;
    super_hit: boolean;
    entry: entry_t;
    wipe: array [way_t] of boolean;
    step: boolean;
    step_asid: asid_t;
  end;

  head_t: record
    valid: boolean;
    fence: fence_kind_t;
    set: set_t;
    asid: asid_t;
  end;

  walk_state_t: enum {WK_IDLE, WK_BUSY, WK_DONE};

  walk_t: record
    st: walk_state_t;
    super: boolean;
    set: set_t;
    asid: asid_t;
    marked: boolean;
    stale: fence_n_t;
  end;

  filter_t: record
    active: boolean;
    asid: asid_t;
    start: set_t;
    swept: lap_t;
  end;

var
  ways: array [set_t] of array [way_t] of way_rec_t;
  supers: array [entry_t] of way_rec_t;
  head: head_t;
  late_mark: head_t;
  stage_a: op_t;
  stage_b: op_t;
  stage_c: op_t;
  walk: walk_t;
  filter: filter_t;
  issue_ptr: set_t;
  done_ptr: set_t;
  fences: fence_n_t;
  acks: fence_n_t;
  head_waits: wait_t;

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

-- A page fence names one set, ranges and address-space fences every set.
-- A fence of another slice's page covers no 4 KiB entry here.
function fence_covers(f: fence_kind_t; fset: set_t; fasid: asid_t;
                      s: set_t; a: asid_t): boolean;
begin
  return f != FK_SIDE & a = fasid & (f != FK_PAGE | s = fset);
end;

-- The superpage covers every page of its ASID, in this slice and the others
function covers_fill(f: head_t; o: op_t): boolean;
begin
  if o.super then
    return o.asid = f.asid;
  endif;
  return fence_covers(f.fence, f.set, f.asid, o.set, o.asid);
end;

function covers_walk(f: head_t): boolean;
begin
  if walk.super then
    return walk.asid = f.asid;
  endif;
  return fence_covers(f.fence, f.set, f.asid, walk.set, walk.asid);
end;

-- A 4 KiB fill in stage B writes the macros in the next cycle
function write_cycle_next(): boolean;
begin
  return stage_b.kind = OP_FILL & !stage_b.super;
end;

function reads_set(o: op_t): boolean;
begin
  return o.kind = OP_LOOKUP | (o.kind = OP_FILL & !o.super) | o.kind = OP_SWEEP |
    (o.kind = OP_FENCE & o.fence = FK_PAGE & !FENCE_READ_IN_WRITE);
end;

-- ASID of a fence in stage C that clears the superpage array
function clears_supers(o: op_t): boolean;
begin
  return o.kind = OP_FENCE | o.step;
end;

function clear_asid(o: op_t): asid_t;
begin
  if o.step then
    return o.step_asid;
  endif;
  return o.asid;
end;

procedure clear_op(var o: op_t);
begin
  undefine o;
  o.kind := OP_NONE;
  o.step := false;
end;

procedure clear_way(s: set_t; w: way_t);
begin
  ways[s][w].valid := false;
  undefine ways[s][w].asid;
  ways[s][w].stale := 0;
end;

procedure clear_super(e: entry_t);
begin
  supers[e].valid := false;
  undefine supers[e].asid;
  supers[e].stale := 0;
end;

-- Stage C: writes
-- Every fence clears the superpage entries of its ASID by match in stage C.
-- The match reads the flops before this cycle's fill writes them, so a fill
-- that shares the fence's stage is not cleared.
procedure stage_c_write();
begin
  if clears_supers(stage_c) then
    for e: entry_t do
      if supers[e].valid & supers[e].asid = clear_asid(stage_c) then
        clear_super(e);
      endif;
    endfor;
  endif;

  switch stage_c.kind
  case OP_FILL:
    if stage_c.super then
      supers[stage_c.entry].valid := true;
      supers[stage_c.entry].asid := stage_c.asid;
      supers[stage_c.entry].stale := stage_c.stale;
    else
      ways[stage_c.set][stage_c.way].valid := true;
      ways[stage_c.set][stage_c.way].asid := stage_c.asid;
      ways[stage_c.set][stage_c.way].stale := stage_c.stale;
    endif;
  case OP_FENCE:
    switch stage_c.fence
    case FK_SPACE:
      if filter.active then
        for s: set_t do
          for w: way_t do
            clear_way(s, w);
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
    case FK_RANGE:
      for s: set_t do
        for w: way_t do
          clear_way(s, w);
        endfor;
      endfor;
    case FK_PAGE:
      for w: way_t do
        if stage_c.wipe[w] then
          clear_way(stage_c.set, w);
        endif;
      endfor;
    else
    endswitch;
  case OP_SWEEP:
    if stage_c.set != done_ptr then
      error "sweep reads completed out of order";
    endif;
    for w: way_t do
      if SWEEP_COMPARE_AT_C then
        if filter.active & ways[stage_c.set][w].valid &
            ways[stage_c.set][w].asid = filter.asid then
          clear_way(stage_c.set, w);
        endif;
      elsif stage_c.wipe[w] then
        clear_way(stage_c.set, w);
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

-- Answer epoch against the acknowledgements sent before the answer
procedure check_epoch(o: op_t);
begin
  if o.seen != acks then
    error "answer epoch differs from the acknowledgements sent before the answer";
  endif;
end;

-- Stage C: answers and acknowledgements, in pipeline order
-- Every lookup answers here, a miss with the MSHR's answer or, for a probe,
-- with an absent answer, so every lookup's epoch is checked.
procedure stage_c_answer();
var blocked: boolean;
begin
  if stage_c.step & SIDE_ANSWER_AFTER then
    acks := acks + 1;
  endif;

  if stage_c.kind = OP_LOOKUP then
    check_epoch(stage_c);
    blocked := filter.active & filter.asid = stage_c.asid &
      !swept_for_filter(stage_c.set);
    if !blocked & stage_c.hit then
      if ways[stage_c.set][stage_c.way].stale != 0 &
          ways[stage_c.set][stage_c.way].stale <= stage_c.seen then
        error "lookup younger than a fence hit a translation the fence covered";
      endif;
    endif;
    if !blocked & stage_c.super_hit then
      if supers[stage_c.entry].stale != 0 &
          supers[stage_c.entry].stale <= stage_c.seen then
        error "lookup younger than a fence hit a translation the fence covered";
      endif;
    endif;
  elsif stage_c.kind = OP_FILL then
    check_epoch(stage_c);
  endif;

  if stage_c.kind = OP_FENCE | (stage_c.step & !SIDE_ANSWER_AFTER) then
    acks := acks + 1;
  endif;
end;

-- Stage C clears seen by stage B in this cycle
function cleared_by_c(s: set_t; w: way_t; valid_now: boolean;
                      asid_now: asid_t): boolean;
begin
  if stage_c.kind = OP_FENCE then
    switch stage_c.fence
    case FK_PAGE:
      return stage_c.set = s & stage_c.wipe[w];
    case FK_RANGE:
      return true;
    case FK_SPACE:
      return filter.active;
    else
      return false;
    endswitch;
  endif;
  if stage_c.kind = OP_SWEEP & stage_c.set = s & valid_now then
    if SWEEP_COMPARE_AT_C then
      return filter.active & asid_now = filter.asid;
    else
      return stage_c.wipe[w];
    endif;
  endif;
  return false;
end;

-- Stage B: superpage array search, seeing stage C writes by bypass
procedure stage_b_supers();
var found: boolean;
var valid_now: boolean;
var asid_now: asid_t;
begin
  found := false;
  for e: entry_t do
    valid_now := supers[e].valid;
    if valid_now then
      asid_now := supers[e].asid;
    endif;
    if valid_now & clears_supers(stage_c) then
      if asid_now = clear_asid(stage_c) then
        valid_now := false;
      endif;
    endif;
    if stage_c.kind = OP_FILL & stage_c.super & stage_c.entry = e &
        (stage_b.kind = OP_LOOKUP | FILL_BYPASS) then
      valid_now := true;
      asid_now := stage_c.asid;
    endif;
    if !found & valid_now & asid_now = stage_b.asid then
      found := true;
      if stage_b.kind = OP_LOOKUP then
        stage_b.super_hit := true;
      endif;
      stage_b.entry := e;
    endif;
  endfor;

  -- Fill takes the matching entry, else an invalid entry, else entry 0
  if stage_b.kind = OP_FILL & !found then
    stage_b.entry := 0;
    for e: entry_t do
      valid_now := supers[e].valid;
      if stage_c.kind = OP_FILL & stage_c.super & stage_c.entry = e & FILL_BYPASS then
        valid_now := true;
      endif;
      if !found & !valid_now then
        found := true;
        stage_b.entry := e;
      endif;
    endfor;
  endif;
end;

-- Stage B: compare ways, seeing stage C writes by bypass
procedure stage_b_compare();
var found: boolean;
var valid_now: boolean;
var tag_now: boolean;
var asid_now: asid_t;
begin
  if stage_b.kind = OP_LOOKUP | (stage_b.kind = OP_FILL & stage_b.super) then
    stage_b_supers();
  endif;

  found := false;
  if stage_b.kind = OP_LOOKUP | (stage_b.kind = OP_FILL & !stage_b.super) then
    for w: way_t do
      valid_now := ways[stage_b.set][w].valid;
      if valid_now then
        asid_now := ways[stage_b.set][w].asid;
      endif;

      -- Bypass of this cycle's stage C writes to the same set
      if cleared_by_c(stage_b.set, w, valid_now, asid_now) then
        valid_now := false;
      endif;
      if stage_c.kind = OP_FILL & !stage_c.super & stage_c.set = stage_b.set &
          stage_c.way = w & (stage_b.kind = OP_LOOKUP | FILL_BYPASS) then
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
        if stage_c.kind = OP_FILL & !stage_c.super & stage_c.set = stage_b.set &
            stage_c.way = w & FILL_BYPASS then
          valid_now := true;
        endif;
        if !found & !valid_now then
          found := true;
          stage_b.way := w;
        endif;
      endfor;
    endif;
  endif;

  -- A page fence compares the words it read with its own set's valid bits
  -- The words come from read_set, which differs from set only when the fence
  -- read in a fill's write cycle. A word of an invalid way there is taken as
  -- a mismatch.
  if stage_b.kind = OP_FENCE & stage_b.fence = FK_PAGE then
    for w: way_t do
      valid_now := ways[stage_b.set][w].valid;
      tag_now := valid_now & ways[stage_b.read_set][w].valid;
      if tag_now then
        asid_now := ways[stage_b.read_set][w].asid;
      endif;
      if cleared_by_c(stage_b.set, w, tag_now, asid_now) then
        valid_now := false;
      endif;
      if stage_c.kind = OP_FILL & !stage_c.super & stage_c.set = stage_b.set &
          stage_c.way = w & FENCE_BYPASS then
        valid_now := true;
        tag_now := true;
        asid_now := stage_c.asid;
      endif;
      stage_b.wipe[w] := valid_now & tag_now & asid_now = stage_b.asid;
    endfor;
  endif;

  if stage_b.kind = OP_SWEEP & !SWEEP_COMPARE_AT_C then
    for w: way_t do
      stage_b.wipe[w] := filter.active & ways[stage_b.set][w].valid &
        ways[stage_b.set][w].asid = filter.asid;
    endfor;
  endif;
end;

-- Walk marks of a fence
procedure mark_walk(f: head_t);
begin
  if walk.st != WK_IDLE then
    if covers_walk(f) then
      walk.marked := true;
    endif;
  endif;
end;

-- Fence step enters stage A: count and the record of what it covers
-- The stale numbers are the model's record only. Ways, superpage entries,
-- the fills ahead of the step or beside it and the walk running at the step
-- hold translations that the fence covers.
procedure fence_record(f: head_t);
begin
  fences := fences + 1;
  for s: set_t do
    for w: way_t do
      if ways[s][w].valid & ways[s][w].stale = 0 &
          fence_covers(f.fence, f.set, f.asid, s, ways[s][w].asid) then
        ways[s][w].stale := fences;
      endif;
    endfor;
  endfor;
  for e: entry_t do
    if supers[e].valid & supers[e].stale = 0 & supers[e].asid = f.asid then
      supers[e].stale := fences;
    endif;
  endfor;
  if stage_a.kind = OP_FILL & stage_a.stale = 0 then
    if covers_fill(f, stage_a) then
      stage_a.stale := fences;
    endif;
  endif;
  if stage_b.kind = OP_FILL & stage_b.stale = 0 then
    if covers_fill(f, stage_b) then
      stage_b.stale := fences;
    endif;
  endif;
  if stage_c.kind = OP_FILL & stage_c.stale = 0 then
    if covers_fill(f, stage_c) then
      stage_c.stale := fences;
    endif;
  endif;
  if walk.st != WK_IDLE & walk.stale = 0 then
    if covers_walk(f) then
      walk.stale := fences;
    endif;
  endif;
end;

-- Walk marks of the step, now or one cycle later
procedure fence_marks(f: head_t);
begin
  if MARKS_AFTER_STEP then
    late_mark := f;
  else
    mark_walk(f);
  endif;
end;

-- Head register empties once its step has entered
procedure head_taken();
begin
  undefine head;
  head.valid := false;
  head_waits := 0;
end;

-- New operation into stage A, with a side step in its cycle when step is set
-- The operation is ordered before the side step. The completion of a walk
-- that the step covers was built before the fence, and the walker presents
-- the mark from its register, so a completion taken in the step's cycle is
-- not marked by it (SIDE_WITH_COMPLETION only).
procedure enter(kind: op_kind_t; set: set_t; asid: asid_t; step: boolean);
var side: head_t;
begin
  clear_op(stage_a);
  if step then
    side := head;
    head_taken();
    if SIDE_EPOCH_AFTER then
      fence_record(side);
    endif;
  endif;

  switch kind
  case OP_LOOKUP:
    stage_a.kind := OP_LOOKUP;
    stage_a.set := set;
    stage_a.asid := asid;
    stage_a.seen := fences;
    stage_a.hit := false;
    stage_a.super_hit := false;
  case OP_FILL:
    if !walk.marked then
      stage_a.kind := OP_FILL;
      stage_a.super := walk.super;
      if !walk.super then
        stage_a.set := walk.set;
      endif;
      stage_a.asid := walk.asid;
      stage_a.stale := walk.stale;
      stage_a.seen := fences;
      stage_a.hit := false;
    endif;
    undefine walk;
    walk.st := WK_IDLE;
  case OP_FENCE:
    fence_record(head);
    fence_marks(head);
    stage_a.kind := OP_FENCE;
    stage_a.fence := head.fence;
    stage_a.asid := head.asid;
    if head.fence = FK_PAGE then
      stage_a.set := head.set;
      -- The macros take the write address in a fill's write cycle
      if stage_c.kind = OP_FILL & !stage_c.super then
        stage_a.read_set := stage_c.set;
      else
        stage_a.read_set := head.set;
      endif;
    endif;
    head_taken();
  case OP_SWEEP:
    stage_a.kind := OP_SWEEP;
    stage_a.set := issue_ptr;
    issue_ptr := next_set(issue_ptr);
  else
  endswitch;

  if step then
    if !SIDE_EPOCH_AFTER then
      fence_record(side);
    endif;
    fence_marks(side);
    stage_a.step := true;
    stage_a.step_asid := side.asid;
  endif;
end;

-- One clock cycle
procedure clock(kind: op_kind_t; set: set_t; asid: asid_t; step: boolean);
var pending: head_t;
begin
  stage_c_answer();
  stage_b_compare();
  stage_c_write();
  stage_c := stage_b;
  stage_b := stage_a;
  pending := late_mark;
  undefine late_mark;
  late_mark.valid := false;
  enter(kind, set, asid, step);
  -- Marks one cycle late miss a completion that enters in this cycle
  if pending.valid then
    mark_walk(pending);
  endif;
end;

startstate
begin
  for s: set_t do
    for w: way_t do
      clear_way(s, w);
    endfor;
  endfor;
  for e: entry_t do
    clear_super(e);
  endfor;
  undefine head;
  head.valid := false;
  undefine late_mark;
  late_mark.valid := false;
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
  acks := 0;
  head_waits := 0;
end;

-- Walker, outside the pipeline
ruleset s: set_t; a: asid_t do
  rule "walk of a 4 KiB page starts"
    walk.st = WK_IDLE
  ==>
  begin
    walk.st := WK_BUSY;
    walk.super := false;
    walk.set := s;
    walk.asid := a;
    walk.marked := false;
    walk.stale := 0;
  end;
end;

ruleset a: asid_t do
  rule "walk of a superpage starts"
    SUPERPAGES & walk.st = WK_IDLE
  ==>
  begin
    walk.st := WK_BUSY;
    walk.super := true;
    walk.asid := a;
    walk.marked := false;
    walk.stale := 0;
  end;
end;

rule "walk ends"
  walk.st = WK_BUSY
==>
begin
  walk.st := WK_DONE;
end;

-- Fence queue head into the head register, at a clock edge
ruleset s: set_t; a: asid_t do
  rule "page fence reaches the head register"
    PAGE_FENCES & !head.valid & fences < NF
  ==>
  begin
    head.valid := true;
    head.fence := FK_PAGE;
    head.set := s;
    head.asid := a;
  end;
end;

ruleset a: asid_t do
  rule "page fence of another slice reaches the head register"
    SIDE_FENCES & !head.valid & fences < NF
  ==>
  begin
    head.valid := true;
    head.fence := FK_SIDE;
    head.asid := a;
  end;

  rule "range fence reaches the head register"
    RANGE_FENCES & !head.valid & fences < NF
  ==>
  begin
    head.valid := true;
    head.fence := FK_RANGE;
    head.asid := a;
  end;

  rule "address-space fence reaches the head register"
    SPACE_FENCES & !head.valid & fences < NF
  ==>
  begin
    head.valid := true;
    head.fence := FK_SPACE;
    head.asid := a;
  end;
end;

-- Clock cycles, one per operation entering stage A. The arbiter never
-- issues a set read into the cycle where a 4 KiB fill writes. A valid head
-- register has top priority, and nothing else enters while it waits, except
-- that one lookup may share the cycle of a side step. A fence that reads no
-- set may enter in a write cycle or wait.
rule "fence step enters"
  head.valid & head.fence != FK_SIDE &
  (head.fence != FK_PAGE | FENCE_READ_IN_WRITE | !write_cycle_next())
==>
begin
  clock(OP_FENCE, 0, 0, false);
end;

rule "side step enters alone"
  head.valid & head.fence = FK_SIDE
==>
begin
  clock(OP_NONE, 0, 0, true);
end;

ruleset s: set_t; a: asid_t do
  rule "side step enters with a lookup"
    head.valid & head.fence = FK_SIDE & !write_cycle_next()
  ==>
  begin
    clock(OP_LOOKUP, s, a, true);
  end;

  rule "lookup enters"
    !head.valid & !write_cycle_next()
  ==>
  begin
    clock(OP_LOOKUP, s, a, false);
  end;
end;

rule "side step enters with a walk completion"
  SIDE_WITH_COMPLETION & head.valid & head.fence = FK_SIDE & walk.st = WK_DONE &
  (walk.super | !write_cycle_next())
==>
begin
  clock(OP_FILL, 0, 0, true);
end;

-- A superpage completion reads no set, so it may enter in a write cycle
rule "walk completion enters"
  !head.valid & walk.st = WK_DONE & (walk.super | !write_cycle_next())
==>
begin
  clock(OP_FILL, 0, 0, false);
end;

rule "sweep read enters"
  !head.valid & filter.active & !write_cycle_next()
==>
begin
  clock(OP_SWEEP, 0, 0, false);
end;

rule "bubble"
  true
==>
begin
  -- Count the write cycles that hold the head register
  if head.valid & write_cycle_next() then
    head_waits := head_waits + 1;
  endif;
  clock(OP_NONE, 0, 0, false);
end;

invariant "no set read in a fill write cycle"
  !(reads_set(stage_a) & stage_c.kind = OP_FILL & !stage_c.super);

invariant "no translation held twice in a set"
  forall s: set_t do
    forall w: way_t do
      forall v: way_t do
        w = v | !ways[s][w].valid | !ways[s][v].valid |
        ways[s][w].asid != ways[s][v].asid
      endforall
    endforall
  endforall;

invariant "no translation held twice in the superpage array"
  forall e: entry_t do
    forall f: entry_t do
      e = f | !supers[e].valid | !supers[f].valid | supers[e].asid != supers[f].asid
    endforall
  endforall;

invariant "head register waits out at most WAIT_LIMIT write cycles"
  head_waits <= WAIT_LIMIT;

invariant "sweep pointers agree when idle"
  (stage_a.kind = OP_SWEEP | stage_b.kind = OP_SWEEP | stage_c.kind = OP_SWEEP) |
  issue_ptr = done_ptr;
