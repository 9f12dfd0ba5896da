// Cases of the second design review, included in tb_top

task automatic slow_memory(int latency);
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = latency;
    axi_cfg[s].r_latency_max = latency;
  end
endtask

// (a) satp changes root under the same ASID with a miss in flight, then SFENCE.VMA ASID
task automatic test_asid_reuse_inflight();
  longint unsigned root_a = pt_new_root(PT_SV48);
  longint unsigned root_c = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_4400_0000;
  int in_flight;
  int fid;
  int id;
  void'(pt_map(PT_SV48, root_a, va, 64'h5_a000_0000, 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root_c, va, 64'h5_c000_0000, 0, PTE_LEAF_RWX, cycle));
  slow_memory(40);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root_a, 5), 0, 0));
  issue(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, in_flight);
  ctx_push(0, ctx_make(pt_atp(PT_SV48, root_c, 5), 0, 0));
  tick(10);
  do_fence(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 5, 0, 0, 0), fid);
  wait_req(in_flight);
  expect_model(in_flight, "(a) the miss in flight completes under root A");
  for (int k = 0; k < 4; k++) begin
    translate(0, k % 2, va + 64'h8 * k, k % 2 ? ACC_LOAD : ACC_FETCH, PRIV_S, 0, id);
    expect_model(id, "(a) after done, root C's translation (model)");
    expect_ok(id, 64'h5_c000_0000, `DZ_SIZE_4K, 0, "(a) after done, root C's translation");
  end
  bfm_defaults();
endtask

// (b) two cores, one ASID, two roots, default domains
task automatic test_asid_domains();
  longint unsigned root_a = pt_new_root(PT_SV48);
  longint unsigned root_b = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_4500_0000;
  int id0;
  int id1;
  if (NUM_CORES < 2) begin
    $display("[%0d] asid_domains: needs two cores, checks one core against two ASIDs", cycle);
    return;
  end
  for (int k = 0; k < 4; k++) begin
    void'(pt_map(
        PT_SV48,
        root_a,
        va + 64'h1000 * k,
        64'h5_a100_0000 + 64'h1000 * k,
        0,
        PTE_LEAF_RWX | (k == 3 ? PTE_G : 0),
        cycle
    ));
    void'(pt_map(
        PT_SV48,
        root_b,
        va + 64'h1000 * k,
        64'h5_b100_0000 + 64'h1000 * k,
        0,
        PTE_LEAF_RWX | (k == 3 ? PTE_G : 0),
        cycle
    ));
  end
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root_a, 7), 0, 0));
  set_ctx(1, ctx_make(pt_atp(PT_SV48, root_b, 7), 0, 0));

  // At once, then one after the other, global page included
  for (int k = 0; k < 4; k++) begin
    issue(0, SIDE_D, va + 64'h1000 * k, ACC_LOAD, PRIV_S, 0, id0);
    issue(1, SIDE_D, va + 64'h1000 * k, ACC_LOAD, PRIV_S, 0, id1);
    wait_req(id0);
    wait_req(id1);
    expect_ok(id0, 64'h5_a100_0000 + 64'h1000 * k, `DZ_SIZE_4K, 0, "(b) core 0 at once");
    expect_ok(id1, 64'h5_b100_0000 + 64'h1000 * k, `DZ_SIZE_4K, 0, "(b) core 1 at once");
    translate(1, SIDE_I, va + 64'h1000 * k, ACC_FETCH, PRIV_S, 0, id1);
    expect_ok(id1, 64'h5_b100_0000 + 64'h1000 * k, `DZ_SIZE_4K, 0, "(b) core 1 fetch later");
    translate(0, SIDE_I, va + 64'h1000 * k, ACC_FETCH, PRIV_S, 0, id0);
    expect_ok(id0, 64'h5_a100_0000 + 64'h1000 * k, `DZ_SIZE_4K, 0, "(b) core 0 fetch later");
  end
endtask

// (c) vsatp Bare then Sv48 with ASID 0: the G-stage-only entry must not be used; +stage_modes=sv57
// runs it with Sv57 over Sv57x4
task automatic test_vsatp_bare_to_paged();
  guest_t g;
  longint unsigned va = 64'h0000_0001_1000_0000;
  string modes;
  int id;
  if (HYP_EN == 0) return;
  if ($value$plusargs("stage_modes=%s", modes) && modes == "sv57") begin
    $display("[%0d] vsatp_bare_to_paged: Sv57 over Sv57x4", cycle);
    g = guest_new(PT_SV57, PT_SV57X4, 0, 3);
  end else begin
    g = guest_new(PT_SV48, PT_SV48X4, 0, 3);
  end
  void'(pt_map(g.gmode, g.groot, va, 64'h5_c100_0000, 0, PTE_GSTAGE, cycle));
  void'(guest_map(g, va, 64'h1_2200_0000, 0, PTE_LEAF_URWX, 64'h5_c200_0000, 0, PTE_GSTAGE));
  set_ctx(0, ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid)));
  for (int k = 0; k < 2; k++) begin
    translate(0, SIDE_D, va + 64'h10, ACC_LOAD, PRIV_S, 1, id);
    expect_ok(id, 64'h5_c100_0000, `DZ_SIZE_4K, 0, "(c) vsatp Bare, G stage only");
    translate(0, SIDE_I, va + 64'h10, ACC_FETCH, PRIV_U, 1, id);
    expect_ok(id, 64'h5_c100_0000, `DZ_SIZE_4K, 0, "(c) vsatp Bare, G stage only, fetch");
  end
  set_ctx(0, ctx_make(0, pt_atp(g.vsmode, g.vsroot, 0), pt_atp(g.gmode, g.groot, g.vmid)));
  translate(0, SIDE_D, va + 64'h10, ACC_LOAD, PRIV_U, 1, id);
  expect_model(id, "(c) vsatp paged ASID 0 (model)");
  expect_ok(id, 64'h5_c200_0000, `DZ_SIZE_4K, 0, "(c) vsatp paged ASID 0, load");
  translate(0, SIDE_I, va + 64'h10, ACC_FETCH, PRIV_U, 1, id);
  expect_ok(id, 64'h5_c200_0000, `DZ_SIZE_4K, 0, "(c) vsatp paged ASID 0, fetch");
  set_ctx(0, ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid)));
  translate(0, SIDE_D, va + 64'h18, ACC_LOAD, PRIV_S, 1, id);
  expect_ok(id, 64'h5_c100_0000, `DZ_SIZE_4K, 0, "(c) back to vsatp Bare");
endtask

// (d) an AtomicCompare delayed 200 cycles while an HFENCE.GVMA runs
task automatic test_fence_waits_ad_update();
  guest_t g;
  longint unsigned va = 64'h0000_0000_4600_0000;
  int id;
  int fid;
  int slice;
  int atomic_index;
  if (HYP_EN == 0 || SVADU_EN == 0) return;
  g = guest_new(PT_SV48, PT_SV48X4, 2, 4);
  void'(guest_map(
      g, va, 64'h1_3300_0000, 0, PTE_V | PTE_R | PTE_W | PTE_U, 64'h5_d000_0000, 0, PTE_GSTAGE
  ));
  set_ctx(0, guest_ctx(g));
  slice = slice_of(va);
  axi_cfg[slice].atomic_delay = 200;
  axi_log_on = 1'b1;
  axi_log[slice].delete();
  issue(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, id);

  // Wait for the AtomicCompare's data, then fence
  atomic_index = -1;
  for (int waited = 0; waited < 2000 && atomic_index < 0; waited++) begin
    tick();
    foreach (axi_log[slice][i]) if (axi_log[slice][i].atomic) atomic_index = i;
  end
  check(atomic_index >= 0, "(d) the walk issued an AtomicCompare");
  do_fence(NUM_CORES > 1 ? 1 : 0, fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 4, 0), fid);
  if (atomic_index >= 0) begin
    axi_rec_t rec = axi_log[slice][atomic_index];
    check(
        rec.end_cycle != 0 && rec.b_cycle != 0 && fences[fid].done_cycle > rec.end_cycle &&
                fences[fid].done_cycle > rec.b_cycle,
        $sformatf(
        "(d) done at %0d after the atomic's R at %0d and B at %0d",
        fences[fid].done_cycle,
        rec.end_cycle,
        rec.b_cycle
        ));
  end
  wait_req(id);
  expect_model(id, "(d) the walk's answer");
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// (e) covering fences for as long as one slow miss is outstanding, every 375 cycles, then back to
// back. Every walk is longer than the gap, so each one is restarted until the guard holds the fences
// off. Back to back, many fences land on one walk, and the guard must still wait for eight restarts.
task automatic starve_case(string what, longint unsigned va, longint unsigned pa, int gap);
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned starts[$];
  longint unsigned guard_first;
  longint unsigned limit;
  int restart_limit = GUARD_RESTARTS + NUM_CORES;
  int restarts;
  int id;
  int fid;
  int fences_sent = 0;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  void'(pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX, cycle));
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
  guard_spans.delete();

  // Allow every restart the guard permits as a full four-read walk, twice over
  limit = 2 * (restart_limit + 1) * 4 * (150 + 4);
  issue(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
  while (!reqs[id].accepted) tick();
  while (!reqs[id].answered && cycle - reqs[id].accept_cycle < limit) begin
    fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 1, 0, 0, 0));
    fences_sent++;
    if (gap > 0) for (int t = 0; t < gap && !reqs[id].answered; t++) tick();
    else while (!fences[fid].done && cycle - reqs[id].accept_cycle < limit) tick();
    walk_starts(id, starts);
    if (starts.size() > restart_limit + 1) break;
  end
  walk_starts(id, starts);
  restarts = starts.size() - 1;
  guard_first = guard_seen_from(reqs[id].accept_cycle);
  $display(
      "[%0d] starve_guard: %s: %s after %0d fences, %0d walks of the miss, guard first seen at %0d (miss accepted at %0d)",
      cycle, what, reqs[id].answered ? $sformatf("answered in %0d cycles", latency(id))
      : "unanswered", fences_sent, starts.size(), guard_first, reqs[id].accept_cycle);
  foreach (starts[i])
    $display("[%0d] starve_guard: walk %0d began at %0d", cycle, i + 1, starts[i]);

  // Restarts are counted, not fences: the guard rises after the eighth restart and holds fences
  // off until the miss is answered
  check(reqs[id].answered, $sformatf(
        "(e) %s: request answered within %0d cycles while covering fences keep arriving (%0d sent)",
        what,
        limit,
        fences_sent
        ));
  check(starts.size() > 0 && restarts <= restart_limit, $sformatf(
        "(e) %s: miss restarted %0d times, at most %0d", what, restarts, restart_limit));
  check(restarts < GUARD_RESTARTS || guard_first != 0, $sformatf(
        "(e) %s: guard seen at the fence port after %0d restarts", what, restarts));
  // A fence can mark a walk between its allocation and its root read, which restarts it without a
  // read the ports can see, so the eighth restart can come before the eighth root read but never
  // before the seventh
  check(
      guard_first == 0 ||
        (starts.size() >= GUARD_RESTARTS - 1 && guard_first > starts[GUARD_RESTARTS-2]),
      $sformatf(
      "(e) %s: guard held fences off only after the seventh walk began (first seen at %0d)",
      what,
      guard_first
      ));
  wait_req(id);
  if (reqs[id].answered) expect_ok(id, pa, `DZ_SIZE_4K, 0, {"(e) ", what, ": the answer"});
  wait_idle(200000);
endtask

task automatic test_starve_guard();
  slow_memory(150);
  axi_log_on = 1'b1;
  starve_case("a fence every 375 cycles", 64'h0000_0000_4700_0000, 64'h5_e000_0000, 375);
  starve_case("fences back to back", 64'h0000_0000_4780_0000, 64'h5_e080_0000, 0);
  axi_log_on = 1'b0;
  bfm_defaults();
endtask
