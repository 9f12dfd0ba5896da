// Fence precision under A/D updates, included in tb_top

// Slowest core's drain time
function automatic int ad_fence_drain();
  int slowest = 0;
  for (int c = 0; c < NUM_CORES; c++) if (drain_delay[c] > slowest) slowest = drain_delay[c];
  return slowest;
endfunction

// Read latency, AtomicCompare execution delay and write response latency on every slice
task automatic ad_fence_memory(int read_latency, int atomic_delay, int b_latency);
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = read_latency;
    axi_cfg[s].r_latency_max = read_latency;
    axi_cfg[s].atomic_delay = atomic_delay;
    axi_cfg[s].b_latency_min = b_latency;
    axi_cfg[s].b_latency_max = b_latency;
    axi_cfg[s].read_early = 1'b0;
  end
endtask

// Later of an AtomicCompare's R beat and B response, or 0 while one is missing
function automatic longint unsigned ad_fence_answered(axi_rec_t rec);
  if (rec.end_cycle == 0 || rec.b_cycle == 0) return 0;
  return rec.end_cycle > rec.b_cycle ? rec.end_cycle : rec.b_cycle;
endfunction

// First drain request at or after a cycle, or 0
// Every core gets each drain request, and the slices have acknowledged the fence before it.
function automatic longint unsigned ad_fence_drain_request(longint unsigned from);
  foreach (drain_req_log[0][i]) if (drain_req_log[0][i] >= from) return drain_req_log[0][i];
  return 0;
endfunction

// Wait until every AtomicCompare in the logs has its R beat and B response
task automatic ad_fence_wait_compares(int limit = 5000);
  bit open = 1'b1;
  for (int waited = 0; waited < limit && open; waited++) begin
    open = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++)
    foreach (axi_log[s][i])
    if (axi_log[s][i].atomic && ad_fence_answered(axi_log[s][i]) == 0) open = 1'b1;
    if (open) tick();
  end
  check(!open, $sformatf("every AtomicCompare answered within %0d cycles", limit));
endtask

// A walk of one page with A clear and its AtomicCompare held by memory, fenced while the compare
// is in flight. With covered clear the fence names the page below it in the same 16-page block;
// with it set it names the walk's 4 KiB page, or another 4 KiB page of the walk's 2 MiB leaf.
task automatic ad_fence_page_case(string name, bit covered, int level);
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned base = level == 0 ? 64'h0000_0000_5a00_0000 : 64'h0000_0000_5c00_0000;
  longint unsigned pa_old = level == 0 ? 64'h0000_0006_1000_1000 : 64'h0000_0006_1020_0000;
  longint unsigned pa_new = level == 0 ? 64'h0000_0006_2000_1000 : 64'h0000_0006_2020_0000;
  longint unsigned pa_other = 64'h0000_0006_3000_0000;
  longint unsigned pa_other_new = 64'h0000_0006_3100_0000;
  longint unsigned va = level == 0 ? base + 64'h1000 : base + 64'h3000;
  longint unsigned fenced;
  longint unsigned leaf;
  longint unsigned other_leaf = 0;
  longint unsigned answered;
  longint unsigned limit;
  longint unsigned pa_after;
  axi_rec_t compare;
  int asid = 61;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int drain = ad_fence_drain();
  int slice;
  int index;
  int id;
  int fid;
  int late;
  if (SVADU_EN == 0) begin
    check(1'b0, {name, " needs a build with A/D updates"});
    return;
  end

  // The fenced page: the page below in the block, the walk's page, or a page of the 2 MiB leaf in
  // another 16-page block and where possible another slice
  if (!covered) fenced = base;
  else if (level == 0) fenced = va;
  else begin
    fenced = base + 64'h10_0000;
    if (NUM_SLICES > 1) while (slice_of(fenced) == slice_of(va)) fenced += 64'h1000;
  end
  leaf = pt_map(
      PT_SV48,
      root,
      va,
      pa_old & ~(level_span(
          level
      ) - 1),
      level,
      PTE_V | PTE_R | PTE_W | PTE_X,
      cycle
  );
  if (!covered) other_leaf = pt_map(PT_SV48, root, fenced, pa_other, 0, PTE_LEAF_RWX, cycle);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  $display("[%0d] %s: walk of %h (%s leaf, A clear) in slice %0d, SFENCE.VMA of %h in slice %0d",
           cycle, name, va, level == 0 ? "4 KiB" : "2 MiB", slice_of(va), fenced, slice_of(fenced));

  // Reads take 20 cycles; the compare executes 40 cycles after its data and its B response comes
  // 150 cycles after that, so the fence meets it in flight
  ad_fence_memory(20, 40, 150);
  precise_log_start();
  issue(0, SIDE_D, va + 64'h8, ACC_LOAD, PRIV_S, 0, id);
  while (!reqs[id].accepted) tick();
  wait_atomic(leaf, 5000, slice, index);
  check(index >= 0, {name, ": the walk sent an AtomicCompare"});
  if (index < 0) begin
    wait_idle();
    bfm_defaults();
    return;
  end

  // The issuer stores first: a new leaf for the fenced translation, once the compare has set A
  if (covered) begin
    for (int waited = 0; waited < 500 && (mem_read(leaf) & PTE_A) == 0; waited++) tick();
    check((mem_read(leaf) & PTE_A) != 0, {name, ": the AtomicCompare set A"});
    mem_write(leaf, pt_make_pte(pa_new & ~(level_span(level) - 1), PTE_LEAF_RWX), cycle);
  end else begin
    mem_write(other_leaf, pt_make_pte(pa_other_new, PTE_LEAF_RWX), cycle);
  end
  fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, fenced, 0, 1, asid, 0, 0, 0));
  wait_fence(fid);
  wait_req(id);
  ad_fence_wait_compares();
  if (!fences[fid].done || !reqs[id].answered) begin
    bfm_defaults();
    return;
  end
  compare  = axi_log[slice][index];
  answered = ad_fence_answered(compare);
  $display(
      "[%0d] %s: AtomicCompare sent %0d, R beat %0d, B response %0d; fence accepted %0d, done %0d (%0d cycles, drain %0d); response %0d",
      cycle, name, compare.start_cycle, compare.end_cycle, compare.b_cycle,
      fences[fid].accept_cycle, fences[fid].done_cycle, fence_latency(fid), drain,
      reqs[id].rsp_cycle);
  check(
      fences[fid].accept_cycle > compare.start_cycle && fences[fid].accept_cycle < compare.end_cycle
        && fences[fid].accept_cycle < compare.b_cycle,
      $sformatf(
      "%s: fence accepted at %0d while the AtomicCompare was in flight (%0d to R %0d, B %0d)",
      name,
      fences[fid].accept_cycle,
      compare.start_cycle,
      compare.end_cycle,
      compare.b_cycle
      ));

  if (covered) begin
    // Done follows the covered compare's R beat and B response, and no later than the slower of
    // the single-address target and a few cycles after that response
    limit = fences[fid].accept_cycle + 32 + drain;
    if (answered + 8 > limit) limit = answered + 8;
    check(
        answered != 0 && fences[fid].done_cycle > compare.end_cycle &&
          fences[fid].done_cycle > compare.b_cycle,
        $sformatf(
        "%s: done at %0d follows the covered AtomicCompare's R beat at %0d and B response at %0d",
        name,
        fences[fid].done_cycle,
        compare.end_cycle,
        compare.b_cycle
        ));
    check(fences[fid].done_cycle <= limit, $sformatf(
          "%s: done at %0d within the later of 32 cycles plus drain from acceptance and 8 cycles after the compare's response (%0d)",
          name,
          fences[fid].done_cycle,
          limit
          ));

    // The walk's own answer, when it comes after done, and every port after done
    pa_after = (pa_new & ~(level_span(level) - 1)) | (va & (level_span(level) - 1));
    if (reqs[id].rsp_cycle > fences[fid].done_cycle)
      expect_ok(id, pa_after & ~64'hfff, level_size(level), 0, {name, ": answer after done"});
    else
      check(reqs[id].ppn == (pa_after >> 12) || reqs[id].ppn == (((pa_old & ~(level_span(level
            ) - 1)) | (va & (level_span(level) - 1))) >> 12), {name, ": answer before done"});
    for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++) begin
      translate(c, side, va + 64'h10, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0, late);
      expect_ok(late, pa_after & ~64'hfff, level_size(level), 0, $sformatf(
                "%s: core %0d side %0d after done has the new mapping", name, c, side));
    end
  end else begin
    // Done does not wait for a compare the fence does not cover
    check(fences[fid].done_cycle < compare.end_cycle && fences[fid].done_cycle < compare.b_cycle,
          $sformatf(
          "%s: done at %0d before the uncovered AtomicCompare's R beat at %0d and B response at %0d",
          name,
          fences[fid].done_cycle,
          compare.end_cycle,
          compare.b_cycle
          ));
    check(fence_latency(fid) <= 32 + drain, $sformatf(
          "%s: fence takes %0d cycles, at most 32 plus drain %0d", name, fence_latency(fid), drain
          ));
    expect_ok(id, pa_old, `DZ_SIZE_4K, 0, {name, ": the walk's answer"});
    for (int c = 0; c < NUM_CORES; c++) begin
      translate(c, SIDE_D, fenced + 64'h10, ACC_LOAD, PRIV_S, 0, late);
      expect_ok(late, pa_other_new, `DZ_SIZE_4K, 0, $sformatf(
                "%s: core %0d after done has the fenced page's new mapping", name, c));
    end
  end
  wait_idle();
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

task automatic test_fence_ad_uncovered();
  ad_fence_page_case("fence_ad_uncovered", 1'b0, 0);
endtask

task automatic test_fence_ad_covered_4k();
  ad_fence_page_case("fence_ad_covered_4k", 1'b1, 0);
endtask

task automatic test_fence_ad_covered_super();
  ad_fence_page_case("fence_ad_covered_super", 1'b1, 1);
endtask

// VMID 9 with ADUE on: a store walk takes its VS leaf table page G1 from the nested TLB and finds
// D clear in the VS leaf. While its AtomicCompare is in flight the hypervisor clears G-stage W of
// G1 and fences G1.
task automatic test_gvma_ntlb_ad();
  guest_t g;
  longint unsigned region = 64'h0000_0000_5e00_0000;
  longint unsigned gregion = 64'h0000_0001_5e00_0000;
  longint unsigned pa_base = 64'h0000_000d_0000_0000;
  longint unsigned va = region + 64'h8000;
  longint unsigned va_warm = page_in_slice(region + 64'h1000, slice_of(region + 64'h8000));
  longint unsigned va_late = region + 64'h1_0000;
  longint unsigned warm_gpa;
  longint unsigned leaf_gpa;
  longint unsigned late_gpa;
  longint unsigned table_gpa;
  longint unsigned g1_leaf;
  longint unsigned vs_leaf;
  longint unsigned late_leaf;
  longint unsigned answered;
  axi_rec_t compare;
  axi_rec_t late_compares[$];
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int slice;
  int index;
  int id;
  int fid;
  int late;
  if (HYP_EN == 0 || SVADU_EN == 0) begin
    check(1'b0, "gvma_ntlb_ad needs a build with two-stage translation and A/D updates");
    return;
  end
  g = guest_new(PT_SV48, PT_SV48X4, 23, 9);
  warm_gpa = guest_map(
      g,
      va_warm,
      gregion + (va_warm - region),
      0,
      PTE_LEAF_URWX,
      pa_base + (va_warm - region),
      0,
      PTE_GSTAGE
  );
  leaf_gpa = guest_map(
      g,
      va,
      gregion + (va - region),
      0,
      PTE_V | PTE_R | PTE_W | PTE_U | PTE_A,
      pa_base + (va - region),
      0,
      PTE_GSTAGE
  );
  late_gpa = guest_map(
      g,
      va_late,
      gregion + (va_late - region),
      0,
      PTE_V | PTE_R | PTE_W | PTE_U | PTE_A,
      pa_base + (va_late - region),
      0,
      PTE_GSTAGE
  );
  table_gpa = leaf_gpa & ~64'hfff;
  check((warm_gpa & ~64'hfff) == table_gpa && (late_gpa & ~64'hfff) == table_gpa,
        "gvma_ntlb_ad: the three VS leaves share one leaf table page G1");
  g1_leaf = pt_find(g.gmode, g.groot, table_gpa, 0);
  check(g1_leaf != 0, "gvma_ntlb_ad: G1 has a 4 KiB G-stage leaf");
  vs_leaf   = pt_gpa_to_pa(g.gmode, g.groot, leaf_gpa);
  late_leaf = pt_gpa_to_pa(g.gmode, g.groot, late_gpa);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, guest_ctx(g));
  $display("[%0d] gvma_ntlb_ad: G1 %h, its G-stage leaf at %h, VS leaf of the store at %h", cycle,
           table_gpa, g1_leaf, vs_leaf);

  // Warm the nested TLB with G1 through a load of a neighbour
  translate(0, SIDE_D, va_warm, ACC_LOAD, PRIV_U, 1, id);
  precise_expect(id, reqs[id].accept_cycle, "gvma_ntlb_ad: warming load");

  // Store with the compare held: execution 40 cycles late, B response 150 cycles after it
  ad_fence_memory(20, 40, 150);
  precise_log_start();
  issue(0, SIDE_D, va + 64'h8, ACC_STORE, PRIV_U, 1, id);
  while (!reqs[id].accepted) tick();
  wait_atomic(vs_leaf, 5000, slice, index);
  check(index >= 0, "gvma_ntlb_ad: the store walk sent the VS leaf's AtomicCompare");
  check(precise_reads_of(g1_leaf, reqs[id].accept_cycle, cycle) == 0,
        "gvma_ntlb_ad: the store walk took G1 from the nested TLB (no read of its G-stage leaf)");
  if (index < 0) begin
    wait_idle();
    bfm_defaults();
    return;
  end

  // The hypervisor revokes write permission of G1 and fences G1
  mem_write(g1_leaf, mem_read(g1_leaf) & ~PTE_W, cycle);
  fid = fence_push(fencer, fence_make(`DZ_FENCE_HGVMA, table_gpa, 0, 1, 0, 0, g.vmid, 0));
  wait_fence(fid);
  wait_req(id);
  ad_fence_wait_compares();
  if (!fences[fid].done || !reqs[id].answered) begin
    bfm_defaults();
    return;
  end
  compare  = axi_log[slice][index];
  answered = ad_fence_answered(compare);
  $display(
      "[%0d] gvma_ntlb_ad: AtomicCompare sent %0d, R beat %0d, B response %0d; fence accepted %0d, done %0d; response %0d",
      cycle, compare.start_cycle, compare.end_cycle, compare.b_cycle, fences[fid].accept_cycle,
      fences[fid].done_cycle, reqs[id].rsp_cycle);
  check(
      fences[fid].accept_cycle > compare.start_cycle && fences[fid].accept_cycle < compare.end_cycle,
      "gvma_ntlb_ad: fence accepted while the AtomicCompare was in flight");
  check(
      answered != 0 && fences[fid].done_cycle > compare.end_cycle &&
        fences[fid].done_cycle > compare.b_cycle,
      $sformatf(
      "gvma_ntlb_ad: done at %0d follows the covered AtomicCompare's R beat at %0d and B response at %0d",
      fences[fid].done_cycle,
      compare.end_cycle,
      compare.b_cycle
      ));
  precise_expect(id, reqs[id].rsp_cycle, "gvma_ntlb_ad: the store's answer");

  // After done a store that must set D in a PTE of G1 takes a guest page fault on every core, and
  // no AtomicCompare of that PTE is sent
  for (int c = 0; c < NUM_CORES; c++) begin
    translate(c, SIDE_D, va_late + 64'h10 * c, ACC_STORE, PRIV_U, 1, late);
    expect_fault(late, `DZ_FAULT_GUEST, late_gpa, 1'b1, $sformatf(
                 "gvma_ntlb_ad: core %0d store after done needs G-stage W of G1", c));
  end
  atomics_of(late_leaf, late_compares);
  check(late_compares.size() == 0, $sformatf(
        "gvma_ntlb_ad: %0d AtomicCompares of a VS leaf in G1 after G-stage W was revoked",
        late_compares.size()
        ));
  wait_idle();
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// A walk in flight uses G1, its VS leaf table page inside a 2 MiB G-stage leaf. The hypervisor
// remaps the 2 MiB leaf to a copy whose VS leaf names another page, and fences another 4 KiB page
// of the 2 MiB page.
task automatic test_gvma_2m_other_page();
  guest_t g;
  longint unsigned gbase = 64'h0000_0003_4000_0000;
  longint unsigned host[2];
  longint unsigned g2m_leaf;
  int offsets[3] = '{1, 30, 70};
  int fencer = NUM_CORES > 1 ? 1 : 0;
  if (HYP_EN == 0) begin
    check(1'b0, "gvma_2m_other_page needs a build with two-stage translation");
    return;
  end
  host = '{64'h0000_000e_0000_0000, 64'h0000_000e_0040_0000};
  g = guest_new(PT_SV48, PT_SV48X4, 31, 9);
  g2m_leaf = pt_map(g.gmode, g.groot, gbase, host[0], 1, PTE_GSTAGE, cycle);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, guest_ctx(g));

  foreach (offsets[r]) begin
    longint unsigned va = 64'h0000_0000_6000_0000 + 64'h20_0000 * r;
    longint unsigned neighbour = page_in_slice(va + 64'h1000, slice_of(va));
    longint unsigned table_gpa = gbase + 64'h3000 + 64'h1000 * r;
    longint unsigned data_old = 64'h0000_0002_6000_0000 + 64'h10_0000 * r;
    longint unsigned data_new = data_old + 64'h1000;
    longint unsigned data_neighbour = data_old + 64'h2000;
    longint unsigned pa_base = 64'h0000_000f_0000_0000 + 64'h10_0000 * r;
    longint unsigned cur = host[r%2];
    longint unsigned next = host[(r+1)%2];
    longint unsigned offset_in_block = table_gpa - gbase;
    longint unsigned leaf_old;
    longint unsigned fenced = gbase + 64'h10_0000 + 64'h1000 * r + 64'h123;
    ref_rsp_t old_answer;
    ref_rsp_t new_answer;
    axi_rec_t read;
    int slice;
    int index;
    int id;
    int fid;
    int late;
    string what = $sformatf(
        "gvma_2m_other_page, fence %0d cycles after the VS leaf read address", offsets[r]
    );

    // VS tables of va with the leaf table redirected into the block, and two host copies of it
    void'(pt_map(g.gmode, g.groot, data_old, pa_base, 0, PTE_GSTAGE, cycle));
    void'(pt_map(g.gmode, g.groot, data_new, pa_base + 64'h1000, 0, PTE_GSTAGE, cycle));
    void'(pt_map(g.gmode, g.groot, data_neighbour, pa_base + 64'h2000, 0, PTE_GSTAGE, cycle));
    void'(pt_map_guest(
        g.vsmode, g.vsroot, g.gmode, g.groot, va, data_old, 0, PTE_LEAF_URWX, cycle
    ));
    pt_guest_write(g.gmode, g.groot, vs_pte_gpa(g, va, 1), pt_make_pte(table_gpa, PTE_V), cycle);
    mem_write(cur + offset_in_block + 8 * pt_index(g.vsmode, va, 0), pt_make_pte(
              data_old, PTE_LEAF_URWX), cycle);
    mem_write(next + offset_in_block + 8 * pt_index(g.vsmode, va, 0), pt_make_pte(
              data_new, PTE_LEAF_URWX), cycle);
    mem_write(cur + offset_in_block + 8 * pt_index(g.vsmode, neighbour, 0), pt_make_pte(
              data_neighbour, PTE_LEAF_URWX), cycle);
    mem_write(next + offset_in_block + 8 * pt_index(g.vsmode, neighbour, 0), pt_make_pte(
              data_neighbour, PTE_LEAF_URWX), cycle);
    leaf_old = cur + offset_in_block + 8 * pt_index(g.vsmode, va, 0);
    check(vs_pte_gpa(g, va, 0) == table_gpa + 8 * pt_index(g.vsmode, va, 0), {
          what, ": the VS leaf table lies in the 2 MiB G-stage page"});
    $display("[%0d] %s: G1 %h in the block at %h, host %h to %h, fence of %h", cycle, what,
             table_gpa, gbase, cur, next, fenced);

    // Warm the nested TLB and the walk caches through the neighbour
    ad_fence_memory(10, 0, 2);
    translate(0, SIDE_D, neighbour, ACC_LOAD, PRIV_U, 1, id);
    precise_expect(id, reqs[id].accept_cycle, {what, ": neighbour"});

    // Miss with the VS leaf read slow, and remap and fence while it is in flight
    ad_fence_memory(100, 0, 2);
    precise_log_start();
    issue(0, SIDE_D, va + 64'h18, ACC_LOAD, PRIV_U, 1, id);
    while (!reqs[id].accepted) tick();
    precise_wait_read(leaf_old, reqs[id].accept_cycle, 5000, slice, index);
    check(index >= 0, {what, ": the walk read its VS leaf in the old host block"});
    check(precise_reads_of(g2m_leaf, reqs[id].accept_cycle, cycle) == 0, {
          what, ": the walk took G1 from the nested TLB (no read of the 2 MiB G-stage leaf)"});
    if (index < 0) begin
      wait_idle();
      continue;
    end
    tick(offsets[r]);
    void'(pt_map(g.gmode, g.groot, gbase, next, 1, PTE_GSTAGE, cycle));
    fid = fence_push(fencer, fence_make(`DZ_FENCE_HGVMA, fenced, 0, 1, 0, 0, g.vmid, 0));
    wait_fence(fid);
    wait_req(id);
    if (!fences[fid].done || !reqs[id].answered) continue;
    read = axi_log[slice][index];
    old_answer = precise_model(id, reqs[id].accept_cycle);
    new_answer = precise_model(id, fences[fid].accept_cycle);
    $display("[%0d] %s: VS leaf read %0d to %0d, fence accepted %0d done %0d, response %0d: %s",
             cycle, what, read.start_cycle, read.end_cycle, fences[fid].accept_cycle,
             fences[fid].done_cycle, reqs[id].rsp_cycle, rsp_string(id));
    check(!rsp_equal(old_answer, new_answer), {what, ": the remap changes the answer"});
    check(fences[fid].accept_cycle > read.start_cycle && fences[fid].accept_cycle < read.end_cycle,
          {what, ": fence accepted while the VS leaf read was in flight"});

    // After done only the new mapping; before it either one
    if (reqs[id].rsp_cycle > fences[fid].done_cycle)
      check(precise_equal(id, new_answer), $sformatf(
            "%s: answer after done is the new mapping %s, seen %s",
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

    // No core or side returns the old mapping after done
    for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++) begin
      translate(c, side, va + 64'h20 + 64'h8 * side, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_U,
                1, late);
      check(
          reqs[late].answered && reqs[late].fault == `DZ_FAULT_NONE &&
            reqs[late].ppn == new_answer.ppn,
          $sformatf(
          "%s: core %0d side %0d after done has the new page %h, seen %s",
          what,
          c,
          side,
          new_answer.ppn,
          rsp_string(
              late
          )
          ));
    end
    wait_idle();
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Sweep a covering fence's acceptance around a walk's leaf read and AtomicCompare, or around the
// recheck after a lost compare. Marks cannot be seen at the ports, so the sweep looks for two
// neighbouring acceptance cycles where the later one lets the walk's compare out and the earlier
// one does not: there the mark came after the data the compare would use and before the compare.
// With retry set the second agent makes the first compare lose, and the sweep is timed from its
// R beat and watches the retry.
task automatic ad_fence_mark_sweep(string name, bit retry, int level);
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned base = level == 0 ? (retry ? 64'h0000_0000_6800_0000 : 64'h0000_0000_6400_0000) :
      64'h0000_0000_7000_0000;
  longint unsigned pa_base = level == 0 ? (retry ? 64'h0000_0007_2000_0000 :
                                           64'h0000_0007_1000_0000) : 64'h0000_0008_0000_0000;
  longint unsigned stride = level == 0 ? 64'h1000 : 64'h20_0000;
  int asid = retry ? 64 : 63 + 2 * level;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int drain = ad_fence_drain();
  int lead;
  int gap;
  int delta = 0;
  int attempts = 0;
  int first_offset;
  int last_offset;
  bit seen_none[int];
  bit seen_sent[int];
  bit none_quick[int];
  bit met = 1'b0;
  string outcomes = "";
  if (SVADU_EN == 0) begin
    check(1'b0, {name, " needs a build with A/D updates"});
    return;
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));

  // Reads take 40 cycles; a compare executes 10 cycles after its data, and its B response comes 2
  // cycles later, so B always precedes R
  ad_fence_memory(40, 10, 2);

  // Calibrate on one walk without a fence: from the timing read (the leaf read, or the first
  // compare) address to its R beat, and from that R beat to the next compare
  lead = 0;
  gap  = 0;
  begin
    longint unsigned va = base;
    longint unsigned leaf = pt_map(
        PT_SV48, root, va, pa_base, level, PTE_V | PTE_R | PTE_W | PTE_X, cycle
    );
    axi_rec_t found[$];
    int slice;
    int index;
    int id;
    if (retry)
      u_agent.edit_on_atomic(leaf, pt_make_pte(pa_base + 64'h1000, PTE_V | PTE_R | PTE_W | PTE_X));
    precise_log_start();
    translate(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
    ad_fence_wait_compares();
    atomics_of(leaf, found);
    slice = -1;
    for (int s = 0; s < NUM_SLICES; s++) if (axi_read_index(s, leaf, 0) >= 0) slice = s;
    index = slice >= 0 ? axi_read_index(slice, leaf, 0) : -1;
    check(index >= 0 && found.size() == (retry ? 2 : 1), $sformatf(
          "%s: calibration walk read its leaf and sent %0d AtomicCompares", name, found.size()));
    if (index < 0 || found.size() != (retry ? 2 : 1)) begin
      wait_idle();
      bfm_defaults();
      return;
    end
    if (retry) begin
      lead = int'(found[0].end_cycle - found[0].start_cycle);
      gap  = int'(found[1].start_cycle - found[0].end_cycle);
    end else begin
      lead = int'(axi_log[slice][index].end_cycle - axi_log[slice][index].start_cycle);
      gap  = int'(found[0].start_cycle - axi_log[slice][index].end_cycle);
    end
    $display("[%0d] %s: calibration: R beat %0d cycles after the address, next compare %0d after",
             cycle, name, lead, gap);
    wait_idle();
  end

  // Offsets are the fence's acceptance minus the timing R beat
  first_offset = -12;
  last_offset  = gap + 3;
  for (
      int offset = first_offset;
      offset <= last_offset && attempts < 3 * (last_offset - first_offset + 1);
      offset++
  ) begin
    longint unsigned va = base + stride * (attempts + 1);
    longint unsigned pa_old = pa_base + 2 * stride * (attempts + 1);
    longint unsigned pa_new = pa_old + stride;
    longint unsigned fenced = level == 0 ? va : va + 64'h10_0000;
    longint unsigned leaf;
    longint unsigned timing_start;
    longint unsigned timing_beat;
    longint unsigned old_read;
    longint unsigned drain_request;
    longint unsigned target;
    axi_rec_t found[$];
    int slice;
    int index;
    int id;
    int fid;
    int actual;
    int old_compares = 0;
    bit sent_after;
    attempts++;
    leaf = pt_map(PT_SV48, root, va, pa_old, level, PTE_V | PTE_R | PTE_W | PTE_X, cycle);
    if (retry) u_agent.edit_on_atomic(leaf, pt_make_pte(pa_new, PTE_V | PTE_R | PTE_W | PTE_X));
    precise_log_start();

    // Time the fence from the leaf read's address, or from the first compare's
    issue(0, SIDE_D, va + 64'h8, ACC_LOAD, PRIV_S, 0, id);
    while (!reqs[id].accepted) tick();
    precise_wait_read(leaf, reqs[id].accept_cycle, 5000, slice, index);
    if (index < 0) begin
      check(1'b0, $sformatf("%s, offset %0d: the walk read its leaf", name, offset));
      wait_idle();
      continue;
    end
    old_read = axi_log[slice][index].start_cycle;
    timing_start = old_read;
    if (retry) begin
      int compare_slice;
      int compare_index;
      wait_atomic(leaf, 5000, compare_slice, compare_index);
      if (compare_index < 0) begin
        check(1'b0, $sformatf("%s, offset %0d: the walk sent its first compare", name, offset));
        wait_idle();
        continue;
      end
      timing_start = axi_log[compare_slice][compare_index].start_cycle;
    end
    target = timing_start + longint'(lead + offset + delta);
    while (cycle + 1 < target) tick();
    fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, fenced, 0, 1, asid, 0, 0, 0));
    wait_fence(fid);
    wait_req(id);
    ad_fence_wait_compares();
    if (!fences[fid].done || !reqs[id].answered) continue;

    // Where the fence landed against the timing R beat
    atomics_of(leaf, found);
    timing_beat = retry ? (found.size() > 0 ? found[0].end_cycle : 0) :
        axi_log[slice][index].end_cycle;
    actual = int'(fences[fid].accept_cycle) - int'(timing_beat);
    drain_request = ad_fence_drain_request(fences[fid].accept_cycle);
    if (actual != offset && attempts < 3 * (last_offset - first_offset + 1)) begin
      delta += offset - actual;
      offset--;
    end

    // Compares of the walk that was in flight at the fence: every one after the leaf read of
    // before the fence with no newer leaf read, the first compare excluded in the retry case
    sent_after = 1'b0;
    foreach (found[k]) begin
      if (read_before(leaf, found[k].start_cycle) != old_read) continue;
      if (retry && k == 0) continue;
      old_compares++;
      if (found[k].start_cycle > fences[fid].accept_cycle) sent_after = 1'b1;
      check(ad_fence_answered(found[k]
            ) != 0 && fences[fid].done_cycle > found[k].end_cycle &&
                fences[fid].done_cycle > found[k].b_cycle,
            $sformatf(
            "%s, offset %0d: done at %0d follows the covered AtomicCompare sent %0d (R %0d, B %0d)",
            name,
            actual,
            fences[fid].done_cycle,
            found[k].start_cycle,
            found[k].end_cycle,
            found[k].b_cycle
            ));
      check(drain_request != 0 && found[k].start_cycle < drain_request, $sformatf(
            "%s, offset %0d: no compare of the fenced walk after the slices acknowledged (compare %0d, drain request %0d)",
            name,
            actual,
            found[k].start_cycle,
            drain_request
            ));
    end
    if (retry && found.size() > 0)
      check(ad_fence_answered(found[0]
            ) != 0 && fences[fid].done_cycle > found[0].end_cycle &&
                fences[fid].done_cycle > found[0].b_cycle,
            $sformatf(
            "%s, offset %0d: done at %0d follows the first AtomicCompare (R %0d, B %0d)",
            name,
            actual,
            fences[fid].done_cycle,
            found[0].end_cycle,
            found[0].b_cycle
            ));

    // The answer comes from a walk that read the leaf after the fence
    check(precise_first_read(leaf, fences[fid].accept_cycle + 1) != 0 && precise_first_read(
          leaf, fences[fid].accept_cycle + 1) < reqs[id].rsp_cycle, $sformatf(
          "%s, offset %0d: answered at %0d by a walk that read the leaf after the fence (at %0d)",
          name,
          actual,
          reqs[id].rsp_cycle,
          precise_first_read(
              leaf, fences[fid].accept_cycle + 1
          )
          ));
    expect_ok(id, retry ? pa_new : pa_old, level_size(level), 0, $sformatf(
              "%s, offset %0d: answer", name, actual));
    $display(
        "[%0d] %s, offset %0d: timing R beat %0d, fence accepted %0d, drain request %0d, done %0d (%0d cycles), %0d compares of the fenced walk%s, response %0d",
        cycle, name, actual, timing_beat, fences[fid].accept_cycle, drain_request,
        fences[fid].done_cycle, fence_latency(fid), old_compares,
        sent_after ? " (sent after acceptance)" : "", reqs[id].rsp_cycle);
    if (old_compares == 0) begin
      seen_none[actual] = 1'b1;
      if (fence_latency(fid) <= 32 + drain) none_quick[actual] = 1'b1;
    end else begin
      seen_sent[actual] = 1'b1;
    end
    outcomes = {outcomes, $sformatf(" %0d:%0d", actual, old_compares)};
    wait_idle();
  end

  // The mark landed between the data and the compare at least once; in the retry case that
  // fence's done pulse was not held
  foreach (seen_none[a])
    if (seen_sent.exists(a + 1) && (!retry || none_quick.exists(a))) met = 1'b1;
  $display("[%0d] %s: offset:compares of the fenced walk%s", cycle, name, outcomes);
  check(met, $sformatf(
        "%s: some fence accepted one cycle earlier than one that let the walk's %s out stopped it%s",
        name,
        retry ? "retry" : "compare",
        retry ? ", with done within 32 cycles plus drain" : ""
        ));
  u_agent.clear_all();
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// The 2 MiB case fences another 4 KiB page of the walk's leaf, which the walk's requested page
// does not show before the leaf returns
task automatic test_fence_ad_mark_before_compare();
  ad_fence_mark_sweep("fence_ad_mark_before_compare", 1'b0, 0);
  ad_fence_mark_sweep("fence_ad_mark_before_compare, 2 MiB leaf", 1'b0, 1);
endtask

task automatic test_fence_ad_mark_in_retry();
  ad_fence_mark_sweep("fence_ad_mark_in_retry", 1'b1, 0);
endtask
