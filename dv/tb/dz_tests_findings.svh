// Fence precision counterexamples as directed tests, included in tb_top

// Depth of each slice's fence history
localparam int FINDINGS_HISTORY = 32;

// Where the held miss of a recycling case waits when the fence enters
localparam int HOLD_WALK = 0;
localparam int HOLD_WALKER = 1;
localparam int HOLD_MSHR = 2;

// AtomicCompares of one PTE word over every slice
function automatic void atomics_of(longint unsigned addr, ref axi_rec_t found[$]);
  found.delete();
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (axi_log[s][i].atomic && axi_log[s][i].addr == addr) found.push_back(axi_log[s][i]);
endfunction

// Start of the last read of a PTE word whose data returned at or before a cycle, or 0
function automatic longint unsigned read_before(longint unsigned addr, longint unsigned last);
  longint unsigned start = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (!axi_log[s][i].atomic && axi_log[s][i].addr == addr && axi_log[s][i].end_cycle != 0 &&
        axi_log[s][i].end_cycle <= last && axi_log[s][i].start_cycle >= start)
    start = axi_log[s][i].start_cycle;
  return start;
endfunction

// Wait for the first AtomicCompare of a PTE word; its slice and log index, or -1
task automatic wait_atomic(longint unsigned addr, int limit, output int slice, output int index);
  slice = -1;
  index = -1;
  for (int waited = 0; waited < limit && index < 0; waited++) begin
    for (int s = 0; s < NUM_SLICES && index < 0; s++)
    foreach (axi_log[s][i])
    if (index < 0 && axi_log[s][i].atomic && axi_log[s][i].addr == addr) begin
      slice = s;
      index = i;
    end
    if (index < 0) tick();
  end
endtask

// Fence not recorded while a stage-1 read is outstanding: a leaf with A clear, fenced while its read
// is in flight
task automatic test_model_no_outstanding_mark();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 51;
  int loader = NUM_CORES > 1 ? 1 : 0;
  int offsets[3] = '{1, 40, 80};
  if (SVADU_EN == 0) begin
    check(1'b0, "model_no_outstanding_mark needs a build with A/D updates");
    return;
  end
  set_ctx(loader, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));

  // PTE reads take 100 cycles, and each write response comes 100 cycles after its read data
  precise_memory(100, 1'b0);
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].b_latency_min = 200;
    axi_cfg[s].b_latency_max = 200;
  end
  precise_log_start();
  foreach (offsets[v]) begin
    longint unsigned va = 64'h0000_0000_4000_0000 + 64'h10_0000 * v;
    longint unsigned pa = 64'h0000_0005_6000_0000 + 64'h1000 * v;
    longint unsigned leaf;
    longint unsigned a_cycle;
    longint unsigned after_fence;
    axi_rec_t read;
    axi_rec_t compares[$];
    bit old_compare = 1'b0;
    int slice;
    int index;
    int id;
    int fid;
    string what = $sformatf("fence %0d cycles after the leaf read address", offsets[v]);
    $display("[%0d] model_no_outstanding_mark: %s, page %h", cycle, what, va);
    leaf = pt_map(PT_SV48, root, va, pa, 0, PTE_V | PTE_R | PTE_W | PTE_X, cycle);

    // Core 1 misses; fence the page from core 0 while the leaf read is outstanding
    issue(loader, SIDE_D, va + 64'h8, ACC_LOAD, PRIV_S, 0, id);
    while (!reqs[id].accepted) tick();
    precise_wait_read(leaf, reqs[id].accept_cycle, 20000, slice, index);
    check(index >= 0, {what, ": the walk issued its leaf read"});
    if (index < 0) continue;
    tick(offsets[v]);
    fid = fence_push(0, fence_make(`DZ_FENCE_SFENCE, va, 0, 1, asid, 0, 0, 0));
    wait_fence(fid);
    wait_req(id);
    if (!fences[fid].done || !reqs[id].answered) continue;
    read = axi_log[slice][index];
    $display(
        "[%0d] model_no_outstanding_mark: leaf read %0d to %0d, fence accepted %0d done %0d, response %0d",
        cycle, read.start_cycle, read.end_cycle, fences[fid].accept_cycle, fences[fid].done_cycle,
        reqs[id].rsp_cycle);
    check(
        fences[fid].accept_cycle > read.start_cycle && fences[fid].accept_cycle + 8 <
              read.end_cycle,
        $sformatf(
        "%s: fence accepted at %0d while the leaf read was outstanding (%0d to %0d)",
        what,
        fences[fid].accept_cycle,
        read.start_cycle,
        read.end_cycle
        ));

    // An AtomicCompare that follows a leaf read from before the fence must answer before done
    atomics_of(leaf, compares);
    foreach (compares[k]) begin
      longint unsigned source = read_before(leaf, compares[k].start_cycle);
      $display(
          "[%0d] model_no_outstanding_mark: AtomicCompare at %0d after the leaf read of %0d, write response %0d",
          cycle, compares[k].start_cycle, source, compares[k].b_cycle);
      if (source != 0 && source < fences[fid].accept_cycle) begin
        old_compare = 1'b1;
        check(compares[k].b_cycle != 0 && fences[fid].done_cycle > compares[k].b_cycle, $sformatf(
              "%s: done at %0d after the write response at %0d of the walk that read before the fence",
              what,
              fences[fid].done_cycle,
              compares[k].b_cycle
              ));
      end
    end

    // Otherwise the answer comes from a walk that read the leaf after the fence
    after_fence = precise_first_read(leaf, fences[fid].accept_cycle);
    if (!old_compare)
      check(after_fence != 0 && after_fence < reqs[id].rsp_cycle, $sformatf(
            "%s: no AtomicCompare of the old walk, so a walk after the fence answers (leaf read at %0d, response %0d)",
            what,
            after_fence,
            reqs[id].rsp_cycle
            ));

    // One valid answer, with A in memory before it
    expect_ok(id, pa, `DZ_SIZE_4K, 0, what);
    a_cycle = first_cycle_with(leaf, PTE_A, reqs[id].accept_cycle, reqs[id].rsp_cycle);
    check(a_cycle != 0 && a_cycle <= reqs[id].rsp_cycle, $sformatf(
          "%s: A set in memory at cycle %0d, response at %0d", what, a_cycle, reqs[id].rsp_cycle));
    wait_idle();
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Superpage leaf compared at 4 KiB: a 2 MiB leaf with A clear, fenced at another page of the
// superpage while its AtomicCompare is outstanding
task automatic test_model_leaf_size_4k();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 52;
  int loader = NUM_CORES > 1 ? 1 : 0;
  int accesses[2] = '{ACC_LOAD, ACC_STORE};
  if (SVADU_EN == 0) begin
    check(1'b0, "model_leaf_size_4k needs a build with A/D updates");
    return;
  end
  set_ctx(loader, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  if (loader != 0) set_ctx(0, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));

  // Read data after 50 cycles, write response 100 cycles after it
  precise_memory(50, 1'b0);
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].b_latency_min = 150;
    axi_cfg[s].b_latency_max = 150;
  end
  precise_log_start();
  foreach (accesses[v]) begin
    longint unsigned va = 64'h0000_0000_4000_0000 + 64'h40_0000 * v;
    longint unsigned pa = 64'h0000_0005_6040_0000 + 64'h40_0000 * v;
    longint unsigned fenced = va + 64'h10_0000;
    longint unsigned leaf;
    longint unsigned bits = PTE_A | (accesses[v] == ACC_STORE ? PTE_D : 0);
    longint unsigned a_cycle;
    longint unsigned after_fence;
    axi_rec_t compare;
    int slice;
    int index;
    int id;
    int fid;
    int late;
    string what;

    // The fenced page lies in the superpage, in another 16-page block and where possible in
    // another slice
    if (NUM_SLICES > 1) while (slice_of(fenced) == slice_of(va)) fenced += 64'h1000;
    what = $sformatf("%s of 2 MiB page %h, SFENCE.VMA of %h", access_name(accesses[v]), va, fenced);
    $display("[%0d] model_leaf_size_4k: %s, slices %0d and %0d", cycle, what, slice_of(va),
             slice_of(fenced));
    leaf = pt_map(PT_SV48, root, va, pa, 1, PTE_V | PTE_R | PTE_W | PTE_X, cycle);

    // Core 1 misses; fence from core 0 once the walk has issued its AtomicCompare
    issue(loader, SIDE_D, va + 64'h8, accesses[v], PRIV_S, 0, id);
    while (!reqs[id].accepted) tick();
    wait_atomic(leaf, 20000, slice, index);
    check(index >= 0, {what, ": the walk issued an AtomicCompare"});
    if (index < 0) continue;
    fid = fence_push(0, fence_make(`DZ_FENCE_SFENCE, fenced, 0, 1, asid, 0, 0, 0));
    wait_fence(fid);
    wait_req(id);
    if (!fences[fid].done || !reqs[id].answered) continue;
    compare = axi_log[slice][index];
    $display(
        "[%0d] model_leaf_size_4k: AtomicCompare at %0d, read data %0d, write response %0d, fence accepted %0d done %0d, response %0d",
        cycle, compare.start_cycle, compare.end_cycle, compare.b_cycle, fences[fid].accept_cycle,
        fences[fid].done_cycle, reqs[id].rsp_cycle);
    check(
        fences[fid].accept_cycle > compare.start_cycle &&
            fences[fid].accept_cycle + 8 < compare.end_cycle,
        $sformatf(
        "%s: fence accepted at %0d while the AtomicCompare was outstanding (%0d to %0d)",
        what,
        fences[fid].accept_cycle,
        compare.start_cycle,
        compare.end_cycle
        ));

    // The fence reaches the walk's 2 MiB leaf, so done waits for the write
    check(compare.b_cycle != 0 && fences[fid].done_cycle > compare.b_cycle, $sformatf(
          "%s: done at %0d after the write response at %0d",
          what,
          fences[fid].done_cycle,
          compare.b_cycle
          ));

    // The marked walk answers nobody; a walk after the fence reads the leaf again
    after_fence = precise_first_read(leaf, fences[fid].accept_cycle);
    check(after_fence != 0 && after_fence < reqs[id].rsp_cycle, $sformatf(
          "%s: answered by a walk after the fence (leaf read at %0d, response %0d)",
          what,
          after_fence,
          reqs[id].rsp_cycle
          ));
    expect_ok(id, pa, `DZ_SIZE_2M, 0, what);
    a_cycle = first_cycle_with(leaf, bits, reqs[id].accept_cycle, reqs[id].rsp_cycle);
    check(a_cycle != 0 && a_cycle <= reqs[id].rsp_cycle, $sformatf(
          "%s: A/D set in memory at cycle %0d, response at %0d", what, a_cycle, reqs[id].rsp_cycle
          ));

    // Both pages of the superpage afterwards, from the other side
    translate(loader, SIDE_I, va + 64'h40, ACC_FETCH, PRIV_S, 0, late);
    expect_ok(late, pa, `DZ_SIZE_2M, 0, {what, ": fetch afterwards"});
    translate(0, SIDE_D, fenced + 64'h48, ACC_LOAD, PRIV_S, 0, late);
    expect_ok(late, pa + (fenced - va), `DZ_SIZE_2M, 0, {what, ": the fenced page afterwards"});
    wait_idle();
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// A miss of ASID a on page P is held (walking, waiting for a walker, or waiting for an MSHR) while
// its core leaves the address space and the checking core recycles the ASID with new tables and a
// fence of all its addresses, followed by a number of fences of another address space. Nothing of
// the old tables may be answered under the recycled ASID afterwards.
task automatic recycle_case(string test, int hold, int extra, int n);
  longint unsigned root_old = pt_new_root(PT_SV48);
  longint unsigned root_new = pt_new_root(PT_SV48);
  longint unsigned root_other = pt_new_root(PT_SV48);
  longint unsigned root_busy = pt_new_root(PT_SV48);
  longint unsigned page = page_in_slice(64'h0000_0000_6000_0000 + 64'h100_0000 * n, 0);
  longint unsigned old_pa = 64'h0000_0005_7000_0000 + 64'h10_0000 * n;
  longint unsigned new_pa = old_pa + 64'h8_0000;
  longint unsigned leaf_old;
  longint unsigned leaf_new;
  longint unsigned root_pte;
  longint unsigned busy_pages[$];
  longint unsigned last_done = 0;
  longint unsigned first;
  int holder = 0;
  int recycler = NUM_CORES > 1 ? 1 : 0;
  int asid = 40 + n;
  int last_fence[MAX_CORES];
  int slice = slice_of(page);
  int read_slice;
  int index = -1;
  int held;
  int fid;
  int id;
  string what;
  case (hold)
    HOLD_WALK: what = "walking with its leaf read outstanding";
    HOLD_WALKER: what = "waiting in an MSHR for a walker";
    default: what = "waiting in its ingress entry for an MSHR";
  endcase
  what = $sformatf("miss %s, %0d fences of another ASID after the recycling fence", what, extra);
  $display("[%0d] %s: %s, page %h in slice %0d", cycle, test, what, page, slice);
  leaf_old = pt_map(PT_SV48, root_old, page, old_pa, 0, PTE_LEAF_RWX, cycle);
  leaf_new = pt_map(PT_SV48, root_new, page, new_pa, 0, PTE_LEAF_RWX, cycle);
  root_pte = root_old + 8 * pt_index(PT_SV48, page, 3);
  for (int c = 0; c < MAX_CORES; c++) last_fence[c] = -1;
  slow_memory(hold == HOLD_WALKER ? 600 : 200);
  precise_log_start();

  // Keep the slice busy: four walks from the holder's I side, or every MSHR from cores 2 and up
  for (int k = 0; busy_pages.size() < (hold == HOLD_MSHR ? 8 * (NUM_CORES - 2) : 4); k++) begin
    longint unsigned va = 64'h0000_0000_6800_0000 + 64'h100_0000 * n + 64'h1000 * k;
    if (slice_of(va) == slice) begin
      busy_pages.push_back(va);
      void'(pt_map(
          PT_SV48, root_busy, va, 64'h0000_0005_7800_0000 + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
      ));
    end
  end
  if (hold == HOLD_WALKER) begin
    set_ctx(holder, ctx_make(pt_atp(PT_SV48, root_busy, 70 + n), 0, 0));
    foreach (busy_pages[k]) issue(holder, SIDE_I, busy_pages[k], ACC_FETCH, PRIV_S, 0, id);
    drain_queue(holder);
  end
  if (hold == HOLD_MSHR) begin
    for (int c = 2; c < NUM_CORES; c++)
    set_ctx(c, ctx_make(pt_atp(PT_SV48, root_busy, 70 + n), 0, 0));
    foreach (busy_pages[k])
    issue(2 + k % (NUM_CORES - 2), (k / (NUM_CORES - 2)) % 2, busy_pages[k],
          (k / (NUM_CORES - 2)) % 2 ? ACC_LOAD : ACC_FETCH, PRIV_S, 0, id);
  end
  if (hold != HOLD_WALK) tick(30);
  set_ctx(holder, ctx_make(pt_atp(PT_SV48, root_old, asid), 0, 0));
  if (recycler != holder) set_ctx(recycler, ctx_make(pt_atp(PT_SV48, root_other, asid + 20), 0, 0));

  // The holder misses on P, then leaves the address space
  issue(holder, SIDE_D, page + 64'h8, ACC_LOAD, PRIV_S, 0, held);
  while (!reqs[held].accepted) tick();
  if (hold == HOLD_WALK) begin
    precise_wait_read(leaf_old, reqs[held].accept_cycle, 20000, read_slice, index);
    check(index >= 0, {what, ": the walk issued its leaf read"});
  end else begin
    tick(10);
  end
  set_ctx(holder, ctx_make(pt_atp(PT_SV48, root_other, asid + 20), 0, 0));

  // Recycle the ASID, then fence another address space until the history has moved on
  fid = fence_push(recycler, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, asid, 0, 0, 0));
  wait_fence(fid);
  $display("[%0d] %s: recycling fence accepted %0d done %0d", cycle, test,
           fences[fid].accept_cycle, fences[fid].done_cycle);
  for (int k = 0; k < extra; k++) begin
    int core = k % NUM_CORES;
    while (last_fence[core] >= 0 && !fences[last_fence[core]].done) tick();
    last_fence[core] = fence_push(
        core,
        fence_make(
            `DZ_FENCE_SFENCE, 64'h0000_0000_7000_0000 + 64'h1000 * k, 0, 1, 99, 0, 0, 0)
    );
  end
  for (int c = 0; c < MAX_CORES; c++)
    if (last_fence[c] >= 0) begin
      wait_fence(last_fence[c]);
      if (fences[last_fence[c]].done_cycle > last_done)
        last_done = fences[last_fence[c]].done_cycle;
    end
  if (extra > 0)
    $display("[%0d] %s: %0d fences of ASID 99 done by %0d", cycle, test, extra, last_done);

  // The stimulus: where the miss was when the fences entered
  wait_req(held, 200000);
  if (hold == HOLD_WALK && index >= 0) begin
    axi_rec_t read = axi_log[read_slice][index];
    check(
        fences[fid].accept_cycle > read.start_cycle && fences[fid].accept_cycle + 8 <
              read.end_cycle,
        $sformatf(
        "%s: recycling fence accepted at %0d while the leaf read was outstanding (%0d to %0d)",
        what,
        fences[fid].accept_cycle,
        read.start_cycle,
        read.end_cycle
        ));
  end
  if (hold != HOLD_WALK) begin
    first = precise_first_read(root_pte, reqs[held].accept_cycle);
    check(first != 0 && first > last_done, $sformatf(
          "%s: the held miss took no walker before the last fence was done (root read at %0d, done %0d)",
          what,
          first,
          last_done
          ));
  end

  // The held miss is answered once, from its own tables, by a walk after the recycling fence
  expect_ok(held, old_pa, `DZ_SIZE_4K, 0, {what, ": held miss answered from its own tables"});
  first = precise_first_read(leaf_old, fences[fid].accept_cycle);
  check(first != 0 && first < reqs[held].rsp_cycle, $sformatf(
        "%s: the held miss walked after the recycling fence (leaf read at %0d, response %0d)",
        what,
        first,
        reqs[held].rsp_cycle
        ));
  $display("[%0d] %s: held miss accepted %0d answered %0d", cycle, test, reqs[held].accept_cycle,
           reqs[held].rsp_cycle);

  // Under the recycled ASID every request must walk the new tables
  tick(20);
  set_ctx(recycler, ctx_make(pt_atp(PT_SV48, root_new, asid), 0, 0));
  translate(recycler, SIDE_D, page + 64'h10, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, new_pa, `DZ_SIZE_4K, 0, {what, ": load under the recycled ASID"});
  check(precise_reads_of(leaf_new, reqs[id].accept_cycle, reqs[id].rsp_cycle) >= 1, $sformatf(
        "%s: the load walked the new tables (%0d reads of the new leaf)",
        what,
        precise_reads_of(
            leaf_new, reqs[id].accept_cycle, reqs[id].rsp_cycle
        )
        ));
  translate(recycler, SIDE_I, page + 64'h18, ACC_FETCH, PRIV_S, 0, id);
  expect_ok(id, new_pa, `DZ_SIZE_4K, 0, {what, ": fetch under the recycled ASID"});
  if (recycler != holder) begin
    set_ctx(holder, ctx_make(pt_atp(PT_SV48, root_new, asid), 0, 0));
    translate(holder, SIDE_D, page + 64'h20, ACC_LOAD, PRIV_S, 0, id);
    expect_ok(id, new_pa, `DZ_SIZE_4K, 0, {what, ": holder's load under the recycled ASID"});
    translate(holder, SIDE_I, page + 64'h28, ACC_FETCH, PRIV_S, 0, id);
    expect_ok(id, new_pa, `DZ_SIZE_4K, 0, {what, ": holder's fetch under the recycled ASID"});
  end
  wait_idle(200000);
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Put cores 0 and 1 in one ASID domain, or back in their own
task automatic share_domain(bit shared);
  bit error;
  int fid;
  if (NUM_CORES < 2) return;
  u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4), shared ? 32'h0 : 32'h1, 4'hf, error);
  do_fence(1, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);
endtask

// Fences judged only while a miss has no walk
task automatic test_model_held_only_judged();
  share_domain(1'b1);
  recycle_case("model_held_only_judged", HOLD_WALK, 0, 0);
  share_domain(1'b0);
endtask

// Held miss judged by the newest fence only
task automatic test_model_history_forgets();
  share_domain(1'b1);
  if (NUM_CORES >= 4 && MSHR_ENTRIES <= 8 * (NUM_CORES - 2))
    recycle_case("model_history_forgets", HOLD_MSHR, FINDINGS_HISTORY + 8, 1);
  recycle_case("model_history_forgets", HOLD_WALKER, FINDINGS_HISTORY + 8, 2);
  share_domain(1'b0);
endtask

// G-stage translation of unknown size compared at 4 KiB: the 2 MiB G-stage leaf that holds the VS
// leaf table is remapped and fenced at another address while its read is in flight
task automatic gpa_case(guest_t g, int n, int offset);
  int loader = NUM_CORES > 1 ? 1 : 0;
  longint unsigned gbase = 64'h0000_0000_8000_0000 + 64'h40_0000 * n;
  longint unsigned host_old = 64'h0000_000d_0000_0000 + 64'h100_0000 * n;
  longint unsigned host_new = host_old + 64'h40_0000;
  longint unsigned data_old = 64'h0000_0001_2000_0000 + 64'h10_0000 * n;
  longint unsigned data_new = data_old + 64'h1000;
  longint unsigned va = 64'h0000_0000_7000_3000 + 64'h20_0000 * n;
  longint unsigned fenced = gbase + 64'h10_0000;
  longint unsigned leaf_offset;
  longint unsigned g_leaf;
  longint unsigned after_fence;
  ref_rsp_t old_answer;
  ref_rsp_t new_answer;
  axi_rec_t read;
  int slice;
  int index;
  int id;
  int fid;
  int late;
  string what = $sformatf(
      "HFENCE.GVMA of %h %0d cycles after the G-stage leaf read", fenced, offset
  );
  $display("[%0d] model_gpa_size_4k: %s", cycle, what);

  // Data pages behind 4 KiB G-stage leaves, and the VS leaf table at gbase in a 2 MiB G-stage leaf
  void'(pt_map(
      g.gmode, g.groot, data_old, 64'h0000_000d_8000_0000 + 64'h10_0000 * n, 0, PTE_GSTAGE, cycle
  ));
  void'(pt_map(
      g.gmode, g.groot, data_new, 64'h0000_000d_8000_1000 + 64'h10_0000 * n, 0, PTE_GSTAGE, cycle
  ));
  void'(pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, data_old, 0, PTE_LEAF_URWX, cycle));
  pt_guest_write(g.gmode, g.groot, vs_pte_gpa(g, va, 1), pt_make_pte(gbase, PTE_V), cycle);
  g_leaf = pt_map(g.gmode, g.groot, gbase, host_old, 1, PTE_GSTAGE, cycle);
  leaf_offset = 8 * pt_index(g.vsmode, va, 0);
  mem_write(host_old + leaf_offset, pt_make_pte(data_old, PTE_LEAF_URWX), cycle);
  check(vs_pte_gpa(g, va, 0) == gbase + leaf_offset, {
        what, ": the VS leaf table lies in the 2 MiB G-stage page"});

  // Core 1 misses; wait for the G-stage leaf read of the table's page
  precise_log_start();
  issue(loader, SIDE_D, va + 64'h18, ACC_LOAD, PRIV_U, 1, id);
  while (!reqs[id].accepted) tick();
  precise_wait_read(g_leaf, reqs[id].accept_cycle, 20000, slice, index);
  check(index >= 0, {what, ": the walk read the G-stage leaf"});
  if (index < 0) return;
  tick(offset);

  // Copy the table to the new host page with another VS leaf, move the G-stage leaf, fence
  mem_write(host_new + leaf_offset, pt_make_pte(data_new, PTE_LEAF_URWX), cycle);
  void'(pt_map(g.gmode, g.groot, gbase, host_new, 1, PTE_GSTAGE, cycle));
  fid = fence_push(0, fence_make(`DZ_FENCE_HGVMA, fenced, 0, 1, 0, 0, g.vmid, 0));
  wait_fence(fid);
  wait_req(id);
  if (!fences[fid].done || !reqs[id].answered) return;
  read = axi_log[slice][index];
  old_answer = precise_model(id, reqs[id].accept_cycle);
  new_answer = precise_model(id, fences[fid].accept_cycle);
  $display(
      "[%0d] model_gpa_size_4k: G-stage leaf read %0d to %0d, fence accepted %0d done %0d, response %0d",
      cycle, read.start_cycle, read.end_cycle, fences[fid].accept_cycle, fences[fid].done_cycle,
      reqs[id].rsp_cycle);

  // The case must be what it says
  check(!rsp_equal(old_answer, new_answer), {what, ": the remap changes the answer"});
  check(
      fences[fid].accept_cycle > read.start_cycle && fences[fid].accept_cycle + 8 < read.end_cycle,
      $sformatf(
      "%s: fence accepted at %0d while the G-stage leaf read was outstanding (%0d to %0d)",
      what,
      fences[fid].accept_cycle,
      read.start_cycle,
      read.end_cycle
      ));

  // The walk is marked at the reach of its G-stage level, so a walk after the fence answers
  after_fence = precise_first_read(g_leaf, fences[fid].accept_cycle);
  check(after_fence != 0 && after_fence < reqs[id].rsp_cycle, $sformatf(
        "%s: answered by a walk that read the G-stage leaf after the fence (read at %0d, response %0d)",
        what,
        after_fence,
        reqs[id].rsp_cycle
        ));
  if (reqs[id].rsp_cycle > fences[fid].done_cycle)
    check(precise_equal(id, new_answer), $sformatf(
          "%s: answer after done is the translation through the new host page %s, seen %s",
          what,
          rsp_string_ref(
              new_answer
          ),
          rsp_string(
              id
          )
          ));
  else
    check(precise_equal(id, new_answer) || precise_equal(id, old_answer), $sformatf(
          "%s: answer before done is one of the mappings, seen %s", what, rsp_string(id)));

  // After done, the fencing core and the other side of the missing core see the new host page
  translate(0, SIDE_D, va + 64'h28, ACC_LOAD, PRIV_U, 1, late);
  precise_expect(late, reqs[late].accept_cycle, {what, ": core 0 after done"});
  check(reqs[late].ppn == new_answer.ppn, {what, ": core 0 after done has the new page"});
  translate(loader, SIDE_I, va + 64'h20, ACC_FETCH, PRIV_U, 1, late);
  precise_expect(late, reqs[late].accept_cycle, {what, ": I side after done"});
  check(reqs[late].ppn == new_answer.ppn, {what, ": I side after done has the new page"});
  wait_idle();
  axi_log_on = 1'b0;
endtask

task automatic test_model_gpa_size_4k();
  guest_t g;
  int offsets[2] = '{1, 60};
  if (HYP_EN == 0) begin
    check(1'b0, "model_gpa_size_4k needs a build with two-stage translation");
    return;
  end
  g = guest_new(PT_SV48, PT_SV48X4, 61, 62);
  for (int c = 0; c < (NUM_CORES > 1 ? 2 : 1); c++) set_ctx(c, guest_ctx(g));
  precise_memory(100, 1'b1);
  foreach (offsets[n]) gpa_case(g, n, offsets[n]);
  bfm_defaults();
endtask
