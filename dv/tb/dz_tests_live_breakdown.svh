// L2-hit latency breakdown of the live runs, included in tb_top

// Latency above which an L2 hit is broken down
localparam int BREAKDOWN_ABOVE = 14;

// Segments of one L2 hit, in the order the request passes them
localparam int SEG_HOLD = 0;
localparam int SEG_SLOT = 1;
localparam int SEG_RESTART = 2;
localparam int SEG_INGRESS = 3;
localparam int SEG_RETRY = 4;
localparam int SEG_PIPE = 5;
localparam int SEG_RETURN = 6;
localparam int SEG_ANSWER = 7;
localparam int SEG_RESPOND = 8;
localparam int SEGMENTS = 9;

// Occupants of the miss slots that a held request waits behind
localparam int OCC_COLD = 0;
localparam int OCC_FENCED = 1;
localparam int OCC_OTHER_WALK = 2;
localparam int OCC_PROBE = 3;
localparam int OCC_HIT = 4;
localparam int OCC_UNKNOWN = 5;
localparam int OCCUPANTS = 6;

// Time after the last group of fences, in buckets
localparam int BUCKETS = 12;

function automatic string seg_name(int s);
  case (s)
    SEG_HOLD: return "holding_register";
    SEG_SLOT: return "slot_to_send";
    SEG_RESTART: return "l1_restart";
    SEG_INGRESS: return "ingress_wait";
    SEG_RETRY: return "slice_retry";
    SEG_PIPE: return "slice_pipeline_mshr";
    SEG_RETURN: return "return_path";
    SEG_ANSWER: return "l1_answer";
    default: return "response_register";
  endcase
endfunction

function automatic string occupant_name(int o);
  case (o)
    OCC_COLD: return "walk_of_cold_page";
    OCC_FENCED: return "walk_of_fenced_page";
    OCC_OTHER_WALK: return "walk_of_other_page";
    OCC_PROBE: return "probe_of_remapped_page";
    OCC_HIT: return "l2_hit";
    default: return "unknown";
  endcase
endfunction

function automatic string took_name(int code);
  case (code)
    dz_hit_probe_pkg::TOOK_REQUEST: return "request";
    dz_hit_probe_pkg::TOOK_FENCE: return "fence";
    dz_hit_probe_pkg::TOOK_FILL: return "fill";
    dz_hit_probe_pkg::TOOK_REPLAY: return "replay";
    dz_hit_probe_pkg::TOOK_SWEEP: return "sweep";
    dz_hit_probe_pkg::TOOK_WRITE: return "write_cycle";
    default: return "nothing";
  endcase
endfunction

function automatic int bucket_of(longint offset);
  if (offset < 100) return int'(offset / 10);
  if (offset < 200) return 10;
  return 11;
endfunction

function automatic string bucket_name(int b);
  if (b < 10) return $sformatf("%0d-%0d", 10 * b, 10 * b + 9);
  if (b == 10) return "100-199";
  return "200+";
endfunction

// Miss-slot life of an answered request, found by port, tag and response cycle
function automatic bit hit_episode(int id, output dz_hit_probe_pkg::episode_t e);
  longint k = dz_hit_probe_pkg::key(2 * reqs[id].core + reqs[id].side, reqs[id].tag,
                                    longint'(reqs[id].rsp_cycle));
  if (!dz_hit_probe_pkg::episode_at.exists(k)) return 1'b0;
  e = dz_hit_probe_pkg::episodes[dz_hit_probe_pkg::episode_at[k]];
  return 1'b1;
endfunction

function automatic void hit_segments(int id, dz_hit_probe_pkg::episode_t e, output int seg[SEGMENTS]);
  seg[SEG_HOLD] = int'(e.alloc - longint'(reqs[id].accept_cycle));
  seg[SEG_SLOT] = int'(e.first_send - e.alloc);
  seg[SEG_RESTART] = int'(e.last_send - e.first_send);
  seg[SEG_INGRESS] = int'(e.side.take_first - e.last_send);
  seg[SEG_RETRY] = int'(e.side.take_last - e.side.take_first);
  seg[SEG_PIPE] = int'(e.side.slice_return - e.side.take_last);
  seg[SEG_RETURN] = int'(e.l1_return - e.side.slice_return);
  seg[SEG_ANSWER] = int'(e.answer - e.l1_return);
  seg[SEG_RESPOND] = int'(longint'(reqs[id].rsp_cycle) - e.answer);
endfunction

// Request that a closed miss-slot life answered
function automatic int hit_request_of(dz_hit_probe_pkg::episode_t e, ref int by_key[longint]);
  longint k = dz_hit_probe_pkg::key(e.port, e.tag, e.response);
  return by_key.exists(k) ? by_key[k] : -1;
endfunction

// What a slot occupant was doing, judged from its own request
function automatic int occupant_class(int id, ref longint unsigned fenced_at[int][$]);
  int index;
  if (id < 0 || !reqs.exists(id)) return OCC_UNKNOWN;
  if (!live_meta.exists(id)) return OCC_PROBE;
  if (live_meta[id].cold) return live_walked(id) ? OCC_COLD : OCC_HIT;
  if (!live_walked(id)) return OCC_HIT;
  index = live_meta[id].space * LIVE_PAGES_MAX + live_meta[id].page;
  if (fenced_at.exists(index))
    foreach (fenced_at[index][i]) if (fenced_at[index][i] <= reqs[id].rsp_cycle) return OCC_FENCED;
  return OCC_OTHER_WALK;
endfunction

// Break the L2 hits of the stated load down by where their cycles went
function automatic void live_hit_breakdown();
  int ordered[$];
  int kind_of[int];
  int hits[$];
  int base[SEGMENTS];
  int by_key[longint];
  longint unsigned fenced_at[int][$];
  int next_group = 0;
  int missing = 0;

  // Index answered requests by port, tag and response cycle
  foreach (reqs[id])
  if (reqs[id].answered) by_key[dz_hit_probe_pkg::key(2 * reqs[id].core + reqs[id].side,
                                                      reqs[id].tag, longint'(reqs[id].rsp_cycle))] = id;

  // Note the acceptance cycle of every fence of a working-set page
  foreach (live_fence_page[fid])
  if (live_fence_page[fid] >= 0 && fences.exists(fid) && fences[fid].accepted)
    fenced_at[live_fence_space[fid]*LIVE_PAGES_MAX+live_fence_page[fid]].push_back(
        fences[fid].accept_cycle);

  // Take the L2 hits of the stated load with the kind of the last fence group before each
  foreach (live_measured[i]) ordered.push_back(live_measured[i]);
  ordered = ordered.find(id) with (reqs.exists(id) && reqs[id].answered && live_meta[id].warm);
  ordered.sort() with (reqs[item].accept_cycle);
  foreach (ordered[i]) begin
    int id = ordered[i];
    dz_hit_probe_pkg::episode_t e;
    while (next_group < live_groups.size() && live_groups[next_group].issue <= reqs[id].accept_cycle)
      next_group++;
    if (latency(id) <= 1 || live_walked(id)) continue;
    if (!hit_episode(id, e)) begin
      missing++;
      continue;
    end
    kind_of[id] = next_group == 0 ? LK_KINDS : live_groups[next_group-1].kind;
    hits.push_back(id);
  end
  $display("[%0d] hit_breakdown: %0d L2 hits followed, %0d without a miss-slot record, %0d probe mismatches",
           cycle, hits.size(), missing, dz_hit_probe_pkg::mismatches);

  // Count the fence steps each slice took between a group's first presentation and its last done
  begin
    int steps[$];
    int longest[$];
    int groups = 0;
    foreach (live_groups[g]) begin
      if (live_groups[g].done == 0 || cycle - live_groups[g].issue >= dz_hit_probe_pkg::RING) continue;
      groups++;
      for (int s = 0; s < NUM_SLICES && s < dz_hit_probe_pkg::SLICES; s++) begin
        int count = 0;
        int run = 0;
        int run_max = 0;
        for (longint unsigned c = live_groups[g].issue; c <= live_groups[g].done; c++) begin
          if (dz_hit_probe_pkg::took[s][c%dz_hit_probe_pkg::RING] == dz_hit_probe_pkg::TOOK_FENCE) begin
            count++;
            run++;
            if (run > run_max) run_max = run;
          end else begin
            run = 0;
          end
        end
        steps.push_back(count);
        longest.push_back(run_max);
      end
    end
    $display(
        "[%0d] hit_fence_steps: %0d groups, fence steps per slice and group median %0d max %0d, longest run of back-to-back fence steps median %0d max %0d",
        cycle, groups, percentile(steps, 50), percentile(steps, 100), percentile(longest, 50),
        percentile(longest, 100));
  end

  // Take each segment's unloaded length as its minimum over every L2 hit
  for (int s = 0; s < SEGMENTS; s++) base[s] = 1 << 30;
  foreach (hits[i]) begin
    int seg[SEGMENTS];
    dz_hit_probe_pkg::episode_t e;
    void'(hit_episode(hits[i], e));
    hit_segments(hits[i], e, seg);
    for (int s = 0; s < SEGMENTS; s++) if (seg[s] < base[s]) base[s] = seg[s];
  end
  begin
    string line = "";
    int total = 0;
    for (int s = 0; s < SEGMENTS; s++) begin
      line = {line, $sformatf(" %s %0d", seg_name(s), base[s])};
      total += base[s];
    end
    $display("[%0d] hit_breakdown: unloaded segments%s, total %0d", cycle, line, total);
  end

  // Break the slow hits down, one kind of last fence at a time
  for (int k = 0; k <= LK_KINDS; k++) begin
    string after = k < LK_KINDS ? live_kind_name(k) : "no_fence_yet";
    int count = 0;
    int slow = 0;
    int main_cause[SEGMENTS];
    int excess_count[SEGMENTS];
    int excess_cycles[SEGMENTS];
    int occupants[OCCUPANTS];
    int held = 0;
    int took_cycles[dz_hit_probe_pkg::TOOK_KINDS];
    int from_walk = 0;
    int with_retry = 0;
    int restarted = 0;
    int fence_restarted = 0;
    int slow_in[BUCKETS];
    int all_in[BUCKETS];
    int slow_before_done = 0;
    int present_waited = 0;
    int present_wait_max = 0;
    int own_page_fenced = 0;
    int any_present_waited = 0;
    int hidden_slow = 0;
    for (int s = 0; s < SEGMENTS; s++) begin
      main_cause[s] = 0;
      excess_count[s] = 0;
      excess_cycles[s] = 0;
    end
    for (int o = 0; o < OCCUPANTS; o++) occupants[o] = 0;
    for (int c = 0; c < dz_hit_probe_pkg::TOOK_KINDS; c++) took_cycles[c] = 0;
    for (int b = 0; b < BUCKETS; b++) begin
      slow_in[b] = 0;
      all_in[b]  = 0;
    end

    foreach (hits[i]) begin
      int id = hits[i];
      int seg[SEGMENTS];
      int worst = 0;
      int group = -1;
      longint offset;
      longint pkey;
      dz_hit_probe_pkg::episode_t e;
      if (kind_of[id] != k) continue;
      count++;
      void'(hit_episode(id, e));
      for (int g = 0; g < live_groups.size(); g++)
      if (live_groups[g].issue <= reqs[id].accept_cycle) group = g;
      offset = group < 0 ? 0 : longint'(reqs[id].accept_cycle) - longint'(live_groups[group].issue);
      if (group >= 0) all_in[bucket_of(offset)]++;
      pkey = dz_hit_probe_pkg::key(2 * reqs[id].core + reqs[id].side, reqs[id].tag,
                                   longint'(reqs[id].accept_cycle));

      // Compare the wait the probe saw at the L1 port with the core model's record
      check(dz_hit_probe_pkg::present_wait.exists(pkey) &&
                dz_hit_probe_pkg::present_wait[pkey] == accept_wait(id), $sformatf(
            "hit_probe: request %0d waited %0d cycles for acceptance at its L1 port as the probe saw it",
            id, accept_wait(id)));
      if (dz_hit_probe_pkg::present_wait.exists(pkey) && dz_hit_probe_pkg::present_wait[pkey] > 0) begin
        any_present_waited++;
        if (latency(id) <= BREAKDOWN_ABOVE &&
            latency(id) + dz_hit_probe_pkg::present_wait[pkey] > BREAKDOWN_ABOVE)
          hidden_slow++;
      end
      if (latency(id) <= BREAKDOWN_ABOVE) continue;
      slow++;
      if (group >= 0) begin
        slow_in[bucket_of(offset)]++;
        if (reqs[id].accept_cycle < live_groups[group].done) slow_before_done++;
      end

      // Find the segment that lost most
      hit_segments(id, e, seg);
      for (int s = 0; s < SEGMENTS; s++) begin
        if (seg[s] > base[s]) begin
          excess_count[s]++;
          excess_cycles[s] += seg[s] - base[s];
        end
        if (seg[s] - base[s] > seg[worst] - base[worst]) worst = s;
      end
      main_cause[worst]++;
      if (e.side.from_walk) from_walk++;
      if (e.side.retries > 0) with_retry++;
      if (e.restarts > 0) restarted++;
      if (e.fence_restarts > 0) fence_restarted++;
      if (dz_hit_probe_pkg::present_wait.exists(pkey) && dz_hit_probe_pkg::present_wait[pkey] > 0) begin
        present_waited++;
        if (dz_hit_probe_pkg::present_wait[pkey] > present_wait_max)
          present_wait_max = dz_hit_probe_pkg::present_wait[pkey];
      end

      // Name the slot occupants a held request waited behind
      if (seg[SEG_HOLD] > base[SEG_HOLD]) begin
        string names = "";
        held++;
        foreach (dz_hit_probe_pkg::episodes[j]) begin
          dz_hit_probe_pkg::episode_t o = dz_hit_probe_pkg::episodes[j];
          if (o.port == e.port && o.alloc <= longint'(reqs[id].accept_cycle) &&
              o.answer >= longint'(reqs[id].accept_cycle) && o.response != e.response) begin
            int occupant = hit_request_of(o, by_key);
            int kind = occupant_class(occupant, fenced_at);
            occupants[kind]++;
            names = {names, $sformatf(" %s(%0d..%0d)", occupant_name(kind), o.alloc, o.answer)};
          end
        end
        $display("[%0d] hit_held: request %0d port %0d accept %0d latency %0d hold %0d behind%s",
                 cycle, id, e.port, reqs[id].accept_cycle, latency(id), seg[SEG_HOLD], names);
      end

      // Name what the slice took while the request waited in ingress, while the ring still holds it
      if (seg[SEG_INGRESS] > base[SEG_INGRESS] && e.slice < dz_hit_probe_pkg::SLICES &&
          longint'(cycle) - e.last_send < dz_hit_probe_pkg::RING) begin
        for (longint c = e.last_send + base[SEG_INGRESS]; c < e.side.take_first; c++)
          took_cycles[dz_hit_probe_pkg::took[e.slice][c%dz_hit_probe_pkg::RING]]++;
      end

      begin
        string line = "";
        longint since = -1;
        int index = live_meta[id].space * LIVE_PAGES_MAX + live_meta[id].page;
        if (fenced_at.exists(index))
          foreach (fenced_at[index][j])
          if (fenced_at[index][j] <= reqs[id].accept_cycle)
            since = longint'(reqs[id].accept_cycle) - longint'(fenced_at[index][j]);
        if (since >= 0 && since < 1000) own_page_fenced++;
        for (int s = 0; s < SEGMENTS; s++) line = {line, $sformatf(" %0d", seg[s])};
        $display(
            "[%0d] hit_slow: %s request %0d port %0d slice %0d accept %0d after_group %0d latency %0d segments%s sends %0d restarts %0d fence_restarts %0d takes %0d retries %0d from_walk %0d page_fenced_before %0d cause %s",
            cycle, after, id, e.port, e.slice, reqs[id].accept_cycle, offset, latency(id), line,
            e.sends, e.restarts, e.fence_restarts, e.side.takes, e.side.retries, e.side.from_walk, since,
            seg_name(worst));
      end
    end
    if (count == 0) continue;

    $display("[%0d] hit_breakdown: after %s: %0d L2 hits, %0d above %0d cycles, %0d of them accepted before their group's last done",
             cycle, after, count, slow, BREAKDOWN_ABOVE, slow_before_done);
    for (int s = 0; s < SEGMENTS; s++)
      if (excess_count[s] > 0 || main_cause[s] > 0)
        $display("[%0d] hit_cause: after %s: %s main cause of %0d, longer than unloaded in %0d, %0d cycles in all",
                 cycle, after, seg_name(s), main_cause[s], excess_count[s], excess_cycles[s]);
    $display("[%0d] hit_cause: after %s: %0d answered from a walk completion, %0d retried for an MSHR, %0d restarted by the L1 (%0d of them by a fence finding the answer held), %0d waited for ready before acceptance (longest %0d cycles), %0d to a page fenced within 1000 cycles before",
             cycle, after, from_walk, with_retry, restarted, fence_restarted, present_waited,
             present_wait_max, own_page_fenced);
    $display("[%0d] hit_cause: after %s: %0d L2 hits waited for ready before acceptance, which the latency from acceptance leaves out, and %0d of them are above %0d cycles only when counted from presentation",
             cycle, after, any_present_waited, hidden_slow, BREAKDOWN_ABOVE);
    for (int o = 0; o < OCCUPANTS; o++)
      if (occupants[o] > 0)
        $display("[%0d] hit_held_behind: after %s: %s in %0d slot-waits of %0d held hits", cycle,
                 after, occupant_name(o), occupants[o], held);
    for (int c = 0; c < dz_hit_probe_pkg::TOOK_KINDS; c++)
      if (took_cycles[c] > 0)
        $display("[%0d] hit_ingress: after %s: slice took %s in %0d cycles of ingress waits", cycle,
                 after, took_name(c), took_cycles[c]);
    for (int b = 0; b < BUCKETS; b++)
      if (all_in[b] > 0)
        $display("[%0d] hit_time: after %s: accepted %s cycles after the group's first fence: %0d L2 hits, %0d above %0d",
                 cycle, after, bucket_name(b), all_in[b], slow_in[b], BREAKDOWN_ABOVE);
  end
endfunction

// Causes of a slow L2 hit counted from presentation: the segments, then the waits for ready
localparam int CAUSES = SEGMENTS + dz_hit_probe_pkg::WAIT_KINDS;

function automatic string cause_name(int c);
  if (c < SEGMENTS) return seg_name(c);
  case (c - SEGMENTS)
    dz_hit_probe_pkg::WAIT_HOLD: return "ready_low_holding_register_full";
    dz_hit_probe_pkg::WAIT_ANSWER: return "ready_low_answer_cycle";
    dz_hit_probe_pkg::WAIT_FENCE: return "ready_low_fence_cycle";
    default: return "ready_low_other";
  endcase
endfunction

// Changes of the architecture's plan for the L2-hit figure, each estimated by taking the cycles
// it would remove off every slow hit: fence steps in the ingress wait of slices that do not own the
// page, L1 restarts by fences, and the waits for a miss slot in and before the holding register
localparam int FIX_OWN_SLICE_STEP = 0;
localparam int FIX_COVERED_RESEND = 1;
localparam int FIX_HOLD_PROBE = 2;
localparam int FIXES = 3;

function automatic string fix_name(int f);
  case (f)
    FIX_OWN_SLICE_STEP: return "fence_step_only_in_owning_slice";
    FIX_COVERED_RESEND: return "resend_only_covered_slots";
    default: return "holding_register_probe_lookup";
  endcase
endfunction

// Whether a slot occupant's own window saw an AtomicCompare to its leaf
function automatic bit occupant_atomic(int id);
  longint unsigned leaf;
  if (id < 0 || !reqs.exists(id) || !live_meta.exists(id)) return 1'b0;
  leaf = live_meta[id].leaf;
  if (!live_atomics.exists(leaf)) return 1'b0;
  foreach (live_atomics[leaf][i])
  if (live_atomics[leaf][i] >= reqs[id].accept_cycle && live_atomics[leaf][i] <= reqs[id].rsp_cycle)
    return 1'b1;
  return 1'b0;
endfunction

// Break the L2 hits of the stated load that take more than 14 cycles from presentation down by
// cause, the wait for ready included
function automatic void live_present_breakdown();
  int ordered[$];
  int kind_of[int];
  int hits[$];
  int base[SEGMENTS];
  int by_key[longint];
  longint unsigned fenced_at[int][$];
  int next_group = 0;

  // Index answered requests and fenced pages as the breakdown from acceptance does
  foreach (reqs[id])
  if (reqs[id].answered) by_key[dz_hit_probe_pkg::key(2 * reqs[id].core + reqs[id].side,
                                                      reqs[id].tag, longint'(reqs[id].rsp_cycle))] = id;
  foreach (live_fence_page[fid])
  if (live_fence_page[fid] >= 0 && fences.exists(fid) && fences[fid].accepted)
    fenced_at[live_fence_space[fid]*LIVE_PAGES_MAX+live_fence_page[fid]].push_back(
        fences[fid].accept_cycle);

  // Take the same L2 hits as the figure, each with the kind of the last fence group before it
  foreach (live_measured[i]) ordered.push_back(live_measured[i]);
  ordered = ordered.find(id) with (reqs.exists(id) && reqs[id].answered && live_meta[id].warm);
  ordered.sort() with (reqs[item].accept_cycle);
  foreach (ordered[i]) begin
    int id = ordered[i];
    dz_hit_probe_pkg::episode_t e;
    while (next_group < live_groups.size() && live_groups[next_group].issue <= reqs[id].accept_cycle)
      next_group++;
    if (latency(id) <= 1 || live_walked(id)) continue;
    if (!hit_episode(id, e)) continue;
    kind_of[id] = next_group == 0 ? LK_KINDS : live_groups[next_group-1].kind;
    hits.push_back(id);
  end
  for (int s = 0; s < SEGMENTS; s++) base[s] = 1 << 30;
  foreach (hits[i]) begin
    int seg[SEGMENTS];
    dz_hit_probe_pkg::episode_t e;
    void'(hit_episode(hits[i], e));
    hit_segments(hits[i], e, seg);
    for (int s = 0; s < SEGMENTS; s++) if (seg[s] < base[s]) base[s] = seg[s];
  end

  for (int k = 0; k <= LK_KINDS; k++) begin
    string after = k < LK_KINDS ? live_kind_name(k) : "no_fence_yet";
    int count = 0;
    int slow = 0;
    int waited = 0;
    int main_cause[CAUSES];
    int excess_count[CAUSES];
    int excess_cycles[CAUSES];
    int occupants[OCCUPANTS];
    int occupant_atomics = 0;
    int held_waits = 0;
    int took_cycles[dz_hit_probe_pkg::TOOK_KINDS];
    int from_walk = 0;
    int latencies[$];
    int all_latencies[$];
    int without[FIXES][$];
    int rescued[FIXES];
    int removed[FIXES];
    int occupant_restarts = 0;
    for (int f = 0; f < FIXES; f++) begin
      rescued[f] = 0;
      removed[f] = 0;
    end
    for (int c = 0; c < CAUSES; c++) begin
      main_cause[c] = 0;
      excess_count[c] = 0;
      excess_cycles[c] = 0;
    end
    for (int o = 0; o < OCCUPANTS; o++) occupants[o] = 0;
    for (int c = 0; c < dz_hit_probe_pkg::TOOK_KINDS; c++) took_cycles[c] = 0;

    foreach (hits[i]) begin
      int id = hits[i];
      int seg[SEGMENTS];
      int excess[CAUSES];
      int why[dz_hit_probe_pkg::WAIT_KINDS];
      int worst = 0;
      int group = -1;
      int fence_steps = 0;
      int saved[FIXES];
      longint offset;
      longint pkey;
      longint since = -1;
      string line = "";
      string names = "";
      string slots = "";
      dz_hit_probe_pkg::episode_t e;
      if (kind_of[id] != k) continue;
      count++;
      all_latencies.push_back(present_latency(id));
      if (present_latency(id) <= BREAKDOWN_ABOVE) begin
        for (int f = 0; f < FIXES; f++) without[f].push_back(present_latency(id));
        continue;
      end
      slow++;
      latencies.push_back(present_latency(id));
      void'(hit_episode(id, e));
      for (int g = 0; g < live_groups.size(); g++)
      if (live_groups[g].issue <= reqs[id].present_cycle) group = g;
      offset = group < 0 ? -1 : longint'(reqs[id].present_cycle) - longint'(live_groups[group].issue);
      pkey = dz_hit_probe_pkg::key(2 * reqs[id].core + reqs[id].side, reqs[id].tag,
                                   longint'(reqs[id].accept_cycle));

      // Split the wait for ready by what held ready low, and the rest by segment
      for (int w = 0; w < dz_hit_probe_pkg::WAIT_KINDS; w++) why[w] = 0;
      if (dz_hit_probe_pkg::present_why.exists(pkey)) why = dz_hit_probe_pkg::present_why[pkey];
      else why[dz_hit_probe_pkg::WAIT_OTHER] = accept_wait(id);
      if (accept_wait(id) > 0) waited++;
      hit_segments(id, e, seg);
      for (int s = 0; s < SEGMENTS; s++) excess[s] = seg[s] > base[s] ? seg[s] - base[s] : 0;
      for (int w = 0; w < dz_hit_probe_pkg::WAIT_KINDS; w++) excess[SEGMENTS+w] = why[w];
      for (int c = 0; c < CAUSES; c++) begin
        if (excess[c] > 0) begin
          excess_count[c]++;
          excess_cycles[c] += excess[c];
        end
        if (excess[c] > excess[worst]) worst = c;
      end
      main_cause[worst]++;
      if (e.side.from_walk) from_walk++;

      // Name the slot occupants while ready was low for a full holding register
      if (why[dz_hit_probe_pkg::WAIT_HOLD] > 0) begin
        held_waits++;
        foreach (dz_hit_probe_pkg::episodes[j]) begin
          dz_hit_probe_pkg::episode_t o = dz_hit_probe_pkg::episodes[j];
          if (o.port == e.port && o.alloc <= longint'(reqs[id].present_cycle) &&
              o.answer >= longint'(reqs[id].present_cycle) && o.response != e.response) begin
            int occupant = hit_request_of(o, by_key);
            int kind = occupant_class(occupant, fenced_at);
            string marks = "";
            occupants[kind]++;
            if (occupant_atomic(occupant)) begin
              occupant_atomics++;
              marks = {marks, "_atomic"};
            end
            if (o.fence_restarts > 0) begin
              occupant_restarts++;
              marks = {marks, "_fence_restarted"};
            end
            names = {names, " ", occupant_name(kind), marks,
                     $sformatf("(%0d..%0d)", o.alloc, o.answer)};
          end
        end
      end

      // Name what the slice took while the request waited in ingress
      if (seg[SEG_INGRESS] > base[SEG_INGRESS] && e.slice < dz_hit_probe_pkg::SLICES &&
          longint'(cycle) - e.last_send < dz_hit_probe_pkg::RING) begin
        for (longint c = e.last_send + base[SEG_INGRESS]; c < e.side.take_first; c++) begin
          took_cycles[dz_hit_probe_pkg::took[e.slice][c%dz_hit_probe_pkg::RING]]++;
          if (dz_hit_probe_pkg::took[e.slice][c%dz_hit_probe_pkg::RING] == dz_hit_probe_pkg::TOOK_FENCE)
            fence_steps++;
        end
      end

      // Take off the cycles each planned change would remove
      saved[FIX_OWN_SLICE_STEP] = fence_steps;
      saved[FIX_COVERED_RESEND] = excess[SEG_RESTART];
      saved[FIX_HOLD_PROBE] = excess[SEG_HOLD] + excess[SEG_SLOT] +
          excess[SEGMENTS+dz_hit_probe_pkg::WAIT_HOLD];
      for (int f = 0; f < FIXES; f++) begin
        without[f].push_back(present_latency(id) - saved[f]);
        removed[f] += saved[f];
        if (present_latency(id) - saved[f] <= BREAKDOWN_ABOVE) rescued[f]++;
      end

      // Note how long before presentation the request's own page was last fenced
      begin
        int index = live_meta[id].space * LIVE_PAGES_MAX + live_meta[id].page;
        if (fenced_at.exists(index))
          foreach (fenced_at[index][j])
          if (fenced_at[index][j] <= reqs[id].present_cycle)
            since = longint'(reqs[id].present_cycle) - longint'(fenced_at[index][j]);
      end

      for (int s = 0; s < SEGMENTS; s++) line = {line, $sformatf(" %0d", seg[s])};
      if (names != "") slots = {" slots_at_presentation", names};
      $display(
          "[%0d] hit_present_slow: %s request %0d port %0d slice %0d present %0d after_group %0d latency %0d wait %0d (holding_register_full %0d answer_cycle %0d fence_cycle %0d other %0d) segments%s ingress_fence_steps %0d from_walk %0d space %0d page_fenced_before %0d cause %s%s",
          cycle, after, id, e.port, e.slice, reqs[id].present_cycle, offset, present_latency(id),
          accept_wait(id), why[dz_hit_probe_pkg::WAIT_HOLD], why[dz_hit_probe_pkg::WAIT_ANSWER],
          why[dz_hit_probe_pkg::WAIT_FENCE], why[dz_hit_probe_pkg::WAIT_OTHER], line, fence_steps,
          e.side.from_walk, live_meta[id].space, since, cause_name(worst), slots);
    end
    if (count == 0) continue;

    $display(
        "[%0d] hit_present: after %s: %0d L2 hits with p99 %0d, %0d above %0d cycles from presentation (%0d of them waited for ready)",
        cycle, after, count, percentile(all_latencies, 99), slow, BREAKDOWN_ABOVE, waited);
    if (slow == 0) continue;
    $display("[%0d] hit_present: after %s: slow hits latency median %0d max %0d", cycle, after,
             percentile(latencies, 50), percentile(latencies, 100));
    for (int c = 0; c < CAUSES; c++)
      if (excess_count[c] > 0 || main_cause[c] > 0)
        $display("[%0d] hit_present_cause: after %s: %s main cause of %0d, longer than unloaded in %0d, %0d cycles in all",
                 cycle, after, cause_name(c), main_cause[c], excess_count[c], excess_cycles[c]);
    $display("[%0d] hit_present_cause: after %s: %0d answered from a walk completion", cycle, after,
             from_walk);
    for (int o = 0; o < OCCUPANTS; o++)
      if (occupants[o] > 0)
        $display("[%0d] hit_present_held_behind: after %s: %s in %0d slot occupancies of %0d hits that waited for a full holding register",
                 cycle, after, occupant_name(o), occupants[o], held_waits);
    if (held_waits > 0)
      $display("[%0d] hit_present_held_behind: after %s: %0d of those occupants made an AtomicCompare to their leaf, %0d were restarted by a fence",
               cycle, after, occupant_atomics, occupant_restarts);
    for (int f = 0; f < FIXES; f++)
      $display("[%0d] hit_present_fix: after %s: %s takes %0d cycles off the slow hits, brings %0d of %0d within %0d cycles, p99 %0d instead of %0d",
               cycle, after, fix_name(f), removed[f], rescued[f], slow, BREAKDOWN_ABOVE,
               percentile(without[f], 99), percentile(all_latencies, 99));
    for (int c = 0; c < dz_hit_probe_pkg::TOOK_KINDS; c++)
      if (took_cycles[c] > 0)
        $display("[%0d] hit_present_ingress: after %s: slice took %s in %0d cycles of ingress waits",
                 cycle, after, took_name(c), took_cycles[c]);
  end
endfunction
