// Live fence run reports, included in tb_top

// Response bound of the interface specification, section Response time under fences
localparam int BOUND_QUEUE = 9;
localparam int BOUND_WALK_ACCESSES = 35 + 4;
localparam int BOUND_ACCESS_OVERHEAD = 4;

// Refill window in requests, and how far below the level before the fence it may end
localparam int REFILL_WINDOW = 50;
localparam int REFILL_TOLERANCE_PCT = 5;

// Fences issued together, measured as one event
typedef struct {
  int kind;
  int spaces;
  longint unsigned issue;
  longint unsigned done;
} live_group_t;

// One working-set request of the load, for the refill measurement
typedef struct {
  longint unsigned accept;
  bit l2_hit;
} live_sample_t;

live_group_t live_groups[$];
longint unsigned live_stop_cycle = 0;
live_sample_t live_samples_of[2][$];

// Starvation guard seen at the fence ports. The specification keeps s_fence_ready low only while
// the core's own fence is pending or while the guard holds fences off, so a core with none of its
// own fences in the block that sees ready low is held by the guard, whether it presents a fence or
// not. The cycle after a done pulse is left out, as in the guard spans of the fence tests. Every
// core is watched in every cycle, so the guard is seen whenever at least one core has no fence
// pending, also while the test presents none.
span_t live_guard_spans[$];
bit live_guard_on = 1'b0;
longint unsigned live_guard_cycles = 0;
longint unsigned live_guard_watched = 0;
int live_guard_own[MAX_CORES];
longint unsigned live_guard_last_done[MAX_CORES];

always @(posedge clk) begin
  if (rst) begin
    for (int c = 0; c < MAX_CORES; c++) begin
      live_guard_own[c] = 0;
      live_guard_last_done[c] = cycle;
    end
  end else begin
    bit watched;
    bit held;
    watched = 1'b0;
    held = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (live_guard_own[c] == 0 && cycle > live_guard_last_done[c] + 1) begin
        watched = 1'b1;
        if (!s_fence_ready[c]) held = 1'b1;
      end
    end
    if (live_guard_on) begin
      live_guard_cycles++;
      if (watched) live_guard_watched++;
      if (held) begin
        if (live_guard_spans.size() > 0 && live_guard_spans[$].last + 1 == cycle)
          live_guard_spans[$].last = cycle;
        else live_guard_spans.push_back('{first: cycle, last: cycle});
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (s_fence_valid[c] && s_fence_ready[c]) live_guard_own[c]++;
      if (s_fence_done[c]) begin
        live_guard_own[c]--;
        live_guard_last_done[c] = cycle;
      end
    end
  end
end

// Start the guard watch and the group log of a run
function automatic void live_report_start();
  guard_spans.delete();
  live_guard_spans.delete();
  live_guard_cycles = 0;
  live_guard_watched = 0;
  live_guard_on = 1'b1;
  live_groups.delete();
  live_stop_cycle = 0;
endfunction

// List every guard episode, then the totals. The guard spans of the fence tests, which count only
// cycles in which a core presents a fence, must lie inside the episodes.
function automatic void live_guard_report();
  longint unsigned total = 0;
  longint unsigned longest = 0;
  longint unsigned presented = 0;
  int outside = 0;
  foreach (live_guard_spans[i]) begin
    longint unsigned length = live_guard_spans[i].last - live_guard_spans[i].first + 1;
    total += length;
    if (length > longest) longest = length;
    $display("[%0d] guard_episode: first %0d last %0d cycles %0d", cycle,
             live_guard_spans[i].first, live_guard_spans[i].last, length);
  end
  foreach (guard_spans[i]) begin
    bit covered = 1'b0;
    presented += guard_spans[i].last - guard_spans[i].first + 1;
    foreach (live_guard_spans[j])
    if (live_guard_spans[j].first <= guard_spans[i].first &&
          live_guard_spans[j].last >= guard_spans[i].last)
      covered = 1'b1;
    if (!covered) outside++;
  end
  $display(
      "[%0d] fence_guard: %0d episodes, %0d cycles in total, longest %0d, %0d cycles with a fence presented, seen at the fence ports of cores with no fence pending in %0d of %0d cycles",
      cycle, live_guard_spans.size(), total, longest, presented, live_guard_watched,
      live_guard_cycles);
  check(outside == 0, $sformatf(
        "fence_live: every cycle in which a presented fence was held lies in a guard episode (%0d spans outside)",
        outside
        ));
endfunction

// Bound on a request's response time under fences: (R + 1) * Q * W cycles, with
// R = (STARVE_LIMIT + NUM_CORES + 1)^2 - 1 restarts, Q = 9 and W = (35 + 4) * (L + 4), where L is
// the memory's longest read latency
function automatic longint unsigned response_bound(int latency_max);
  longint unsigned restarts = longint'(GUARD_RESTARTS + NUM_CORES + 1) *
      longint'(GUARD_RESTARTS + NUM_CORES + 1) - 1;
  longint unsigned walk = longint'(BOUND_WALK_ACCESSES) * longint'(latency_max + BOUND_ACCESS_OVERHEAD);
  return (restarts + 1) * BOUND_QUEUE * walk;
endfunction

// Longest read latency the memory models were given
function automatic int live_latency_max();
  int worst = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  if (axi_cfg[s].r_latency_max > worst) worst = axi_cfg[s].r_latency_max;
  return worst;
endfunction

function automatic string req_space(req_rec_t r);
  if (r.virt)
    return $sformatf(
        "V=1 ASID %0d VMID %0d",
        (r.ctx.vsatp >> `DZ_ATP_ASID_LO) & 64'hffff,
        (r.ctx.hgatp >> `DZ_ATP_VMID_LO) & 64'h3fff
    );
  return $sformatf("V=0 ASID %0d", (r.ctx.satp >> `DZ_ATP_ASID_LO) & 64'hffff);
endfunction

function automatic string req_page_class(int id);
  if (!live_meta.exists(id)) return "a probe of a remapped page";
  if (live_meta[id].cold) return "a cold page";
  return "a working-set page";
endfunction

// Longest response time of the run, an open request counted up to now, against the bound
function automatic void live_response_report();
  int latency_max = live_latency_max();
  longint unsigned bound = response_bound(latency_max);
  longint unsigned longest = 0;
  int worst = -1;
  bit worst_open = 1'b0;
  string open_note = "";
  string side;
  foreach (reqs[id]) begin
    longint unsigned time_taken;
    if (!reqs[id].accepted) continue;
    time_taken = (reqs[id].answered ? reqs[id].rsp_cycle : cycle) - reqs[id].accept_cycle;
    if (worst < 0 || time_taken > longest) begin
      longest = time_taken;
      worst = id;
      worst_open = !reqs[id].answered;
    end
  end
  if (worst < 0) begin
    check(1'b0, "fence_live: no request was accepted");
    return;
  end
  if (worst_open) open_note = " and still open";
  side = reqs[worst].side == SIDE_D ? "D" : "I";
  $display(
      "[%0d] response_time: longest %0d cycles%s, request %0d core %0d %s side va %h %s on %s, accepted %0d; bound %0d cycles for restart limit %0d, %0d cores and memory latency %0d",
      cycle, longest, open_note, worst, reqs[worst].core, side, reqs[worst].va, req_space(
      reqs[worst]), req_page_class(worst), reqs[worst].accept_cycle, bound, GUARD_RESTARTS,
      NUM_CORES, latency_max);
  check(!worst_open && longest <= bound, $sformatf(
        "fence_live: longest response %0d cycles%s within the bound of %0d cycles",
        longest,
        open_note,
        bound
        ));
endfunction

// Remember fences issued together, with the address spaces they make cold
function automatic void live_group_record(int kind, int ids[$]);
  live_group_t group;
  group.kind   = kind;
  group.spaces = 0;
  group.issue  = 0;
  group.done   = 0;
  foreach (ids[i]) begin
    fence_rec_t rec = fences[ids[i]];
    group.spaces |= 1 << live_fence_space[ids[i]];
    if (group.issue == 0 || rec.present_cycle < group.issue) group.issue = rec.present_cycle;
    if (rec.done_cycle > group.done) group.done = rec.done_cycle;
  end
  live_groups.push_back(group);
endfunction

// L2 hit as the load report counts it: answered, not in the cycle after acceptance, no walk
function automatic bit live_l2_hit(int id);
  return reqs.exists(id) && reqs[id].answered && latency(id) > 1 && !live_walked(id);
endfunction

// Working-set requests of one address space in acceptance order
function automatic void live_samples(int space);
  live_sample_t samples[$];
  foreach (live_measured[i]) begin
    int id = live_measured[i];
    live_sample_t sample;
    if (!reqs.exists(id) || !reqs[id].answered) continue;
    if (live_meta[id].cold || live_meta[id].space != space) continue;
    sample.accept = reqs[id].accept_cycle;
    sample.l2_hit = live_l2_hit(id);
    samples.push_back(sample);
  end
  samples.sort() with (item.accept);
  live_samples_of[space] = samples;
endfunction

// Refill time of one address space after a group of fences. The level before the group is the
// share of L2 hits among the last REFILL_WINDOW working-set requests of that space accepted before
// its first fence was presented. Windows of REFILL_WINDOW consecutive requests accepted after its
// last done pulse are then taken in order, and the refill time is the first request's acceptance
// minus that done cycle, for the first window whose L2-hit share is no more than
// REFILL_TOLERANCE_PCT points below the level before. Only windows whose first request is accepted
// before the next group is presented (or the load stops) count, though a window may run on past
// that point. Without one the refill is not back, and the time to the next group is printed as a
// lower bound. Returns the refill time, or -1 when not back.
function automatic longint live_refill(live_group_t group, int space, longint unsigned next_issue,
                                       output int before_hits, output int before_count);
  live_sample_t samples[$] = live_samples_of[space];
  int first_after = -1;
  int last_before = -1;
  int hits = 0;
  before_hits  = 0;
  before_count = 0;
  foreach (samples[i]) begin
    if (samples[i].accept < group.issue) last_before = i;
    if (first_after < 0 && samples[i].accept > group.done) first_after = i;
  end
  for (int i = last_before; i >= 0 && before_count < REFILL_WINDOW; i--) begin
    before_count++;
    if (samples[i].l2_hit) before_hits++;
  end
  if (first_after < 0 || before_count < REFILL_WINDOW) return -1;

  // Slide the window over the requests after done
  for (int i = first_after; i < samples.size(); i++) begin
    int start = i - REFILL_WINDOW + 1;
    if (samples[i].l2_hit) hits++;
    if (start > first_after && samples[start-1].l2_hit) hits--;
    if (start >= first_after && samples[start].accept >= next_issue) break;
    if (start >= first_after &&
        100 * hits + REFILL_TOLERANCE_PCT * REFILL_WINDOW >= 100 * before_hits)
      return longint'(samples[start].accept - group.done);
  end
  return -1;
endfunction

function automatic string live_space_name(int space);
  if (space == LS_GUEST) return "guest";
  return "host";
endfunction

// List the refill time after every group of one kind, then the median and the maximum
function automatic void live_refill_report(int kind, string mode);
  string name = {live_kind_name(kind), mode};
  int refill_figures[$];
  int not_back = 0;
  int no_sample = 0;
  for (int space = 0; space < 2; space++) live_samples(space);
  foreach (live_groups[g]) begin
    longint unsigned next_issue = g + 1 < live_groups.size() ? live_groups[g+1].issue :
        live_stop_cycle;
    if (live_groups[g].kind != kind) continue;
    for (int space = 0; space < 2; space++) begin
      int before_hits;
      int before_count;
      longint refill;
      if ((live_groups[g].spaces & (1 << space)) == 0) continue;
      refill = live_refill(live_groups[g], space, next_issue, before_hits, before_count);
      if (before_count < REFILL_WINDOW) begin
        no_sample++;
        $display(
            "[%0d] refill_group: %s %s issue %0d done %0d no sample, %0d requests before the fence",
            cycle, name, live_space_name(space), live_groups[g].issue, live_groups[g].done,
            before_count);
      end else if (refill < 0) begin
        not_back++;
        $display(
            "[%0d] refill_group: %s %s issue %0d done %0d before %0d of %0d not back by %0d, at least %0d",
            cycle, name, live_space_name(space), live_groups[g].issue, live_groups[g].done,
            before_hits, before_count, next_issue, next_issue - live_groups[g].done);
      end else begin
        refill_figures.push_back(int'(refill));
        $display(
            "[%0d] refill_group: %s %s issue %0d done %0d before %0d of %0d back at %0d refill %0d",
            cycle, name, live_space_name(space), live_groups[g].issue, live_groups[g].done,
            before_hits, before_count, live_groups[g].done + refill, refill);
      end
    end
  end
  $display(
      "[%0d] refill: %s: %0d back, median %0d max %0d cycles, %0d not back before the next fence, %0d without a sample",
      cycle, name, refill_figures.size(), percentile(refill_figures, 50), percentile(
      refill_figures, 100), not_back, no_sample);
endfunction

// L2-hit latency of the stated load from presentation, split by the kind of the last fence group
// presented before each request was accepted. The specification's 14 cycles (interface
// specification, section Latency) are checked for the load without fences and after single-address
// SFENCE.VMA and HFENCE.VVMA, which cost the load about one page each. After an HFENCE.GVMA or a
// wide fence the working set must be walked again, so the figure is reported beside the refill time
// that explains it. The specification states the 14 cycles for all sixteen ports, so a build with
// fewer cores reports the figure without checking it.
function automatic void live_l2_by_kind();
  int l2_latency[LK_KINDS+1][$];
  int l2_ids[LK_KINDS+1][$];
  int requests[LK_KINDS+1];
  int next_group = 0;
  int ordered[$];
  for (int k = 0; k <= LK_KINDS; k++) requests[k] = 0;
  foreach (live_measured[i]) ordered.push_back(live_measured[i]);
  ordered = ordered.find(id) with (reqs.exists(id) && reqs[id].answered && live_meta[id].warm);
  ordered.sort() with (reqs[item].accept_cycle);
  foreach (ordered[i]) begin
    int id = ordered[i];
    int kind;
    while (next_group < live_groups.size() &&
           live_groups[next_group].issue <= reqs[id].accept_cycle)
    next_group++;
    kind = next_group == 0 ? LK_KINDS : live_groups[next_group-1].kind;
    requests[kind]++;
    if (latency(id) > 1 && !live_walked(id)) begin
      l2_latency[kind].push_back(present_latency(id));
      l2_ids[kind].push_back(id);
    end
  end
  for (int k = 0; k <= LK_KINDS; k++) begin
    string after = "no_fence_yet";
    string target = "none";
    bit checked = (k == LK_KINDS || k == LK_SINGLE) && (NUM_CORES == 8);
    if (k < LK_KINDS) after = live_kind_name(k);
    if (checked) target = "14";
    if (requests[k] == 0) continue;
    $display(
        "[%0d] fence_live: stated load after %s: %0d requests, %0d L2 hits with latency median %0d p99 %0d max %0d, target %s",
        cycle, after, requests[k], l2_latency[k].size(), percentile(l2_latency[k], 50), percentile(
        l2_latency[k], 99), percentile(l2_latency[k], 100), target);
    latency_compare({"fence_live: L2 hits of the stated load after ", after}, l2_ids[k]);
    if (checked)
      measure({"l2_hit_latency_p99_after_", after}, percentile(l2_latency[k], 99), 14, "cycles");
  end
endfunction
