// Fence step counterexamples, included in tb_top

// Walk completion taken into stage 1
typedef struct {
  longint unsigned at;
  bit marked;
  bit fill;
  longint unsigned ppn;
} step_done_t;

// Logs of the step probe, one queue per slice
bit step_log_on = 1'b0;
step_done_t step_dones[MAX_SLICES][$];
longint unsigned step_steps[MAX_SLICES][$];
longint unsigned step_marks[MAX_SLICES][$];
longint unsigned step_waits[MAX_SLICES][$];
longint unsigned step_descs[MAX_SLICES][$];
longint unsigned step_acks[MAX_SLICES][$];
longint unsigned step_writes[MAX_SLICES][$];

// Build the probe only with its tests
`ifdef DZ_TEST_model_marks_after_step
`define DZ_STEP_PROBE
`endif
`ifdef DZ_TEST_model_fence_without_bypass
`define DZ_STEP_PROBE
`endif
`ifdef DZ_TEST_model_one_write_cycle
`define DZ_STEP_PROBE
`endif

// Step probe. The fence step is not visible at the block's ports, so the probe reads only unit
// ports through the hierarchy: the walk completion handshake (s_done_valid, s_done_ready,
// s_done_marked, s_done_fill, s_done_ppn), the mark pulse (m_mark_valid), the phase-1 descriptor and
// acknowledgement (s_fence_valid, s_fence_ack) of each slice's dz_l2_pipe, the head register's step
// handshake (m_step_valid, m_step_ready) of its dz_l2_fence_queue, and the enables (en, we) of its
// four dz_ram_sp way macros. Each event is logged with the cycle count of the BFMs.
`ifdef DZ_STEP_PROBE
for (genvar s = 0; s < NUM_SLICES; s++) begin : g_step_probe
  wire [3:0] way_write;
  for (genvar w = 0; w < 4; w++) begin : g_way
    assign way_write[w] = u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[w].u_ram.en &&
      u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[w].u_ram.we;
  end
  wire step_valid = u_dut.g_slice[s].u_slice.u_pipe.u_compare.u_fence_op.u_fence_queue.m_step_valid;
  wire step_ready = u_dut.g_slice[s].u_slice.u_pipe.u_compare.u_fence_op.u_fence_queue.m_step_ready;
  wire done_take = u_dut.g_slice[s].u_slice.u_pipe.s_done_valid &&
    u_dut.g_slice[s].u_slice.u_pipe.s_done_ready;

  always @(posedge clk) begin
    if (step_log_on && !rst) begin
      if (done_take) begin
        step_done_t done;
        done.at = cycle;
        done.marked = u_dut.g_slice[s].u_slice.u_pipe.s_done_marked;
        done.fill = u_dut.g_slice[s].u_slice.u_pipe.s_done_fill;
        done.ppn = u_dut.g_slice[s].u_slice.u_pipe.s_done_ppn;
        step_dones[s].push_back(done);
      end
      if (step_valid && step_ready) step_steps[s].push_back(cycle);
      if (step_valid && !step_ready) step_waits[s].push_back(cycle);
      if (u_dut.g_slice[s].u_slice.u_pipe.m_mark_valid) step_marks[s].push_back(cycle);
      if (u_dut.g_slice[s].u_slice.u_pipe.s_fence_valid) step_descs[s].push_back(cycle);
      if (u_dut.g_slice[s].u_slice.u_pipe.s_fence_ack) step_acks[s].push_back(cycle);
      if (|way_write) step_writes[s].push_back(cycle);
    end
  end
end
`endif

task automatic step_log_clear();
  for (int s = 0; s < MAX_SLICES; s++) begin
    step_dones[s].delete();
    step_steps[s].delete();
    step_marks[s].delete();
    step_waits[s].delete();
    step_descs[s].delete();
    step_acks[s].delete();
    step_writes[s].delete();
  end
endtask

// First logged cycle at or after a cycle, or 0
function automatic longint unsigned step_first(longint unsigned log[$], longint unsigned from);
  foreach (log[i]) if (log[i] >= from) return log[i];
  return 0;
endfunction

// Logged cycles in [first, last]
function automatic int step_count(longint unsigned log[$], longint unsigned first,
                                  longint unsigned last);
  int count = 0;
  foreach (log[i]) if (log[i] >= first && log[i] <= last) count++;
  return count;
endfunction

// Whether a cycle is logged
function automatic bit step_has(longint unsigned log[$], longint unsigned at);
  foreach (log[i]) if (log[i] == at) return 1'b1;
  return 1'b0;
endfunction

// Check that every fence step of a slice marks in its own cycle and no mark comes without a step
function automatic void step_marks_match(int slice, string what);
  longint unsigned steps[$] = step_steps[slice];
  longint unsigned marks[$] = step_marks[slice];
  bit match = steps.size() == marks.size();
  foreach (steps[i]) if (match && marks[i] != steps[i]) match = 1'b0;
  check(match, $sformatf(
        "%s: slice %0d marks in the step cycle (%0d steps, %0d mark pulses)",
        what,
        slice,
        steps.size(),
        marks.size()
        ));
endfunction

// Warm the stage-1 walk cache of every slice for one 2 MiB region
task automatic step_warm_region(int core, longint unsigned root, longint unsigned base,
                                longint unsigned pa, string what);
  for (int s = 0; s < NUM_SLICES; s++) begin
    longint unsigned va = page_in_slice(base + 64'h1f_0000, s);
    void'(pt_map(PT_SV48, root, va, pa + (va & 64'h1f_f000), 0, PTE_LEAF_RWX, cycle));
    check_map(core, SIDE_D, va, ACC_LOAD, PRIV_S, 0, pa + (va & 64'h1f_f000), `DZ_SIZE_4K, 0, {
              what, ": warm walk"});
  end
endtask

// Cycles from a leaf read's address to its R beat, from one walk
task automatic step_read_delay(int core, longint unsigned root, longint unsigned va,
                               longint unsigned pa, string what, output int delay);
  longint unsigned leaf = pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX, cycle);
  int slice;
  int index;
  int id;
  translate(core, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, pa, `DZ_SIZE_4K, 0, {what, ": calibration walk"});
  precise_wait_read(leaf, reqs[id].accept_cycle, 1, slice, index);
  check(index >= 0 && axi_log[slice][index].end_cycle != 0, {
        what, ": calibration walk read its leaf"});
  delay = index >= 0 ? int'(axi_log[slice][index].end_cycle - axi_log[slice][index].start_cycle) :
    20;
  $display("[%0d] %s: leaf R beat %0d cycles after its address", cycle, what, delay);
endtask

// A load after done must return the new mapping. It must walk, unless a walk of the page that
// began after the fence was accepted could have refilled the L2 with that mapping.
task automatic step_after_done(int core, int side, longint unsigned va, longint unsigned leaf,
                               longint unsigned pa_new, longint unsigned fence_accept,
                               string what, output bit walked);
  int id;
  int reads;
  int later;
  later = precise_reads_of(leaf, fence_accept, cycle);
  translate(core, side, va + 64'h30, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, pa_new, `DZ_SIZE_4K, 0, {what, ": new mapping after done"});
  expect_model(id, {what, ": after done"});
  reads  = precise_reads_of(leaf, reqs[id].accept_cycle, reqs[id].rsp_cycle);
  walked = reads > 0;
  check(walked || later > 0, $sformatf(
        "%s: core %0d side %0d missed the L2 and walked (%0d leaf reads, %0d since the fence)",
        what,
        core,
        side,
        reads,
        later
        ));
endtask

// Fence a walked page at cycle offsets around its completion. target is the cycle in which the
// page's own completion enters stage 1, counted from the fence step: 1 for a walk marked in the
// step cycle, -1 for a fill one cycle ahead of the step.
task automatic step_race(string name, int target, int span);
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = target > 0 ? 5 : 6;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  ctx_t ctx = ctx_make(pt_atp(PT_SV48, root, asid), 0, 0);
  longint unsigned walk_base = target > 0 ? 64'h0000_0000_6400_0000 : 64'h0000_0000_6600_0000;
  longint unsigned pa_base = target > 0 ? 64'h0000_0003_d000_0000 : 64'h0000_0003_e000_0000;
  int read_delay;
  int hits = 0;
  int attempts = 0;
  int walked_after = 0;
  int missing = 0;
  int rel_seen[int];
  string rels = "";
  bit covered[int];
  exact_begin(name);

  // Reads take their data at the address, so a walk whose leaf read began before the remap
  // returns the old page
  precise_memory(20, 1'b1);
  set_ctx(0, ctx);
  if (fencer != 0) set_ctx(fencer, ctx);
  step_warm_region(0, root, walk_base, pa_base + 64'h0100_0000, name);
  step_read_delay(0, root, walk_base + 64'h1e_0000, pa_base + 64'h0200_0000, name, read_delay);
  $display(
      "[%0d] %s: fence at %0d to %0d cycles of the leaf R beat, completion wanted at %0d from the step",
      cycle, name, -span, span, target);

  for (int offset = -span; offset <= span; offset++) begin
    longint unsigned va = walk_base + 64'h1000 * (attempts + 1);
    longint unsigned pa_old = pa_base + 64'h2000 * attempts;
    longint unsigned pa_new = pa_old + 64'h1000;
    longint unsigned leaf;
    longint unsigned target_accept;
    longint unsigned remap_cycle;
    longint unsigned read_start;
    longint unsigned read_beat;
    longint unsigned step_cycle;
    longint unsigned write_cycle;
    step_done_t done;
    step_done_t dones[$];
    bit done_found = 1'b0;
    bit walked;
    bit read_old;
    bit hit;
    string kind;
    int slice = slice_of(va);
    int read_slice;
    int index;
    int actual;
    int rel;
    int id;
    int fid;
    string at;
    attempts++;
    leaf = pt_map(PT_SV48, root, va, pa_old, 0, PTE_LEAF_RWX, cycle);
    step_log_clear();
    step_log_on = 1'b1;

    // Core 0 misses; time the fence from the address of its leaf read
    issue(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
    precise_wait_read(leaf, cycle, 2000, read_slice, index);
    check(index >= 0, $sformatf("%s, offset %0d: the walk read its leaf", name, offset));
    if (index < 0) continue;
    read_start = axi_log[read_slice][index].start_cycle;
    target_accept = read_start + longint'(read_delay + offset);
    while (cycle + 1 < target_accept) tick();

    // Remap the page, then fence it
    remap_cycle = cycle;
    void'(pt_map(PT_SV48, root, va, pa_new, 0, PTE_LEAF_RWX, cycle));
    fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, va, 0, 1, asid, 0, 0, 0));
    wait_req(id);
    wait_fence(fid);
    tick(2);
    step_log_on = 1'b0;
    read_beat = axi_log[read_slice][index].end_cycle;
    read_old = axi_log[read_slice][index].data == pt_make_pte(pa_old, PTE_LEAF_RWX);
    actual = int'(fences[fid].accept_cycle) - int'(read_beat);
    covered[actual] = 1'b1;

    // Find the fence step and the page's first completion in its slice
    step_cycle = step_first(step_steps[slice], fences[fid].accept_cycle);
    dones = step_dones[slice];
    foreach (dones[i])
    if (!done_found && dones[i].at >= reqs[id].accept_cycle) begin
      done = dones[i];
      done_found = 1'b1;
    end
    check(step_cycle != 0 && done_found, $sformatf(
          "%s, offset %0d: the probe saw the fence step (%0d) and the completion (%0d)",
          name,
          actual,
          step_cycle,
          done_found
          ));
    step_marks_match(slice, $sformatf("%s, offset %0d", name, actual));
    if (step_cycle == 0 || !done_found) continue;
    rel = int'(done.at) - int'(step_cycle);
    rel_seen[rel]++;
    write_cycle = step_first(step_writes[slice], done.at);
    at = $sformatf(
        "%s, fence %0d cycles from the leaf R beat, completion %0d from the step",
        name,
        actual,
        rel
    );

    // A completion taken after the step carries the fence's mark, one taken before does not
    check(rel != 0, {at, ": no completion is taken in the step cycle"});
    check(!step_has(step_writes[slice], step_cycle), {at, ": the step is not in a write cycle"});
    check(read_start < remap_cycle && read_old, {at, ": the walk read the old leaf"});
    if (rel > 0) check(done.marked, {at, ": a completion taken after the step is marked"});
    else check(!done.marked, {at, ": a completion taken before the step is not marked"});

    // The in-flight answer is one of the two mappings
    if (reqs[id].ppn != pa_old >> 12)
      expect_ok(id, pa_new, `DZ_SIZE_4K, 0, {at, ": in-flight answer is one of the mappings"});

    // After done, a side that never held the page walks and gets the new mapping
    step_after_done(0, SIDE_I, va, leaf, pa_new, fences[fid].accept_cycle, at, walked);
    if (walked) walked_after++;
    check_map(0, SIDE_D, va + 64'h38, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
              at, ": requesting side after done"});
    if (fencer != 0)
      check_map(fencer, SIDE_D, va + 64'h40, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
                at, ": issuing core after done"});

    // Count the attempts that met the timing of the finding
    if (target > 0) hit = rel == target && read_old;
    else hit = rel == target && done.fill && !done.marked && done.ppn == pa_old >> 12 && read_old;
    if (hit) hits++;
    kind = done.marked ? "marked" : "unmarked";
    if (done.fill) kind = {kind, " fill"};
    if (done.ppn == pa_old >> 12) kind = {kind, " of the old page"};
    if (walked) kind = {kind, ", I side walked"};
    else kind = {kind, ", I side hit a refill"};
    if (hit) kind = {kind, ", condition met"};
    $display("[%0d] %s: offset %0d: step %0d, completion %0d, next write %0d, %s", cycle, name,
             actual, step_cycle, rel, write_cycle == 0 ? 0 : int'(write_cycle - step_cycle),
             kind);
    wait_idle();
  end
  for (int offset = -span; offset <= span; offset++) if (!covered.exists(offset)) missing++;
  foreach (rel_seen[r]) rels = {rels, $sformatf(" %0d (%0d)", r, rel_seen[r])};
  $display("[%0d] %s: completion cycles from the step, with their counts:%s", cycle, name, rels);
  check(missing == 0, $sformatf(
        "%s: fence accepted at every offset from %0d to %0d of the leaf R beat, %0d missing",
        name,
        -span,
        span,
        missing
        ));
  $display(
      "[%0d] %s: %0d offsets in %0d walks, %0d completions %0d from the step, %0d I-side loads walked",
      cycle, name, covered.num(), attempts, hits, target, walked_after);
  check(hits > 0, $sformatf(
        "%s: the page's completion entered %0d from the fence step in %0d of %0d walks",
        name,
        target,
        hits,
        attempts
        ));
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Walk marks one cycle after the fence step: the page's completion enters stage 1 right after
// the step of a single-page fence of that page
task automatic test_model_marks_after_step();
  int span = 8;
  void'($value$plusargs("step_span=%d", span));
  step_race("model_marks_after_step", 1, span);
endtask

// Single-page fence without the fill bypass: the page's fill enters stage 1 one cycle ahead of
// the step of a single-page fence of that page
task automatic test_model_fence_without_bypass();
  int span = 8;
  void'($value$plusargs("step_span=%d", span));
  step_race("model_fence_without_bypass", -1, span);
endtask

// Head register waits out two write cycles: under the load of top_perf_fence, two walks of one
// slice complete back to back and a single-page fence of a held page of that slice reaches the
// head register right after them
task automatic test_model_one_write_cycle();
  string name = "model_one_write_cycle";
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned load_pages[32][$];
  longint unsigned walk_base = 64'h0000_0000_6800_0000;
  longint unsigned pa_base = 64'h0000_0003_f000_0000;
  longint unsigned held;
  longint unsigned held_leaf;
  longint unsigned held_pa;
  longint unsigned pages[$];
  int per_port = 64;
  int slice = 0;
  int second_core = NUM_CORES > 1 ? 1 : 0;
  int second_side = NUM_CORES > 1 ? SIDE_D : SIDE_I;
  int fencer = NUM_CORES > 2 ? 2 : 0;
  int passes = 2;
  int span_before = 10;
  int span_after = 6;
  int read_delay;
  int drain_max = 0;
  int base_span = -1;
  int base_total = -1;
  int hits = 0;
  int hit_worst = -1;
  int waits_seen[int];
  int attempts = 0;
  int next_page = 0;
  void'($value$plusargs("step_passes=%d", passes));
  exact_begin(name);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  for (int c = 0; c < NUM_CORES; c++) begin
    drain_delay[c] = 4 + 2 * c;
    if (drain_delay[c] > drain_max) drain_max = drain_delay[c];
  end

  // Pages of one slice in one 2 MiB region, each in its own set
  for (longint unsigned va = walk_base; va < walk_base + 64'h20_0000; va += 64'h1000)
    if (slice_of(va) == slice) pages.push_back(va);
  held = pages.pop_back();
  held_pa = pa_base + 64'h0010_0000;
  held_leaf = pt_map(PT_SV48, root, held, held_pa, 0, PTE_LEAF_RWX, cycle);
  check_map(0, SIDE_D, held, ACC_LOAD, PRIV_S, 0, held_pa, `DZ_SIZE_4K, 0, {
            name, ": held page fill"});
  step_read_delay(0, root, pages.pop_back(), pa_base + 64'h0020_0000, name, read_delay);

  // The load of top_perf_fence: every port misses its L1 once per 20 cycles on L2-resident pages
  warm_pages(root, per_port, load_pages);
  start_load(load_pages, 20, 1000000);
  tick(200);
  $display("[%0d] %s: %0d pages warm per port, load runs, held page %h in slice %0d", cycle,
           name, per_port, held, slice);

  for (int round = -1; round < passes; round++) begin
    for (int offset = -span_before; offset <= span_after; offset++) begin
      bit baseline = round < 0;
      longint unsigned first;
      longint unsigned second;
      longint unsigned first_leaf;
      longint unsigned second_leaf;
      longint unsigned first_pa = pa_base + 64'h2000 * next_page;
      longint unsigned second_pa = first_pa + 64'h1000;
      longint unsigned second_start = 0;
      longint unsigned second_beat = 0;
      longint unsigned target_accept;
      longint unsigned desc_cycle;
      longint unsigned step_cycle;
      longint unsigned ack_cycle;
      longint unsigned wait_first;
      longint unsigned wait_cycles[$];
      step_done_t dones[$];
      int first_id = -1;
      int second_id = -1;
      int fid;
      int waits;
      int waits_on_writes;
      int span;
      int total;
      int done_gap = 0;
      int actual = 0;
      bit back_to_back = 1'b0;
      bit walked;
      bit hit;
      string at;
      string note;
      if (baseline && offset > -span_before + 3) break;
      if (!baseline && next_page + 2 > pages.size()) break;
      attempts++;
      held_pa += 64'h1000;
      step_log_clear();
      step_log_on = 1'b1;

      // Two walks of the slice from two ports, except for the baseline fences
      if (!baseline) begin
        first  = pages[next_page%pages.size()];
        second = pages[(next_page+1)%pages.size()];
        next_page += 2;
        first_leaf  = pt_map(PT_SV48, root, first, first_pa, 0, PTE_LEAF_RWX, cycle);
        second_leaf = pt_map(PT_SV48, root, second, second_pa, 0, PTE_LEAF_RWX, cycle);
        issue(0, SIDE_D, first, ACC_LOAD, PRIV_S, 0, first_id);
        issue(second_core, second_side, second, second_side == SIDE_I ? ACC_FETCH : ACC_LOAD,
              PRIV_S, 0, second_id);
        for (int k = 0; k < 2; k++) begin
          int read_slice;
          int index;
          precise_wait_read(k == 0 ? first_leaf : second_leaf, cycle - 2, 2000, read_slice,
                            index);
          check(index >= 0, $sformatf("%s: walk %0d of offset %0d read its leaf", name, k, offset
                ));
          if (index >= 0 && axi_log[read_slice][index].start_cycle > second_start)
            second_start = axi_log[read_slice][index].start_cycle;
        end
        target_accept = second_start + longint'(read_delay + offset);
        while (cycle + 1 < target_accept) tick();
      end

      // Remap the held page and fence it
      void'(pt_map(PT_SV48, root, held, held_pa, 0, PTE_LEAF_RWX, cycle));
      fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, held, 0, 1, 1, 0, 0, 0));
      wait_fence(fid);
      if (!baseline) begin
        wait_req(first_id);
        wait_req(second_id);
      end
      tick(2);
      step_log_on = 1'b0;

      // Phase 1 in the slice: descriptor, waits of the head register, step and acknowledgement
      desc_cycle  = step_first(step_descs[slice], fences[fid].accept_cycle);
      step_cycle  = step_first(step_steps[slice], desc_cycle);
      ack_cycle   = step_first(step_acks[slice], step_cycle);
      check(desc_cycle != 0 && step_cycle != 0 && ack_cycle != 0, $sformatf(
            "%s: the probe saw the descriptor (%0d), step (%0d) and acknowledgement (%0d)",
            name,
            desc_cycle,
            step_cycle,
            ack_cycle
            ));
      step_marks_match(slice, name);
      waits = step_count(step_waits[slice], desc_cycle, step_cycle);
      waits_on_writes = 0;
      wait_cycles = step_waits[slice];
      foreach (wait_cycles[i])
      if (wait_cycles[i] >= desc_cycle && wait_cycles[i] <= step_cycle && step_has(
              step_writes[slice], wait_cycles[i]
          ))
        waits_on_writes++;
      span  = int'(ack_cycle) - int'(desc_cycle);
      total = int'(fences[fid].done_cycle) - int'(fences[fid].present_cycle);
      waits_seen[waits]++;

      // Completions of the two walks, taken in consecutive cycles
      if (!baseline) begin
        longint unsigned taken[$];
        dones = step_dones[slice];
        foreach (dones[i])
        if (dones[i].at >= reqs[first_id].accept_cycle && dones[i].fill)
          taken.push_back(dones[i].at);
        if (taken.size() >= 2) begin
          done_gap = int'(taken[1] - taken[0]);
          back_to_back = done_gap == 1 && taken[1] < step_cycle;
        end
        for (int s = 0; s < NUM_SLICES; s++)
        foreach (axi_log[s][i])
        if (!axi_log[s][i].atomic && axi_log[s][i].addr == second_leaf &&
            axi_log[s][i].start_cycle == second_start)
          second_beat = axi_log[s][i].end_cycle;
        if (second_start == 0 || second_beat == 0) second_beat = second_start + read_delay;
        actual = int'(fences[fid].accept_cycle) - int'(second_beat);
      end
      at = baseline ? $sformatf("%s, baseline fence %0d", name, attempts) :
          $sformatf("%s, fence %0d cycles from the second leaf R beat", name, actual);

      // The head register waits only on write cycles, and at most two
      check(waits <= 2, $sformatf(
            "%s: the head register waited %0d cycles, at most two", at, waits));
      check(waits_on_writes == waits, $sformatf(
            "%s: each of the %0d waits of the head register is a write cycle (%0d are)",
            at,
            waits,
            waits_on_writes
            ));
      check(!step_has(step_writes[slice], step_cycle), {at, ": the step is not in a write cycle"
            });
      hit = !baseline && waits == 2 && waits_on_writes == 2 && back_to_back;
      wait_first = step_first(step_waits[slice], desc_cycle);
      note = hit ? ", condition met" : "";
      $display(
          "[%0d] %s: descriptor %0d, %0d waits from %0d, step %0d, acknowledgement %0d, fills %0d apart, fence %0d cycles%s",
          cycle, at, desc_cycle, waits, wait_first, step_cycle, ack_cycle, done_gap, total, note);

      // Baseline fences wait for no write cycle
      if (baseline && waits == 0) begin
        if (base_span < 0 || span < base_span) base_span = span;
        if (base_total < 0 || total < base_total) base_total = total;
      end

      // The two write cycles lengthen phase 1, and the fence still meets its target
      if (hit) begin
        hits++;
        if (total > hit_worst) hit_worst = total;
        check(base_span >= 0 && span == base_span + 2, $sformatf(
              "%s: phase 1 in the slice takes %0d cycles, the baseline %0d plus both write cycles",
              at,
              span,
              base_span
              ));
        check(base_total >= 0 && total >= base_total + 2, $sformatf(
              "%s: the fence takes %0d cycles, at least the baseline %0d plus both write cycles",
              at,
              total,
              base_total
              ));
        $display("[%0d] %s: fence time %0d, %0d beyond the baseline, %0d beyond drain", cycle,
                 at, total, total - base_total, total - drain_max);
      end
      check(total - drain_max <= 32, $sformatf(
            "%s: fence done %0d cycles after it was presented, %0d beyond drain, target 32",
            at,
            total,
            total - drain_max
            ));

      // After done the held page walks again, and the walked pages keep their answers
      step_after_done(0, SIDE_I, held, held_leaf, held_pa, fences[fid].accept_cycle, at, walked);
      if (!baseline) begin
        expect_ok(first_id, first_pa, `DZ_SIZE_4K, 0, {at, ": first walked page"});
        expect_ok(second_id, second_pa, `DZ_SIZE_4K, 0, {at, ": second walked page"});
      end
      tick(20 + $urandom_range(20));
    end
  end
  load_running = 0;
  wait fork;
  foreach (waits_seen[w])
    $display("[%0d] %s: %0d fences waited %0d cycles", cycle, name, waits_seen[w], w);
  $display("[%0d] %s: %0d fences, %0d waited out two write cycles of back-to-back fills", cycle,
           name, attempts, hits);
  check(base_span >= 0, $sformatf("%s: a baseline fence waited for no write cycle", name));
  check(hits > 0, $sformatf(
        "%s: the head register waited out two back-to-back fills in %0d of %0d fences",
        name,
        hits,
        attempts
        ));
  if (hits > 0)
    measure("two_write_cycles_single_fence_latency_minus_drain", hit_worst - drain_max, 32,
            "cycles");
  axi_log_on = 1'b0;
  bfm_defaults();
endtask
