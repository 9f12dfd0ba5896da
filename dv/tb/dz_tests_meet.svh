// Fences meeting waiting walk completions, included in tb_top

// Fence forms of the test
localparam int MEET_SINGLE = 0;
localparam int MEET_RANGE = 1;
localparam int MEET_ASID = 2;
localparam int MEET_BURST = 3;
localparam int MEET_KINDS = 4;

// One cycle in which a slice's pipeline was offered a walk completion
typedef struct {
  longint unsigned at;
  bit taken;
  bit step;
  bit marked;
  bit fill;
  longint unsigned ppn;
} meet_done_t;

// Logs of the meet probe, one queue per slice
bit meet_log_on = 1'b0;
meet_done_t meet_dones[MAX_SLICES][$];
longint unsigned meet_steps[MAX_SLICES][$];

// Meet probe. It reads the walk completion handshake (s_done_valid, s_done_ready, s_done_marked,
// s_done_fill, s_done_ppn) and the mark pulse (m_mark_valid) of each slice's dz_l2_pipe through the
// hierarchy. The mark pulse is high exactly in the stage-1 cycle of a fence step. Every cycle in
// which a completion is offered is logged with the cycle count of the BFMs.
`ifdef DZ_TEST_fence_meets_done
for (genvar s = 0; s < NUM_SLICES; s++) begin : g_meet_probe
  always @(posedge clk) begin
    if (meet_log_on && !rst) begin
      if (u_dut.g_slice[s].u_slice.u_pipe.s_done_valid) begin
        meet_done_t done;
        done.at = cycle;
        done.taken = u_dut.g_slice[s].u_slice.u_pipe.s_done_ready;
        done.step = u_dut.g_slice[s].u_slice.u_pipe.m_mark_valid;
        done.marked = u_dut.g_slice[s].u_slice.u_pipe.s_done_marked;
        done.fill = u_dut.g_slice[s].u_slice.u_pipe.s_done_fill;
        done.ppn = 64'(u_dut.g_slice[s].u_slice.u_pipe.s_done_ppn);
        meet_dones[s].push_back(done);
      end
      if (u_dut.g_slice[s].u_slice.u_pipe.m_mark_valid) meet_steps[s].push_back(cycle);
    end
  end
end
`endif

task automatic meet_log_clear();
  for (int s = 0; s < MAX_SLICES; s++) begin
    meet_dones[s].delete();
    meet_steps[s].delete();
  end
endtask

function automatic string meet_kind_name(int kind);
  case (kind)
    MEET_SINGLE: return "single-page SFENCE.VMA";
    MEET_RANGE: return "5-page SFENCE.VMA";
    MEET_ASID: return "ASID-wide SFENCE.VMA";
    default: return "burst of all three forms from three cores";
  endcase
endfunction

// Present the fences of one form that cover a page, all in the same cycle
function automatic void meet_push(int kind, longint unsigned va, int asid, ref int fids[$]);
  int fencer = NUM_CORES > 1 ? 1 : 0;
  fence_t single = fence_make(`DZ_FENCE_SFENCE, va, 0, 1, asid, 0, 0, 0);
  fence_t range = fence_make(`DZ_FENCE_SFENCE, va - 64'h2000, 0, 5, asid, 0, 0, 0);
  fence_t space = fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, asid, 0, 0, 0);
  fids.delete();
  case (kind)
    MEET_SINGLE: fids.push_back(fence_push(fencer, single));
    MEET_RANGE: fids.push_back(fence_push(fencer, range));
    MEET_ASID: fids.push_back(fence_push(fencer, space));
    default: begin
      fids.push_back(fence_push(1, single));
      fids.push_back(fence_push(2, range));
      fids.push_back(fence_push(3, space));
    end
  endcase
endfunction

// Check that the fences of a burst were accepted in one cycle
function automatic void meet_check_burst(int kind, int fids[$], string what);
  string cycles = "";
  bit same = 1'b1;
  if (kind != MEET_BURST) return;
  foreach (fids[i]) begin
    cycles = {cycles, $sformatf(" %0d", fences[fids[i]].accept_cycle)};
    if (!fences[fids[i]].accepted || fences[fids[i]].accept_cycle != fences[fids[0]].accept_cycle)
      same = 1'b0;
  end
  check(fids.size() == 3 && same, $sformatf(
        "%s: the %0d fences of the burst accepted in one cycle (accepted at%s)",
        what,
        fids.size(),
        cycles
        ));
endfunction

// First logged cycle at or after a cycle, or 0
function automatic longint unsigned meet_first(longint unsigned log[$], longint unsigned from);
  foreach (log[i]) if (log[i] >= from) return log[i];
  return 0;
endfunction

// Cycles from a fence's acceptance to its step in a slice, from one fence of the form alone
task automatic meet_step_delay(int kind, longint unsigned va, int asid, output int delay);
  int fids[$];
  longint unsigned accept = 0;
  longint unsigned step;
  int slice = slice_of(va);
  meet_log_clear();
  meet_log_on = 1'b1;
  meet_push(kind, va, asid, fids);
  foreach (fids[i]) wait_fence(fids[i]);
  tick(2);
  meet_log_on = 1'b0;
  meet_check_burst(kind, fids, $sformatf("fence_meets_done: %s alone", meet_kind_name(kind)));
  foreach (fids[i])
  if (accept == 0 || fences[fids[i]].accept_cycle < accept) accept = fences[fids[i]].accept_cycle;
  step  = meet_first(meet_steps[slice], accept);
  delay = step == 0 ? 6 : int'(step - accept);
  check(step != 0, $sformatf("fence_meets_done: %s stepped in slice %0d", meet_kind_name(kind),
                             slice));
  $display("[%0d] fence_meets_done: %s steps in slice %0d %0d cycles after acceptance", cycle,
           meet_kind_name(kind), slice, delay);
  wait_idle();
  if (kind == MEET_ASID || kind == MEET_BURST) wait_sweeps_idle();
endtask

// Sweep the acceptance of one fence form around the leaf R beat of a walk of a covered page. The
// leaf is remapped by the second agent after its read has taken its data and before the fence.
task automatic meet_sweep(int kind, longint unsigned root, int asid, int read_delay, int present,
                          int span, output int met_offsets);
  longint unsigned walk_base = 64'h0000_0000_7400_0000 + 64'h0100_0000 * kind;
  longint unsigned pa_base = 64'h0000_0004_4000_0000 + 64'h0100_0000 * kind;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int step_delay;
  int center;
  int delta = 0;
  int attempts = 0;
  int limit;
  int missing = 0;
  int waits_total = 0;
  bit covered[int];
  bit met[int];
  int rel_seen[int];
  int rel_met[int];
  string rels = "";
  string mets = "";

  // The fence steps in the presentation cycle of the completion when it is accepted at the center
  meet_step_delay(kind, walk_base, asid, step_delay);
  center = present - step_delay;
  if (center - span < 3 - read_delay) center = 3 - read_delay + span;
  limit = 3 * (2 * span + 1);
  $display(
      "[%0d] fence_meets_done: %s, fence accepted at %0d to %0d cycles of the leaf R beat",
      cycle, meet_kind_name(kind), center - span, center + span);

  for (int step = -span; step <= span && attempts < limit; step++) begin
    int offset = center + step;
    longint unsigned va = walk_base + 64'h1000 * (attempts + 1);
    longint unsigned pa_old = pa_base + 64'h2000 * attempts;
    longint unsigned pa_new = pa_old + 64'h1000;
    longint unsigned leaf;
    longint unsigned read_start;
    longint unsigned read_beat;
    longint unsigned target;
    longint unsigned remap;
    longint unsigned accept = 0;
    longint unsigned done_first = 0;
    longint unsigned step_cycle;
    longint unsigned later_reads;
    meet_done_t dones[$];
    meet_done_t take;
    int fids[$];
    int slice = slice_of(va);
    int read_slice;
    int index;
    int first = -1;
    int taken = -1;
    int waits = 0;
    int actual;
    int rel;
    int id;
    bit read_old;
    string at;
    string kind_text;
    attempts++;
    leaf = pt_map(PT_SV48, root, va, pa_old, 0, PTE_LEAF_RWX, cycle);
    meet_log_clear();
    meet_log_on = 1'b1;

    // Core 0 misses; the fence is timed from the address of its leaf read
    issue(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
    precise_wait_read(leaf, cycle, 2000, read_slice, index);
    check(index >= 0, $sformatf("%s, offset %0d: the walk read its leaf", meet_kind_name(kind),
                                offset));
    if (index < 0) begin
      meet_log_on = 1'b0;
      wait_idle();
      continue;
    end
    read_start = axi_log[read_slice][index].start_cycle;
    target = read_start + longint'(read_delay + offset + delta);

    // The agent remaps the page one cycle before the fence is presented
    while (cycle + 2 < target) tick();
    u_agent.edit_at(cycle, leaf, pt_make_pte(pa_new, PTE_LEAF_RWX));
    tick();
    meet_push(kind, va, asid, fids);
    wait_req(id);
    foreach (fids[i]) wait_fence(fids[i]);
    tick(2);
    meet_log_on = 1'b0;
    meet_check_burst(kind, fids, $sformatf("%s, offset %0d", meet_kind_name(kind), offset));
    foreach (fids[i]) begin
      if (accept == 0 || fences[fids[i]].accept_cycle < accept)
        accept = fences[fids[i]].accept_cycle;
      if (done_first == 0 || fences[fids[i]].done_cycle < done_first)
        done_first = fences[fids[i]].done_cycle;
    end
    read_beat = axi_log[read_slice][index].end_cycle;
    read_old = axi_log[read_slice][index].data == pt_make_pte(pa_old, PTE_LEAF_RWX);
    remap = mem_last_edit(leaf, accept);
    actual = int'(accept) - int'(read_beat);

    // Retry an offset that the fence missed, with the timing corrected
    if (actual != offset && attempts < limit) begin
      delta += offset - actual;
      step--;
    end
    covered[actual] = 1'b1;

    // The page's completion: every cycle it was offered until the slice took it
    dones = meet_dones[slice];
    foreach (dones[i]) if (first < 0 && dones[i].at >= read_beat) first = i;
    if (first >= 0)
      for (int i = first; i < dones.size() && taken < 0; i++) begin
        if (dones[i].step && !dones[i].taken) waits++;
        if (dones[i].taken) taken = i;
      end
    step_cycle = meet_first(meet_steps[slice], accept);
    check(first >= 0 && taken >= 0 && step_cycle != 0, $sformatf(
          "%s, offset %0d: the probe saw the completion (%0d, taken %0d) and the step (%0d)",
          meet_kind_name(kind),
          actual,
          first >= 0,
          taken >= 0,
          step_cycle
          ));
    if (first < 0 || taken < 0 || step_cycle == 0) begin
      wait_idle();
      continue;
    end
    take = dones[taken];
    rel = int'(step_cycle) - int'(dones[first].at);
    rel_seen[rel]++;
    at = $sformatf(
        "%s, fence %0d cycles from the leaf R beat, step %0d from the completion",
        meet_kind_name(kind),
        actual,
        rel
    );

    // The case must be what it says
    check(read_start < remap && remap < accept && read_old, $sformatf(
          "%s: leaf read at %0d took the old PTE, remap at %0d, fence accepted at %0d",
          at,
          read_start,
          remap,
          accept
          ));
    check(!take.step, {at, ": no completion is taken in a fence step cycle"});

    // A completion that waited across a covering step fills nothing, and a walk after the fence
    // answers
    later_reads = precise_reads_of(leaf, accept, reqs[id].rsp_cycle);
    if (waits > 0) begin
      waits_total++;
      met[actual] = 1'b1;
      rel_met[rel]++;
      check(take.marked && !take.fill, $sformatf(
            "%s: the completion waited across %0d steps and is taken marked without fill (marked %0d fill %0d)",
            at,
            waits,
            take.marked,
            take.fill
            ));
      expect_ok(id, pa_new, `DZ_SIZE_4K, 0, {at, ": answered by a walk after the fence"});
      check(later_reads > 0, $sformatf(
            "%s: the leaf was read again after the fence before the answer (%0d reads)",
            at,
            later_reads
            ));
    end

    // Check that no answer from the done pulse on returns the old page. The rule of the interface
    // specification holds in the cycle of the pulse too.
    if (reqs[id].rsp_cycle >= done_first)
      expect_ok(id, pa_new, `DZ_SIZE_4K, 0, {at, ": answer from done on is the new mapping"});
    else if (reqs[id].ppn != pa_old >> 12)
      expect_ok(id, pa_new, `DZ_SIZE_4K, 0, {at, ": answer before done is one of the mappings"});

    // After done every side returns the new mapping
    check_map(0, SIDE_I, va + 64'h30, ACC_FETCH, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
              at, ": I side after done"});
    check_map(0, SIDE_D, va + 64'h38, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
              at, ": requesting side after done"});
    if (fencer != 0)
      check_map(fencer, SIDE_D, va + 64'h40, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
                at, ": issuing core after done"});

    kind_text = take.marked ? "marked" : "unmarked";
    if (take.fill) kind_text = {kind_text, " fill"};
    if (take.ppn == pa_old >> 12) kind_text = {kind_text, " of the old page"};
    if (waits > 0) kind_text = $sformatf("%s, waited across %0d steps, condition met", kind_text, waits);
    $display(
        "[%0d] fence_meets_done: %s: offered %0d, taken %0d, %s, answered %0d with ppn %h, done %0d",
        cycle, at, dones[first].at, take.at, kind_text, reqs[id].rsp_cycle, reqs[id].ppn,
        done_first);
    wait_idle();
    if (kind == MEET_ASID || kind == MEET_BURST) wait_sweeps_idle();
  end

  // Every offset of the sweep must have been reached
  for (int offset = center - span; offset <= center + span; offset++)
    if (!covered.exists(offset)) missing++;
  foreach (rel_seen[r]) rels = {rels, $sformatf(" %0d (%0d)", r, rel_seen[r])};
  foreach (met[o]) mets = {mets, $sformatf(" %0d", o)};
  $display("[%0d] fence_meets_done: %s, step cycles from the completion, with their counts:%s",
           cycle, meet_kind_name(kind), rels);
  check(missing == 0, $sformatf(
        "%s: fence accepted at every offset from %0d to %0d of the leaf R beat, %0d missing",
        meet_kind_name(kind),
        center - span,
        center + span,
        missing
        ));
  met_offsets = met.num();
  $display(
      "[%0d] fence_meets_done: %s, %0d offsets in %0d walks, completion waiting in a step at %0d offsets:%s",
      cycle, meet_kind_name(kind), covered.num(), attempts, met_offsets, mets);
  check(met_offsets > 0, $sformatf(
        "%s: a completion of the covered page waited in a fence step at %0d of %0d offsets",
        meet_kind_name(kind),
        met_offsets,
        covered.num()
        ));
endtask

// Walk completions waiting to enter stage 1 while fences that cover their pages step
task automatic test_fence_meets_done();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned cal_va = 64'h0000_0000_73f0_0000;
  longint unsigned cal_pa = 64'h0000_0004_3000_0000;
  longint unsigned cal_leaf;
  int asid = 12;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int span = 8;
  int latency = 40;
  int read_delay = latency;
  int present = 2;
  int met_offsets[MEET_KINDS];
  int total = 0;
  int read_slice;
  int index;
  int id;
  ctx_t ctx = ctx_make(pt_atp(PT_SV48, root, asid), 0, 0);
  void'($value$plusargs("meet_span=%d", span));
  exact_begin("fence_meets_done");

  // Reads take their data at the address, so a walk whose leaf read began before the remap
  // returns the old page
  precise_memory(latency, 1'b1);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx);

  // Calibrate the cycles from the leaf R beat to the completion's presentation
  cal_leaf = pt_map(PT_SV48, root, cal_va, cal_pa, 0, PTE_LEAF_RWX, cycle);
  meet_log_clear();
  meet_log_on = 1'b1;
  translate(0, SIDE_D, cal_va, ACC_LOAD, PRIV_S, 0, id);
  meet_log_on = 1'b0;
  expect_ok(id, cal_pa, `DZ_SIZE_4K, 0, "fence_meets_done: calibration walk");
  precise_wait_read(cal_leaf, reqs[id].accept_cycle, 1, read_slice, index);
  check(index >= 0 && axi_log[read_slice][index].end_cycle != 0,
        "fence_meets_done: calibration walk read its leaf");
  if (index >= 0) begin
    meet_done_t dones[$] = meet_dones[slice_of(cal_va)];
    longint unsigned beat = axi_log[read_slice][index].end_cycle;
    read_delay = int'(beat - axi_log[read_slice][index].start_cycle);
    foreach (dones[i])
    if (dones[i].at >= beat) begin
      present = int'(dones[i].at - beat);
      break;
    end
  end
  $display(
      "[%0d] fence_meets_done: leaf R beat %0d cycles after its address, completion offered %0d after the beat",
      cycle, read_delay, present);

  for (int kind = 0; kind < MEET_KINDS; kind++) begin
    met_offsets[kind] = 0;
    if (kind == MEET_BURST && NUM_CORES < 4) begin
      $display("[%0d] fence_meets_done: %s needs four cores, not run at %0d", cycle,
               meet_kind_name(kind), NUM_CORES);
      continue;
    end
    meet_sweep(kind, root, asid, read_delay, present, span, met_offsets[kind]);
    total += met_offsets[kind];
  end
  $display(
      "[%0d] fence_meets_done: completion waiting in a covering fence step at %0d offsets (single %0d, range %0d, ASID %0d, burst %0d)",
      cycle, total, met_offsets[MEET_SINGLE], met_offsets[MEET_RANGE], met_offsets[MEET_ASID],
      met_offsets[MEET_BURST]);
  check(total > 0, $sformatf(
        "fence_meets_done: a completion waited in a covering fence step at %0d offsets", total));
  axi_log_on = 1'b0;
  bfm_defaults();
endtask
