// Fence precision tests, included in tb_top

// Fixed read latency on every slice; with early set, a read takes its data when its address is
// accepted, so a store made while the read is in flight is not seen by it
task automatic precise_memory(int latency, bit early);
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = latency;
    axi_cfg[s].r_latency_max = latency;
    axi_cfg[s].read_early = early;
  end
endtask

task automatic precise_log_start();
  for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
  axi_log_on = 1'b1;
endtask

// Reference answer of a request on memory as it stood at a cycle
function automatic ref_rsp_t precise_model(int id, longint unsigned at);
  req_rec_t   r = reqs[id];
  ref_req_t   req;
  ref_ctx_t   ctx;
  ref_build_t build;
  ref_trace   trace = new;
  req.va = r.va;
  req.access = r.access;
  req.priv = r.priv;
  req.virt = r.virt;
  ctx.satp = r.ctx.satp;
  ctx.vsatp = r.ctx.vsatp;
  ctx.hgatp = r.ctx.hgatp;
  ctx.sum = r.ctx.sum;
  ctx.mxr = r.ctx.mxr;
  ctx.vsum = r.ctx.vsum;
  ctx.vmxr = r.ctx.vmxr;
  ctx.madue = r.ctx.madue;
  ctx.mpbmte = r.ctx.mpbmte;
  ctx.hadue = r.ctx.hadue;
  ctx.hpbmte = r.ctx.hpbmte;
  build.hyp_en = HYP_EN != 0;
  build.svadu_en = SVADU_EN != 0;
  build.svnapot_en = SVNAPOT_EN != 0;
  return ref_translate(req, ctx, build, at, trace);
endfunction

function automatic bit precise_equal(int id, ref_rsp_t want);
  req_rec_t r = reqs[id];
  return r.answered && r.fault == want.fault && r.ppn == want.ppn && r.size == want.size &&
      r.pbmt == want.pbmt && r.gpa == want.gpa && r.implicit == want.implicit;
endfunction

// Check a response against the model at a cycle
function automatic void precise_expect(int id, longint unsigned at, string what);
  ref_rsp_t want = precise_model(id, at);
  check(precise_equal(id, want), $sformatf(
        "%s: model at cycle %0d says %s, seen %s", what, at, rsp_string_ref(want), rsp_string(id)));
endfunction

// Reads of one PTE word over every slice, started in [first, last]
function automatic int precise_reads_of(longint unsigned addr, longint unsigned first,
                                        longint unsigned last);
  int count = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (!axi_log[s][i].atomic && axi_log[s][i].addr == addr &&
        axi_log[s][i].start_cycle >= first && axi_log[s][i].start_cycle <= last)
    count++;
  return count;
endfunction

// Reads of any address over every slice, started in [first, last]
function automatic int precise_reads(longint unsigned first, longint unsigned last);
  int count = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (!axi_log[s][i].atomic && axi_log[s][i].start_cycle >= first &&
        axi_log[s][i].start_cycle <= last)
    count++;
  return count;
endfunction

// Start of the first read of a PTE word at or after a cycle, or 0
function automatic longint unsigned precise_first_read(longint unsigned addr,
                                                       longint unsigned from);
  longint unsigned first = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (!axi_log[s][i].atomic && axi_log[s][i].addr == addr && axi_log[s][i].start_cycle >= from &&
        (first == 0 || axi_log[s][i].start_cycle < first))
    first = axi_log[s][i].start_cycle;
  return first;
endfunction

// R beat of the last read started in [first, last], or 0
function automatic longint unsigned precise_last_beat(longint unsigned first,
                                                      longint unsigned last);
  longint unsigned beat = 0;
  longint unsigned started = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (!axi_log[s][i].atomic && axi_log[s][i].start_cycle >= first &&
        axi_log[s][i].start_cycle <= last && axi_log[s][i].start_cycle >= started) begin
    started = axi_log[s][i].start_cycle;
    beat = axi_log[s][i].end_cycle;
  end
  return beat;
endfunction

// Wait for the first read of a PTE word started at or after a cycle; its slice and index, or -1
task automatic precise_wait_read(longint unsigned addr, longint unsigned from, int limit,
                                 output int slice, output int index);
  slice = -1;
  index = -1;
  for (int waited = 0; waited < limit && index < 0; waited++) begin
    for (int s = 0; s < NUM_SLICES && index < 0; s++) begin
      index = axi_read_index(s, addr, from);
      if (index >= 0) slice = s;
    end
    if (index < 0) tick();
  end
endtask

// Fence ports watched for the starvation guard: a core with no fence in the block must be ready.
// The cycle right after a done pulse is excused, as in the guard spans of the fence tests.
bit precise_watch = 1'b0;
int precise_pending[MAX_CORES];
longint unsigned precise_done_at[MAX_CORES];
int precise_ready_low = 0;
longint unsigned precise_ready_low_first = 0;

always @(posedge clk) begin
  if (rst) begin
    for (int c = 0; c < MAX_CORES; c++) begin
      precise_pending[c] = 0;
      precise_done_at[c] = cycle;
    end
  end else begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (precise_watch && precise_pending[c] == 0 && cycle > precise_done_at[c] + 1 &&
          !s_fence_ready[c]) begin
        if (precise_ready_low == 0) precise_ready_low_first = cycle;
        precise_ready_low++;
      end
      if (s_fence_valid[c] && s_fence_ready[c]) precise_pending[c]++;
      if (s_fence_done[c]) begin
        precise_pending[c]--;
        precise_done_at[c] = cycle;
      end
    end
  end
end

// HFENCE.GVMA of one guest page whose G-stage leaf read is in flight for a walk. With table_page
// clear the page is the data page, whose leaf the walk reads last. With it set the page holds the
// walk's VS leaf table, and its new host page holds a copy of that table that names another page.
task automatic gvma_inflight_case(guest_t g, bit table_page, int n, int offset, int latency);
  int fencer = NUM_CORES > 1 ? 1 : 0;
  longint unsigned region = 64'h0000_0000_5400_0000 + 64'h0040_0000 * n;
  longint unsigned gregion = 64'h0000_0001_5400_0000 + 64'h0040_0000 * n;
  longint unsigned pa_base = 64'h0000_000b_0000_0000 + 64'h0100_0000 * n;
  longint unsigned va = region + (table_page ? 64'h0020_5000 : 64'h5000);
  longint unsigned gpa = gregion + (va - region);
  longint unsigned pa_old = pa_base + (va - region);
  longint unsigned pa_new = pa_old + 64'h0080_0000;
  longint unsigned neighbour;
  longint unsigned table_gpa = 0;
  longint unsigned table_copy = 0;
  longint unsigned fenced;
  longint unsigned watch;
  ref_rsp_t old_answer;
  ref_rsp_t new_answer;
  axi_rec_t read;
  int slice;
  int index;
  int id;
  int fid;
  int late;
  string what;
  if (table_page) what = "G-stage leaf of the VS leaf table page";
  else what = "G-stage leaf of the data page";
  what = $sformatf("%s, fence %0d cycles after its read address", what, offset);
  $display("[%0d] fence_gvma_leaf_inflight: %s", cycle, what);

  // A neighbour in the same slice warms the walk caches, sharing the data page's G leaf table, or
  // for the table case only the VS tables above the leaf table
  neighbour = page_in_slice(table_page ? region + 64'h5000 : va + 64'h1000, slice_of(va));
  void'(guest_map(
      g,
      neighbour,
      gregion + (neighbour - region),
      0,
      PTE_LEAF_URWX,
      pa_base + (neighbour - region),
      0,
      PTE_GSTAGE
  ));
  void'(guest_map(g, va, gpa, 0, PTE_LEAF_URWX, pa_old, 0, PTE_GSTAGE));
  if (table_page) begin
    table_gpa  = vs_pte_gpa(g, va, 0) & ~64'hfff;
    table_copy = pt_alloc(64'h1000, 64'h1000);
    void'(pt_map(g.gmode, g.groot, gpa + 64'h1000, pa_new, 0, PTE_GSTAGE, cycle));
    mem_write(table_copy + 8 * pt_index(g.vsmode, va, 0), pt_make_pte(gpa + 64'h1000, PTE_LEAF_URWX
              ), cycle);
  end
  fenced = table_page ? table_gpa : gpa;
  watch  = pt_find(g.gmode, g.groot, fenced, 0);
  check(watch != 0, {what, ": the fenced page has a 4 KiB G-stage leaf"});
  translate(0, SIDE_D, neighbour, ACC_LOAD, PRIV_U, 1, id);
  precise_expect(id, reqs[id].accept_cycle, {what, ": neighbour"});

  // Miss, and wait for the G-stage leaf read of the fenced page
  precise_log_start();
  issue(0, SIDE_D, va + 64'h18, ACC_LOAD, PRIV_U, 1, id);
  while (!reqs[id].accepted) tick();
  precise_wait_read(watch, reqs[id].accept_cycle, 20000, slice, index);
  check(index >= 0, {what, ": the walk read the fenced page's G-stage leaf"});
  tick(offset);

  // Remap the page at the G stage, then fence it
  if (table_page) void'(pt_map(g.gmode, g.groot, table_gpa, table_copy, 0, PTE_GSTAGE, cycle));
  else void'(pt_map(g.gmode, g.groot, gpa, pa_new, 0, PTE_GSTAGE, cycle));
  fid = fence_push(fencer, fence_make(`DZ_FENCE_HGVMA, fenced + 64'h240, 0, 1, 0, 0, g.vmid, 0));
  wait_fence(fid);
  wait_req(id);
  if (index < 0 || !fences[fid].done || !reqs[id].answered) return;
  read = axi_log[slice][index];
  old_answer = precise_model(id, reqs[id].accept_cycle);
  new_answer = precise_model(id, fences[fid].accept_cycle);
  $display(
      "[%0d] fence_gvma_leaf_inflight: read address %0d, R beat %0d, fence accepted %0d done %0d, response %0d",
      cycle, read.start_cycle, read.end_cycle, fences[fid].accept_cycle, fences[fid].done_cycle,
      reqs[id].rsp_cycle);

  // The case must be what it says
  check(!rsp_equal(old_answer, new_answer), {what, ": the remap changes the answer"});
  if (offset + 8 < latency)
    check(fences[fid].accept_cycle > read.start_cycle && fences[fid].accept_cycle < read.end_cycle,
          {what, ": fence accepted while the read was in flight"});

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

  // Later requests from another L1 and from the issuing core
  translate(0, SIDE_I, va + 64'h20, ACC_FETCH, PRIV_U, 1, late);
  precise_expect(late, reqs[late].accept_cycle, {what, ": I side after done"});
  check(reqs[late].ppn == new_answer.ppn, {what, ": I side after done has the new page"});
  if (fencer != 0) begin
    translate(fencer, SIDE_D, va + 64'h28, ACC_LOAD, PRIV_U, 1, late);
    precise_expect(late, reqs[late].accept_cycle, {what, ": issuing core after done"});
    check(reqs[late].ppn == new_answer.ppn, {what, ": issuing core after done has the new page"});
  end
  axi_log_on = 1'b0;
endtask

task automatic test_fence_gvma_leaf_inflight();
  int latency = 100;
  int offsets[4];
  int n = 0;
  guest_t g;
  if (HYP_EN == 0) begin
    check(1'b0, "fence_gvma_leaf_inflight needs a build with two-stage translation");
    return;
  end
  offsets = '{1, latency / 2, latency - 10, latency + 6};
  g = guest_new(PT_SV48, PT_SV48X4, 41, 42);
  set_ctx(0, guest_ctx(g));
  if (NUM_CORES > 1) set_ctx(1, guest_ctx(g));
  precise_memory(latency, 1'b1);
  for (int table_page = 0; table_page < 2; table_page++)
    foreach (offsets[i]) begin
      gvma_inflight_case(g, table_page[0], n, offsets[i], latency);
      n++;
    end
  bfm_defaults();
endtask

// A 2 MiB G-stage leaf holds a VS leaf table and data pages; it is moved to another host block and
// fenced by HFENCE.GVMA of another address inside it, then moved back
task automatic test_fence_gvma_superpage();
  guest_t g;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  longint unsigned gbase = 64'h0000_0003_0000_0000;
  longint unsigned host[2];
  longint unsigned fence_gpa[2];
  longint unsigned va_table = 64'h0000_0000_7600_3000;
  longint unsigned va_data = 64'h0000_0000_7640_3000;
  longint unsigned table_gpa = gbase + 64'h3000;
  longint unsigned leaf_offset;
  longint unsigned va[2];
  int id;
  int fid;
  if (HYP_EN == 0) begin
    check(1'b0, "fence_gvma_superpage needs a build with two-stage translation");
    return;
  end
  host = '{64'h0000_000c_0000_0000, 64'h0000_000c_0040_0000};
  fence_gpa = '{gbase + 64'h1f_f000, gbase + 64'h10_0123};
  va = '{va_table, va_data};
  g = guest_new(PT_SV48, PT_SV48X4, 71, 72);

  // The guest block at the G stage, the VS leaf table of va_table inside it, and two copies of
  // that table in the two host blocks, naming different data pages of the block
  void'(pt_map(g.gmode, g.groot, gbase, host[0], 1, PTE_GSTAGE, cycle));
  void'(pt_map_guest(
      g.vsmode, g.vsroot, g.gmode, g.groot, va_table, gbase + 64'h5000, 0, PTE_LEAF_URWX, cycle
  ));
  pt_guest_write(g.gmode, g.groot, vs_pte_gpa(g, va_table, 1), pt_make_pte(table_gpa, PTE_V),
                 cycle);
  leaf_offset = (table_gpa & 64'h1f_ffff) + 8 * pt_index(g.vsmode, va_table, 0);
  mem_write(host[0] + leaf_offset, pt_make_pte(gbase + 64'h5000, PTE_LEAF_URWX), cycle);
  mem_write(host[1] + leaf_offset, pt_make_pte(gbase + 64'h6000, PTE_LEAF_URWX), cycle);
  check(vs_pte_gpa(g, va_table, 0) == table_gpa + 8 * pt_index(g.vsmode, va_table, 0),
        "superpage: the VS leaf table of the first page is inside the guest block");

  // The second page has its VS tables elsewhere and its data inside the block
  void'(pt_map_guest(
      g.vsmode, g.vsroot, g.gmode, g.groot, va_data, gbase + 64'h7000, 0, PTE_LEAF_URWX, cycle
  ));
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, guest_ctx(g));
  precise_log_start();
  for (int c = 0; c < NUM_CORES; c++)
    foreach (va[p]) begin
      translate(c, SIDE_D, va[p], ACC_LOAD, PRIV_U, 1, id);
      precise_expect(id, reqs[id].accept_cycle, $sformatf(
                     "superpage: core %0d page %0d before the remap", c, p));
    end
  check(precise_reads_of(host[0] + leaf_offset, 0, cycle) > 0,
        "superpage: the walk read the VS leaf table through the guest block");

  for (int round = 0; round < 2; round++) begin
    longint unsigned old_host = host[round];
    longint unsigned new_host = host[1-round];
    longint unsigned remap_cycle;
    int stale = 0;
    string what = $sformatf(
        "round %0d, block moved from %h to %h, HFENCE.GVMA of %h",
        round,
        old_host,
        new_host,
        fence_gpa[round]
    );
    $display("[%0d] fence_gvma_superpage: %s", cycle, what);
    precise_log_start();
    remap_cycle = cycle;
    void'(pt_map(g.gmode, g.groot, gbase, new_host, 1, PTE_GSTAGE, cycle));
    do_fence(fencer, fence_make(`DZ_FENCE_HGVMA, fence_gpa[round], 0, 1, 0, 0, g.vmid, 0), fid);

    // Every core and side reads both pages again
    for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++)
    foreach (va[p]) begin
      translate(c, side, va[p] + 64'h10 * round, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_U, 1,
                id);
      precise_expect(id, reqs[id].accept_cycle, $sformatf(
                     "superpage %s: core %0d side %0d page %0d after done", what, c, side, p));
      check(!rsp_equal(precise_model(id, remap_cycle - 1), precise_model(id, reqs[id].accept_cycle)
            ), $sformatf("superpage %s: page %0d moved with the block", what, p));
    end

    // No read after done goes through the old host block, and the leaf table is read in the new
    for (int s = 0; s < NUM_SLICES; s++)
    foreach (axi_log[s][i])
    if (!axi_log[s][i].atomic && axi_log[s][i].start_cycle > fences[fid].done_cycle &&
          axi_log[s][i].addr >= old_host && axi_log[s][i].addr < old_host + 64'h20_0000) begin
      stale++;
      $display("[%0d] fence_gvma_superpage: read of %h at %0d after done at %0d", cycle,
               axi_log[s][i].addr, axi_log[s][i].start_cycle, fences[fid].done_cycle);
    end
    check(stale == 0, $sformatf(
          "superpage %s: %0d reads through the old host block after done", what, stale));
    check(precise_reads_of(new_host + leaf_offset, fences[fid].done_cycle + 1, cycle) > 0, {
          "superpage ", what, ": the VS leaf table is read through the new host block"});
  end
  axi_log_on = 1'b0;
endtask

// 2 MiB answers to L1 miss slots and address fences inside or outside the answer's page, at cycle
// offsets around the R beat of the walk's last read. A fence inside restarts the miss, and one
// outside leaves the answer, which also fills the L2.
task automatic slot_superpage(bit virt);
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int offsets[9];
  longint unsigned base = virt ? 64'h0000_0000_c000_0000 : 64'h0000_0000_8000_0000;
  longint unsigned gbase = 64'h0000_0002_8000_0000;
  longint unsigned pa_base = virt ? 64'h0000_000d_8000_0000 : 64'h0000_000d_0000_0000;
  longint unsigned root = 0;
  guest_t g;
  int priv = virt ? PRIV_U : PRIV_S;
  int asid = 62;
  int target_slice;
  int cal;
  int k = 0;
  int restarted = 0;
  int answered_before = 0;
  int kept = 0;
  int id;
  string name;
  if (virt) name = "V=1 HFENCE.VVMA";
  else name = "V=0 SFENCE.VMA";
  offsets = '{-150, -60, -30, -6, -2, 0, 2, 4, 8};
  if (virt) begin
    g = guest_new(PT_SV48, PT_SV48X4, 63, 64);
    set_ctx(0, guest_ctx(g));
    if (fencer != 0) set_ctx(fencer, guest_ctx(g));
  end else begin
    root = pt_new_root(PT_SV48);
    set_ctx(0, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
    if (fencer != 0) set_ctx(fencer, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  end
  target_slice = slice_of(base + 64'h3000);

  // Every 2 MiB page with its old and new mapping, and its neighbour outside it, over 20 pages
  for (int page = 0; page < 2 + 2 * $size(offsets); page++)
    for (int which = 0; which < 2; which++) begin
      longint unsigned va2m = base + 64'h40_0000 * page + 64'h20_0000 * which;
      longint unsigned out = pa_base + 64'h100_0000 * page + 64'h40_0000 * which;
      if (virt) begin
        longint unsigned gpa = gbase + 64'h100_0000 * page + 64'h40_0000 * which;
        void'(pt_map(g.gmode, g.groot, gpa, out, 1, PTE_GSTAGE, cycle));
        void'(pt_map(g.gmode, g.groot, gpa + 64'h20_0000, out + 64'h20_0000, 1, PTE_GSTAGE, cycle));
        void'(pt_map_guest(
            g.vsmode, g.vsroot, g.gmode, g.groot, va2m, gpa, 1, PTE_LEAF_URWX, cycle
        ));
      end else begin
        void'(pt_map(PT_SV48, root, va2m, out, 1, PTE_LEAF_RWX, cycle));
      end
    end

  // Warm the walk caches, then measure a walk's last R beat from acceptance
  translate(0, SIDE_D, page_in_slice(base + 64'h3000, target_slice) + 64'h10, ACC_LOAD, priv, virt,
            id);
  precise_expect(id, reqs[id].accept_cycle, {name, ": warm-up"});
  precise_log_start();
  translate(0, SIDE_D, page_in_slice(base + 64'h40_3000, target_slice) + 64'h10, ACC_LOAD, priv,
            virt, id);
  precise_expect(id, reqs[id].accept_cycle, {name, ": calibration"});
  cal = int'(precise_last_beat(reqs[id].accept_cycle, reqs[id].rsp_cycle)) -
      int'(reqs[id].accept_cycle);
  check(cal > 0, {name, ": calibration walk read memory"});
  $display("[%0d] fence_slot_superpage: %s, last R beat %0d cycles after acceptance", cycle, name,
           cal);
  k = 2;

  foreach (offsets[o])
    for (int in_page = 1; in_page >= 0; in_page--) begin
      longint unsigned page = base + 64'h40_0000 * k;
      longint unsigned va = page_in_slice(page + 64'h3000, target_slice) + 64'h10;
      longint unsigned fence_addr = in_page ? page + 64'h1a_5000 : page + 64'h20_5000;
      longint unsigned moved = in_page ? page : page + 64'h20_0000;
      longint unsigned leaf;
      longint target;
      ref_rsp_t old_answer;
      ref_rsp_t new_answer;
      int fid;
      int late;
      int leaf_reads;
      int actual;
      longint unsigned remap_cycle;
      longint unsigned first_read;
      string what;
      if (in_page) what = "inside";
      else what = "outside";
      what = $sformatf("%s %s the 2 MiB page, fence at offset %0d of the last R beat", name, what,
                       offsets[o]);
      $display("[%0d] fence_slot_superpage: %s", cycle, what);
      leaf = virt ? pt_gpa_to_pa(g.gmode, g.groot, vs_pte_gpa(g, page, 1)) :
          pt_find(PT_SV48, root, page, 1);
      precise_log_start();
      issue(0, SIDE_D, va, ACC_LOAD, priv, virt, id);
      while (!reqs[id].accepted) tick();

      // Move the page the fence names, then present the fence to be accepted at the target cycle
      target = longint'(reqs[id].accept_cycle) + longint'(cal) + longint'(offsets[o]);
      while (longint'(cycle) + 1 < target) tick();
      remap_cycle = cycle;
      if (virt) begin
        longint unsigned gpa_now = pt_pte_pa(
            pt_guest_read(g.gmode, g.groot, vs_pte_gpa(g, moved, 1))
        );
        void'(pt_map_guest(
            g.vsmode,
            g.vsroot,
            g.gmode,
            g.groot,
            moved,
            gpa_now + 64'h20_0000,
            1,
            PTE_LEAF_URWX,
            cycle
        ));
        fid =
            fence_push(fencer, fence_make(`DZ_FENCE_HVVMA, fence_addr, 0, 1, g.asid, 0, g.vmid, 0));
      end else begin
        longint unsigned pte = mem_read(pt_find(PT_SV48, root, moved, 1));
        void'(pt_map(PT_SV48, root, moved, pt_pte_pa(pte) + 64'h20_0000, 1, PTE_LEAF_RWX, cycle));
        fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, fence_addr, 0, 1, asid, 0, 0, 0));
      end
      wait_req(id);
      wait_fence(fid);
      if (!reqs[id].answered || !fences[fid].done) begin
        k++;
        continue;
      end
      leaf_reads = precise_reads_of(leaf, reqs[id].accept_cycle, reqs[id].rsp_cycle);
      first_read = precise_first_read(leaf, reqs[id].accept_cycle);
      actual = int'(fences[fid].accept_cycle) - int'(reqs[id].accept_cycle) - cal;
      old_answer = precise_model(id, reqs[id].accept_cycle);
      new_answer = precise_model(id, fences[fid].accept_cycle);
      $display(
          "[%0d] fence_slot_superpage: fence accepted at offset %0d, done %0d, response %0d, %0d reads of the leaf PTE",
          cycle, actual, fences[fid].done_cycle, reqs[id].rsp_cycle, leaf_reads);

      if (in_page) begin
        check(!rsp_equal(old_answer, new_answer), {what, ": the remap changes the answer"});
        if (reqs[id].rsp_cycle > fences[fid].done_cycle) begin
          restarted++;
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

          // A leaf read that began before the remap returned the old leaf, so the miss must walk again
          if (first_read != 0 && first_read < remap_cycle)
            check(leaf_reads >= 2, $sformatf(
                  "%s: the miss was sent again and walked again (%0d reads of the leaf PTE)",
                  what,
                  leaf_reads
                  ));
        end else begin
          answered_before++;
          check(precise_equal(id, new_answer) || precise_equal(id, old_answer), $sformatf(
                "%s: answer before done is one of the mappings, seen %s", what, rsp_string(id)));
        end
        translate(0, SIDE_I, va + 64'h8, ACC_FETCH, priv, virt, late);
        precise_expect(late, reqs[late].accept_cycle, {what, ": I side after done"});
      end else begin
        kept++;
        check(precise_equal(id, old_answer), $sformatf(
              "%s: answer kept, model %s, seen %s", what, rsp_string_ref(old_answer), rsp_string(id)
              ));
        check(leaf_reads == 1, $sformatf(
              "%s: answer kept without a second walk (%0d reads of the leaf PTE)", what, leaf_reads
              ));

        // The kept answer filled the L2: another L1 hits it without reading memory
        translate(0, SIDE_I, va + 64'h8, ACC_FETCH, priv, virt, late);
        precise_expect(late, reqs[late].accept_cycle, {what, ": I side afterwards"});
        check(latency(late) <= 8 && precise_reads(reqs[late].accept_cycle, reqs[late].rsp_cycle
              ) == 0, $sformatf(
              "%s: I side hits the L2 (latency %0d, %0d reads)",
              what,
              latency(
                  late
              ),
              precise_reads(
                  reqs[late].accept_cycle, reqs[late].rsp_cycle
              )
              ));
        translate(0, SIDE_D, moved + 64'h5008, ACC_LOAD, priv, virt, late);
        precise_expect(late, reqs[late].accept_cycle, {what, ": the fenced page after done"});
      end
      k++;
    end
  check(restarted > 0, $sformatf(
        "%s: some fence inside the page was done before the answer (%0d of %0d)",
        name,
        restarted,
        restarted + answered_before
        ));
  $display("[%0d] fence_slot_superpage: %s: %0d answers after done, %0d before, %0d kept", cycle,
           name, restarted, answered_before, kept);
  axi_log_on = 1'b0;
endtask

task automatic test_fence_slot_superpage();
  precise_memory(100, 1'b1);
  slot_superpage(0);
  if (HYP_EN != 0) slot_superpage(1);
  bfm_defaults();
endtask

// A walk spans a fence that does not cover it; the fill must land, so the next request from
// another L1 hits the L2
task automatic unrelated_fill_case(string what, bit virt, longint unsigned va, fence_t fence,
                                   longint unsigned trigger);
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int priv = virt ? PRIV_U : PRIV_S;
  int id;
  int fid;
  int slice;
  int index;
  int late;
  $display("[%0d] fence_unrelated_fill: %s", cycle, what);
  precise_log_start();
  issue(0, SIDE_D, va, ACC_LOAD, priv, virt, id);
  while (!reqs[id].accepted) tick();

  // Fence once the walk has issued the read it is waiting for
  if (trigger != 0) precise_wait_read(trigger, reqs[id].accept_cycle, 20000, slice, index);
  else begin
    index = -1;
    for (int waited = 0; waited < 20000 && index < 0; waited++) begin
      tick();
      if (precise_reads(reqs[id].accept_cycle, cycle) > 0) index = 0;
    end
  end
  check(index >= 0, {what, ": the walk read memory"});
  fid = fence_push(fencer, fence);
  wait_fence(fid);
  wait_req(id);
  if (!reqs[id].answered || !fences[fid].done) return;
  check(
      fences[fid].accept_cycle > reqs[id].accept_cycle &&
          fences[fid].done_cycle < reqs[id].rsp_cycle,
      $sformatf(
      "%s: the walk spans the fence (request %0d to %0d, fence %0d to %0d)",
      what,
      reqs[id].accept_cycle,
      reqs[id].rsp_cycle,
      fences[fid].accept_cycle,
      fences[fid].done_cycle
      ));
  precise_expect(id, reqs[id].accept_cycle, {what, ": the walk's answer"});

  // Let any sweep end, so the block is unloaded for the L2-hit latency
  wait_sweeps_idle();

  // The same page from the I side, and from another core of the same ASID domain
  for (int n = 0; n < (NUM_CORES > 1 ? 2 : 1); n++) begin
    int core = n;
    int side = n == 0 ? SIDE_I : SIDE_D;
    translate(core, side, va + 64'h40, side == SIDE_I ? ACC_FETCH : ACC_LOAD, priv, virt, late);
    precise_expect(late, reqs[late].accept_cycle, $sformatf(
                   "%s: core %0d side %0d afterwards", what, core, side));
    check(latency(late) <= 8 && precise_reads(reqs[late].accept_cycle, reqs[late].rsp_cycle) == 0,
          $sformatf(
          "%s: core %0d side %0d hits the L2 (latency %0d, %0d PTE reads)",
          what,
          core,
          side,
          latency(
              late
          ),
          precise_reads(
              reqs[late].accept_cycle, reqs[late].rsp_cycle
          )
          ));
  end
  axi_log_on = 1'b0;
endtask

task automatic test_fence_unrelated_fill();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned base = 64'h0000_0000_9000_0000;
  longint unsigned pa = 64'h0000_000e_0000_0000;
  int asid = 1;
  int fid;
  bit error;

  // Core 1 shares core 0's ASID domain, so it can hit what core 0's walks fill
  if (NUM_CORES > 1) begin
    u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4), 32'h0, 4'hf, error);
    do_fence(1, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);
  end
  for (int c = 0; c < (NUM_CORES > 1 ? 2 : 1); c++)
    set_ctx(c, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  precise_memory(60, 1'b0);
  for (int k = 0; k < 2; k++)
    void'(pt_map(PT_SV48, root, base + 64'h10_0000 * k, pa + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle));
  unrelated_fill_case("V=0 walk across an SFENCE.VMA of another ASID", 0, base, fence_make(
                      `DZ_FENCE_SFENCE, 0, 1, 0, asid + 1, 0, 0, 0), 0);
  unrelated_fill_case("V=0 walk across an SFENCE.VMA of another page at its leaf read", 0,
                      base + 64'h10_0000, fence_make(
                      `DZ_FENCE_SFENCE, base + 64'h13_5000, 0, 1, asid, 0, 0, 0), pt_find(
                      PT_SV48, root, base + 64'h10_0000, 0));

  if (HYP_EN != 0) begin
    guest_t g = guest_new(PT_SV48, PT_SV48X4, 3, 5);
    longint unsigned gva = 64'h0000_0000_9800_0000;
    longint unsigned gpa = 64'h0000_0001_9000_0000;
    longint unsigned leaf_gpa[3];
    for (int c = 0; c < (NUM_CORES > 1 ? 2 : 1); c++) set_ctx(c, guest_ctx(g));
    for (int k = 0; k < 3; k++)
    leaf_gpa[k] = guest_map(
        g,
        gva + 64'h10_0000 * k,
        gpa + 64'h10_0000 * k,
        0,
        PTE_LEAF_URWX,
        pa + 64'h80_0000 + 64'h1000 * k,
        0,
        PTE_GSTAGE
    );
    unrelated_fill_case("V=1 walk across an HFENCE.VVMA of another page at its VS leaf read", 1,
                        gva, fence_make(
                        `DZ_FENCE_HVVMA, gva + 64'h3_5000, 0, 1, g.asid, 0, g.vmid, 0),
                        pt_gpa_to_pa(g.gmode, g.groot, leaf_gpa[0]));
    unrelated_fill_case("V=1 walk across an HFENCE.VVMA of another ASID", 1, gva + 64'h10_0000,
                        fence_make(`DZ_FENCE_HVVMA, 0, 1, 0, g.asid + 1, 0, g.vmid, 0), 0);
    unrelated_fill_case("V=1 walk across an HFENCE.GVMA of another VMID", 1, gva + 64'h20_0000,
                        fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, g.vmid + 1, 0), 0);
  end
  if (NUM_CORES > 1) begin
    u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4), 32'h1, 4'hf, error);
    do_fence(1, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);
  end
  bfm_defaults();
endtask

// One cold nested walk on slow memory. The twin walk runs alone, and the watched walk, of a guest
// with the same table layout, runs under HFENCE.VVMA of other pages of its address space every 150
// cycles. Both must read memory the same number of times.
task automatic nested_walk(guest_t g, longint unsigned va, bit fenced, output int id,
                           output int reads, output int fences_during);
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int fid = -1;
  int sent = 0;
  longint unsigned next_fence;
  fences_during = 0;
  precise_log_start();
  precise_ready_low = 0;
  precise_watch = fenced;
  issue(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, id);
  while (!reqs[id].accepted) tick();
  next_fence = cycle + 150;
  for (int waited = 0; waited < 40000 && !reqs[id].answered; waited++) begin
    if (fenced && cycle >= next_fence && (fid < 0 || fences[fid].done)) begin
      sent++;
      fid = fence_push(
          fencer,
          fence_make(
              `DZ_FENCE_HVVMA, va + 64'h1_0000 * (sent % 7 + 1), 0, 1, g.asid, 0, g.vmid, 0)
      );
      next_fence = cycle + 150;
    end
    tick();
  end
  wait_req(id);
  if (fid >= 0) wait_fence(fid);
  precise_watch = 1'b0;
  reads = precise_reads(reqs[id].accept_cycle, reqs[id].rsp_cycle);
  foreach (fences[f])
    if (fences[f].accepted && fences[f].accept_cycle > reqs[id].accept_cycle &&
        fences[f].done && fences[f].done_cycle < reqs[id].rsp_cycle)
      fences_during++;
  axi_log_on = 1'b0;
endtask

task automatic test_fence_nested_no_restart();
  guest_t twin;
  guest_t g;
  longint unsigned va = 64'h0000_0042_1234_5000;
  longint unsigned gpa_offset = 64'h0010_0000;
  longint unsigned vs_pte[4];
  int twin_id;
  int id;
  int twin_reads;
  int reads;
  int fences_during;
  int unused;
  if (HYP_EN == 0) begin
    check(1'b0, "fence_nested_no_restart needs a build with two-stage translation");
    return;
  end

  // Two guests with the same table layout, each in a guest-physical gigabyte of its own
  pt_alloc_init(pt_next_pa, 64'h0000_0002_0000_0000);
  twin = guest_new(PT_SV48, PT_SV48X4, 81, 82);
  void'(guest_map(
      twin,
      va,
      64'h0000_0002_0000_0000 + gpa_offset,
      0,
      PTE_LEAF_URWX,
      64'h0000_000f_0000_0000,
      0,
      PTE_GSTAGE
  ));
  pt_alloc_init(pt_next_pa, 64'h0000_0002_4000_0000);
  g = guest_new(PT_SV48, PT_SV48X4, 83, 84);
  void'(guest_map(
      g,
      va,
      64'h0000_0002_4000_0000 + gpa_offset,
      0,
      PTE_LEAF_URWX,
      64'h0000_000f_0010_0000,
      0,
      PTE_GSTAGE
  ));
  for (int level = 0; level < 4; level++)
    vs_pte[level] = pt_gpa_to_pa(g.gmode, g.groot, vs_pte_gpa(g, va, level));
  precise_memory(100, 1'b0);

  // The twin alone gives one walk's worth of reads
  set_ctx(0, guest_ctx(twin));
  nested_walk(twin, va, 0, twin_id, twin_reads, unused);
  precise_expect(twin_id, reqs[twin_id].accept_cycle, "nested: the twin's answer");
  $display("[%0d] fence_nested_no_restart: the twin walk read memory %0d times in %0d cycles",
           cycle, twin_reads, latency(twin_id));

  // The watched walk under address fences of other pages
  set_ctx(0, guest_ctx(g));
  if (NUM_CORES > 1) set_ctx(1, guest_ctx(g));
  nested_walk(g, va, 1, id, reads, fences_during);
  $display(
      "[%0d] fence_nested_no_restart: the walk read memory %0d times in %0d cycles, %0d fences done during it, fence ready low %0d cycles from %0d",
      cycle, reads, latency(id), fences_during, precise_ready_low, precise_ready_low_first);
  precise_expect(id, reqs[id].accept_cycle, "nested: the answer");
  check(fences_during >= 5, $sformatf(
        "nested: at least five fences done during the walk (%0d)", fences_during));
  check(reads == twin_reads, $sformatf(
        "nested: one walk's worth of reads, %0d against the twin's %0d", reads, twin_reads));
  for (int level = 0; level < 4; level++) begin
    int count = 0;
    for (int s = 0; s < NUM_SLICES; s++)
    foreach (axi_log[s][i])
    if (!axi_log[s][i].atomic && axi_log[s][i].addr == vs_pte[level] &&
          axi_log[s][i].start_cycle >= reqs[id].accept_cycle &&
          axi_log[s][i].start_cycle <= reqs[id].rsp_cycle)
      count++;
    check(count == 1, $sformatf(
          "nested: VS-stage PTE of level %0d read %0d times, once expected", level, count));
  end
  check(precise_ready_low == 0, $sformatf(
        "nested: s_fence_ready stays high for cores with no fence in the block (low %0d cycles, first %0d)",
        precise_ready_low,
        precise_ready_low_first
        ));
  check(guard_seen_from(reqs[id].accept_cycle) == 0, "nested: the starvation guard is not seen");
  foreach (fences[f])
    if (fences[f].accepted && fences[f].accept_cycle > reqs[id].accept_cycle)
      check(fences[f].accept_cycle <= fences[f].present_cycle + 1, $sformatf(
            "nested: fence %0d accepted %0d cycles after it was presented",
            f,
            fences[f].accept_cycle - fences[f].present_cycle
            ));
  bfm_defaults();
endtask
