// Protocol model counterexamples as directed tests, included in tb_top

// The counterexamples need two cores and two slices; a smaller build cannot run them
function automatic bit model_size_ok(string name);
  check(NUM_CORES >= 2 && NUM_SLICES >= 2, $sformatf(
        "%s needs two cores and two slices, this build has %0d and %0d", name, NUM_CORES, NUM_SLICES
        ));
  return NUM_CORES >= 2 && NUM_SLICES >= 2;
endfunction

// Find a page near a base that hashes to a slice, stepping by 4 KiB
function automatic longint unsigned page_in_slice(longint unsigned base, int slice);
  longint unsigned va = base;
  while (slice_of(va) != slice) va += 64'h1000;
  return va;
endfunction

// Index of the first AXI read of an address in a slice's log at or after a cycle, or -1
function automatic int axi_read_index(int slice, longint unsigned addr, longint unsigned from);
  foreach (axi_log[slice][i])
  if (!axi_log[slice][i].atomic && axi_log[slice][i].addr == addr &&
        axi_log[slice][i].start_cycle >= from)
    return i;
  return -1;
endfunction

// First cycle at or before a limit in which a PTE word holds a bit, or 0
function automatic longint unsigned first_cycle_with(longint unsigned addr, longint unsigned bits,
                                                     longint unsigned first, longint unsigned last);
  cycle_q_t edits;
  mem_edit_cycles(addr, first, last, edits);
  foreach (edits[i]) if ((mem_read_at(addr, edits[i]) & bits) == bits) return edits[i];
  return 0;
endfunction

// Abandoned walk answers its core: a walk marked while reading finds A clear
task automatic test_model_abandoned();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 21;
  int offsets[5] = '{0, 10, 30, 45, 60};
  int accesses[5] = '{ACC_LOAD, ACC_STORE, ACC_LOAD, ACC_STORE, ACC_LOAD};
  if (!model_size_ok("model_abandoned")) return;
  slow_memory(50);
  axi_log_on = 1'b1;
  set_ctx(1, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  foreach (offsets[v]) begin
    longint unsigned va = 64'h0000_0000_4800_0000 + 64'h1000 * v;
    longint unsigned pa = 64'h5_4800_0000 + 64'h1000 * v;
    longint unsigned pte_addr;
    longint unsigned a_cycle;
    int slice = slice_of(va);
    int read_index;
    int id;
    int fid;
    int busy_fids[$];
    string what = $sformatf(
        "abandoned walk, %s, fence %0d cycles after the leaf read",
        access_name(
            accesses[v]
        ),
        offsets[v]
    );
    $display("[%0d] model_abandoned: %s", cycle, what);
    pte_addr = pt_map(PT_SV48, root, va, pa, 0, PTE_V | PTE_R | PTE_W | PTE_X, cycle);
    axi_log[slice].delete();

    // Core 1 misses; wait until its walk has issued the leaf read
    issue(1, SIDE_D, va + 64'h8, accesses[v], PRIV_S, 0, id);
    read_index = -1;
    for (int waited = 0; waited < 5000 && read_index < 0; waited++) begin
      tick();
      read_index = axi_read_index(slice, pte_addr, 0);
    end
    check(read_index >= 0, {what, ": the walk issued its leaf read"});
    tick(offsets[v]);

    // Keep another slice busy with ASID-wide sweeps, then fence the page from core 0
    for (int c = 2; c < NUM_CORES && c < 4; c++)
    busy_fids.push_back(fence_push(c, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 100 + c, 0, 0, 0)));
    fid = fence_push(0, fence_make(`DZ_FENCE_SFENCE, va, 0, 0, asid, 0, 0, 0));
    wait_fence(fid);
    wait_req(id);
    foreach (busy_fids[i]) wait_fence(busy_fids[i]);

    // One valid answer, and the PTE shows A (and D for a store) before it
    expect_ok(id, pa, `DZ_SIZE_4K, 0, what);
    expect_model_at(id, reqs[id].rsp_cycle, {what, " (model at the response)"});
    a_cycle = first_cycle_with(
        pte_addr,
        PTE_A | (accesses[v] == ACC_STORE ? PTE_D : 0),
        reqs[id].accept_cycle,
        reqs[id].rsp_cycle
    );
    check(
        a_cycle != 0 && a_cycle <= reqs[id].rsp_cycle, $sformatf(
        "%s: PTE update in memory at cycle %0d, response at %0d", what, a_cycle, reqs[id].rsp_cycle
        ));
    $display("[%0d] model_abandoned: fence accepted %0d done %0d, leaf read at %0d, response %0d",
             cycle, fences[fid].accept_cycle, fences[fid].done_cycle,
             axi_log[slice][read_index].start_cycle, reqs[id].rsp_cycle);
    wait_idle();
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Request held in the slice refills a recycled ASID
task automatic test_model_held_refill();
  longint unsigned root_old = pt_new_root(PT_SV48);
  longint unsigned root_new = pt_new_root(PT_SV48);
  longint unsigned root_busy = pt_new_root(PT_SV48);
  longint unsigned root_other = pt_new_root(PT_SV48);
  longint unsigned page;
  longint unsigned old_pa = 64'h5_5000_0000;
  longint unsigned new_pa = 64'h5_5100_0000;
  longint unsigned leaf_old;
  longint unsigned busy_pages[$];
  int slice;
  int held;
  int id;
  int fid;
  int read_index;
  bit error;
  if (!model_size_ok("model_held_refill")) return;
  check(NUM_CORES >= 4, "model_held_refill needs four cores to fill the MSHRs of a slice");
  if (NUM_CORES < 4) return;

  // Core 1 shares core 0's ASID domain, so it can hit what core 0's miss fills
  u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4), 32'h0, 4'hf, error);
  do_fence(1, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);

  // Page P in slice S, old and new tables, and pages of S that keep its MSHRs busy
  page = page_in_slice(64'h0000_0000_4a00_0000, 0);
  slice = slice_of(page);
  leaf_old = pt_map(PT_SV48, root_old, page, old_pa, 0, PTE_LEAF_RWX, cycle);
  void'(pt_map(PT_SV48, root_new, page, new_pa, 0, PTE_LEAF_RWX, cycle));
  for (int k = 0; busy_pages.size() < 4 * MSHR_ENTRIES; k++) begin
    longint unsigned va = 64'h0000_0000_4b00_0000 + 64'h1000 * k;
    if (slice_of(va) == slice) begin
      busy_pages.push_back(va);
      void'(pt_map(PT_SV48, root_busy, va, 64'h5_5200_0000 + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle));
    end
  end
  for (int c = 2; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root_busy, 7), 0, 0));
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root_old, 5), 0, 0));
  set_ctx(1, ctx_make(pt_atp(PT_SV48, root_other, 9), 0, 0));
  slow_memory(200);
  axi_log_on = 1'b1;
  axi_log[slice].delete();

  // Fill every MSHR of S from cores 2 and up, then core 0 misses on P under ASID 5
  $display("[%0d] model_held_refill: page %h in slice %0d, %0d busy pages", cycle, page, slice,
           busy_pages.size());
  foreach (busy_pages[k]) begin
    int core = 2 + k % (NUM_CORES - 2);
    if (k < 8 * (NUM_CORES - 2))
      issue(core, (k / (NUM_CORES - 2)) % 2, busy_pages[k],
            (k / (NUM_CORES - 2)) % 2 ? ACC_LOAD : ACC_FETCH, PRIV_S, 0, id);
  end
  tick(30);
  issue(0, SIDE_D, page + 64'h8, ACC_LOAD, PRIV_S, 0, held);

  // Core 0 leaves the address space; core 1 recycles ASID 5 with new tables
  tick(10);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root_other, 6), 0, 0));
  do_fence(1, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 5, 0, 0, 0), fid);
  read_index = axi_read_index(slice, leaf_old, 0);
  check(read_index < 0 || axi_log[slice][read_index].start_cycle > fences[fid].accept_cycle,
        $sformatf(
        "held request: its walk of the old tables started after the fence (read at %0d, fence %0d)",
        read_index < 0 ? -1 : longint'(axi_log[slice][read_index].start_cycle),
        fences[fid].accept_cycle
        ));
  set_ctx(1, ctx_make(pt_atp(PT_SV48, root_new, 5), 0, 0));
  translate(1, SIDE_D, page + 64'h10, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, new_pa, `DZ_SIZE_4K, 0, "held request: core 1 under the recycled ASID");

  // Once the held request is answered, nothing of the old tables may hit
  wait_idle(200000);
  axi_log_on = 1'b0;
  read_index = axi_read_index(slice, leaf_old, 0);
  check(read_index >= 0 && axi_log[slice][read_index].start_cycle > fences[fid].accept_cycle,
        $sformatf(
        "held request: it walked the old tables after the fence (read index %0d)", read_index));
  expect_ok(held, old_pa, `DZ_SIZE_4K, 0, "held request: answered under its own context");
  translate(1, SIDE_I, page + 64'h18, ACC_FETCH, PRIV_S, 0, id);
  expect_ok(id, new_pa, `DZ_SIZE_4K, 0, "held request: core 1 fetch afterwards");
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root_new, 5), 0, 0));
  translate(0, SIDE_D, page + 64'h20, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, new_pa, `DZ_SIZE_4K, 0, "held request: core 0 load afterwards");
  translate(0, SIDE_I, page + 64'h28, ACC_FETCH, PRIV_S, 0, id);
  expect_ok(id, new_pa, `DZ_SIZE_4K, 0, "held request: core 0 fetch afterwards");
  u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4), 32'h1, 4'hf, error);
  do_fence(1, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);
  bfm_defaults();
endtask

// Walk context released before the A/D write completes
task automatic test_model_released_ctx();
  longint unsigned root = pt_new_root(PT_SV48);
  guest_t g;
  int asid = 23;
  if (!model_size_ok("model_released_ctx")) return;
  if (SVADU_EN == 0) return;
  if (HYP_EN != 0) g = guest_new(PT_SV48, PT_SV48X4, 24, 25);
  set_ctx(1, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));

  // Read data at once, write response 100 cycles later
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = 1;
    axi_cfg[s].r_latency_max = 1;
    axi_cfg[s].b_latency_min = 100;
    axi_cfg[s].b_latency_max = 100;
  end
  axi_log_on = 1'b1;
  for (int v = 0; v < (HYP_EN != 0 ? 4 : 2); v++) begin
    longint unsigned va = 64'h0000_0000_4c00_0000 + 64'h1000 * v;
    longint unsigned pa = 64'h5_4c00_0000 + 64'h1000 * v;
    longint unsigned pte_addr;
    bit virt = v >= 2;
    int access = v % 2 == 0 ? ACC_STORE : ACC_LOAD;
    int slice = slice_of(va);
    int atomic_index = -1;
    int id;
    int fid;
    fence_t fence;
    string what = $sformatf(
        "released context, %s, %s",
        virt ? "VS stage" : "single stage",
        v % 2 == 0 ? "D update" : "A update"
    );
    $display("[%0d] model_released_ctx: %s", cycle, what);
    if (virt) begin
      longint unsigned leaf_gpa = guest_map(
          g,
          va,
          64'h1_4c00_0000 + 64'h1000 * v,
          0,
          v % 2 == 0 ? (PTE_V | PTE_R | PTE_W | PTE_U | PTE_A) : (PTE_V | PTE_R | PTE_W | PTE_U),
          pa,
          0,
          PTE_GSTAGE
      );
      pte_addr = pt_gpa_to_pa(g.gmode, g.groot, leaf_gpa);
      set_ctx(1, guest_ctx(g));
      fence = fence_make(`DZ_FENCE_HVVMA, va, 0, 0, g.asid, 0, g.vmid, 0);
    end else begin
      pte_addr = pt_map(
          PT_SV48,
          root,
          va,
          pa,
          0,
          v % 2 == 0 ? (PTE_V | PTE_R | PTE_W | PTE_A) : (PTE_V | PTE_R | PTE_W),
          cycle
      );
      fence = fence_make(`DZ_FENCE_SFENCE, va, 0, 0, asid, 0, 0, 0);
    end
    axi_log[slice].delete();

    // Fence the page from core 0 as soon as core 1 is answered
    issue(1, SIDE_D, va + 64'h8, access, virt ? PRIV_U : PRIV_S, virt, id);
    for (int waited = 0; waited < 5000 && !reqs[id].answered; waited++) tick();
    fid = fence_push(0, fence);
    wait_fence(fid);
    wait_req(id);
    foreach (axi_log[slice][i])
    if (axi_log[slice][i].atomic && axi_log[slice][i].addr == pte_addr) atomic_index = i;
    check(atomic_index >= 0, {what, ": the walk issued an AtomicCompare"});
    if (atomic_index >= 0) begin
      axi_rec_t rec = axi_log[slice][atomic_index];
      check(rec.b_cycle != 0 && fences[fid].done_cycle > rec.b_cycle, $sformatf(
            "%s: fence done at %0d after the write response at %0d (read data at %0d, answer %0d)",
            what,
            fences[fid].done_cycle,
            rec.b_cycle,
            rec.end_cycle,
            reqs[id].rsp_cycle
            ));
    end
    expect_ok(id, pa, `DZ_SIZE_4K, 0, what);
    wait_idle();
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Paths of the sweep engines, sorted, so that the index is the slice number
string probe_paths[$];

function automatic void probe_learn();
  probe_paths.delete();
  foreach (dz_probe_pkg::sweep_reads[i]) begin
    bit known = 0;
    foreach (probe_paths[j]) if (probe_paths[j] == dz_probe_pkg::sweep_reads[i].path) known = 1;
    if (!known) probe_paths.push_back(dz_probe_pkg::sweep_reads[i].path);
  end
  probe_paths.sort();
endfunction

function automatic int probe_slice(string path);
  foreach (probe_paths[j]) if (probe_paths[j] == path) return j;
  return -1;
endfunction

// Cycle of a probe stamp, in the count the BFMs use for handshakes
function automatic longint unsigned probe_cycle(longint unsigned stamp);
  return (stamp - 1) / 2;
endfunction

task automatic wait_sweeps_idle();
  logic [31:0] status;
  bit error;
  int waited = 0;
  do begin
    u_apb.read(`DZ_REG_STATUS, status, error);
    waited++;
  end while (status[7:4] != 0 && waited < 5000);
  check(status[7:4] == 0, "every sweep finished");
endtask

// Sweep read compared with the filter too early: fence a second ASID around a sweep read of set X
task automatic test_model_sweep_race();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned page = 64'h0000_0000_4d00_0000;
  int slice_bits = NUM_SLICES == 4 ? 2 : NUM_SLICES == 2 ? 1 : 0;
  int set_x;
  int trigger_set;
  int slice;
  int id;
  int fid;
  longint unsigned pte_addr;
  if (NUM_SLICES > 1 && !model_size_ok("model_sweep_race")) return;
  slice = slice_of(page);
  set_x = int'((page >> (12 + slice_bits)) & ((64'h1 << SET_BITS) - 1));
  trigger_set = (set_x + (1 << SET_BITS) - 4) % (1 << SET_BITS);
  pte_addr = pt_map(PT_SV48, root, page, 64'h5_4d00_0000, 0, PTE_LEAF_RWX, cycle);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 2), 0, 0));
  dz_probe_pkg::sweep_log_on = 1'b1;

  // Learn the probe paths: one ASID-wide fence sweeps every slice
  do_fence(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 1, 0, 0, 0), fid);
  wait_sweeps_idle();
  $display("[%0d] model_sweep_race: page %h, slice %0d, set %0d, %0d sweep reads seen", cycle,
           page, slice, set_x, dz_probe_pkg::sweep_reads.size());
  probe_learn();
  check(probe_paths.size() == NUM_SLICES, $sformatf(
        "the probe sees one sweep engine per slice (%0d)", probe_paths.size()));
  foreach (probe_paths[j])
    $display("[%0d] model_sweep_race: slice %0d is %s", cycle, j, probe_paths[j]);

  for (int offset = 0; offset < 16; offset++) begin
    longint unsigned pa_next = 64'h5_4e00_0000 + 64'h1000 * offset;
    longint unsigned trigger_cycle = 0;
    int seen_before;
    string what = $sformatf(
        "sweep race, fence %0d cycles after the sweep read of set %0d", offset, trigger_set
    );

    // Fill ASID 2's translation into set X of its slice
    translate(0, SIDE_D, page + 64'h8 * offset, ACC_LOAD, PRIV_S, 0, id);
    expect_model(id, {what, ": fill"});

    // Start a sweep for ASID 1 and wait for its read of the set four before X
    dz_probe_pkg::sweep_reads.delete();
    seen_before = 0;
    fid = fence_push(NUM_CORES > 1 ? 1 : 0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 1, 0, 0, 0));
    for (int waited = 0; waited < 5000 && trigger_cycle == 0; waited++) begin
      tick();
      for (int i = seen_before; i < dz_probe_pkg::sweep_reads.size(); i++)
      if (trigger_cycle == 0 && dz_probe_pkg::sweep_reads[i].set == trigger_set &&
            (NUM_SLICES == 1 || probe_slice(
              dz_probe_pkg::sweep_reads[i].path
          ) == slice))
        trigger_cycle = probe_cycle(dz_probe_pkg::sweep_reads[i].stamp);
      seen_before = dz_probe_pkg::sweep_reads.size();
    end
    check(trigger_cycle != 0, {what, ": the sweep read the trigger set"});
    while (cycle < trigger_cycle + offset) tick();

    // Move the page, then fence ASID 2 across the sweep
    mem_write(pte_addr, pt_make_pte(pa_next, PTE_LEAF_RWX), cycle);
    do_fence(2 % NUM_CORES, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 2, 0, 0, 0), fid);
    foreach (dz_probe_pkg::sweep_reads[i])
    if (dz_probe_pkg::sweep_reads[i].set == set_x && (NUM_SLICES == 1 || probe_slice(
            dz_probe_pkg::sweep_reads[i].path
        ) == slice))
      $display(
          "[%0d] model_sweep_race: offset %0d: set %0d read at %0d, fence accepted %0d",
          cycle,
          offset,
          set_x,
          probe_cycle(
              dz_probe_pkg::sweep_reads[i].stamp
          ),
          fences[fid].accept_cycle
      );

    // After done, the page must walk again and return the new mapping, on both sides
    translate(0, SIDE_I, page + 64'h200 + 64'h8 * offset, ACC_FETCH, PRIV_S, 0, id);
    expect_ok(id, pa_next, `DZ_SIZE_4K, 0, {what, ": fetch after done"});
    translate(0, SIDE_D, page + 64'h100 + 64'h8 * offset, ACC_LOAD, PRIV_S, 0, id);
    expect_ok(id, pa_next, `DZ_SIZE_4K, 0, {what, ": load after done"});
    wait_idle();
    wait_sweeps_idle();
  end
  dz_probe_pkg::sweep_log_on = 1'b0;
endtask

// Slot marked without limit: address fences back to back from every other core during one slow miss
task automatic test_model_starve();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_4f00_0000;
  longint unsigned starts[$];
  longint unsigned guard_first;
  int last_fence[MAX_CORES];
  int fences_sent = 0;
  int accepted_during = 0;
  int restart_limit = GUARD_RESTARTS + NUM_CORES;
  int restarts;
  int id;
  if (!model_size_ok("model_starve")) return;
  void'(pt_map(PT_SV48, root, va, 64'h5_4f00_0000, 0, PTE_LEAF_RWX, cycle));
  slow_memory(150);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 31), 0, 0));
  axi_log_on = 1'b1;
  for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
  for (int c = 0; c < MAX_CORES; c++) last_fence[c] = -1;
  issue(0, SIDE_D, va + 64'h8, ACC_LOAD, PRIV_S, 0, id);
  while (!reqs[id].accepted) tick();
  $display("[%0d] model_starve: miss accepted, %0d cores fence back to back", cycle, NUM_CORES - 1);

  // Keep one address fence of the miss's ASID queued on every other core until the miss is answered
  for (int waited = 0; waited < 60000 && !reqs[id].answered; waited++) begin
    for (int c = 1; c < NUM_CORES; c++) begin
      if (last_fence[c] < 0 || fences[last_fence[c]].accepted) begin
        if (last_fence[c] < 0 || fences[last_fence[c]].done) begin
          last_fence[c] = fence_push(
              c,
              fence_make(
                  `DZ_FENCE_SFENCE, 64'h0000_0000_5000_0000 + 64'h1000 * c, 0, 0, 31, 0, 0, 0)
          );
          fences_sent++;
        end
      end
    end
    tick();
  end
  check(reqs[id].answered, $sformatf(
        "starve: the miss is answered while %0d cores fence back to back (%0d fences sent)",
        NUM_CORES - 1,
        fences_sent
        ));
  wait_idle(200000);

  // The guard counts restarts of the miss, each a walk from its first PTE, not fences
  foreach (fences[f])
    if (fences[f].accepted && fences[f].accept_cycle > reqs[id].accept_cycle &&
        fences[f].accept_cycle < reqs[id].rsp_cycle)
      accepted_during++;
  walk_starts(id, starts);
  restarts = starts.size() - 1;
  guard_first = guard_seen_from(reqs[id].accept_cycle);
  $display(
      "[%0d] model_starve: %0d fences sent, %0d accepted during the miss, %0d walks of the miss, guard first seen at %0d, latency %0d",
      cycle, fences_sent, accepted_during, starts.size(), guard_first, latency(id));
  check(starts.size() > 0 && restarts <= restart_limit, $sformatf(
        "starve: the miss restarted %0d times, at most %0d", restarts, restart_limit));
  check(restarts < GUARD_RESTARTS || guard_first != 0, $sformatf(
        "starve: guard seen at the fence ports after %0d restarts", restarts));
  check(guard_first == 0 || (starts.size() >= GUARD_RESTARTS && guard_first > starts[GUARD_RESTARTS-1]),
        $sformatf("starve: guard held fences off only after the eighth restart (first seen at %0d)",
                  guard_first));
  expect_ok(id, 64'h5_4f00_0000, `DZ_SIZE_4K, 0, "starve: the answer");
  axi_log_on = 1'b0;
  bfm_defaults();
endtask
