// Fence tests, included in tb_top

// Restarts of one miss after which the starvation guard holds new fences off
localparam int GUARD_RESTARTS = 8;

// Starvation guard seen at the ports: a core presents a fence, has none of its own in the block
// and is not ready
typedef struct {
  longint unsigned first;
  longint unsigned last;
} span_t;
span_t guard_spans[$];
int fence_inside[MAX_CORES];
longint unsigned fence_last_done[MAX_CORES];

always @(posedge clk) begin
  if (rst) begin
    for (int c = 0; c < MAX_CORES; c++) begin
      fence_inside[c] = 0;
      fence_last_done[c] = cycle;
    end
  end else begin
    bit held;
    held = 1'b0;
    for (int c = 0; c < NUM_CORES; c++)
      if (s_fence_valid[c] && !s_fence_ready[c] && fence_inside[c] == 0 &&
          cycle > fence_last_done[c] + 1)
        held = 1'b1;
    if (held) begin
      if (guard_spans.size() > 0 && guard_spans[$].last + 1 == cycle) guard_spans[$].last = cycle;
      else guard_spans.push_back('{first: cycle, last: cycle});
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (s_fence_valid[c] && s_fence_ready[c]) fence_inside[c]++;
      if (s_fence_done[c]) begin
        fence_inside[c]--;
        fence_last_done[c] = cycle;
      end
    end
  end
end

// First cycle at or after a given one in which the guard was seen, or 0
function automatic longint unsigned guard_seen_from(longint unsigned from_cycle);
  foreach (guard_spans[i])
    if (guard_spans[i].last >= from_cycle)
      return guard_spans[i].first > from_cycle ? guard_spans[i].first : from_cycle;
  return 0;
endfunction

// PTE addresses of a request's walk in the tables as they stand at a cycle
function automatic void request_walk(int id, longint unsigned at_cycle, ref_trace trace);
  req_rec_t r = reqs[id];
  ref_req_t req;
  ref_ctx_t ctx;
  ref_build_t build;
  req.va = r.va;
  req.access = r.access;
  req.priv = r.priv;
  req.virt = r.virt;
  ctx.satp = r.ctx.satp;
  ctx.vsatp = r.ctx.vsatp;
  ctx.hgatp = r.ctx.hgatp;
  build.hyp_en = HYP_EN != 0;
  build.svadu_en = SVADU_EN != 0;
  build.svnapot_en = SVNAPOT_EN != 0;
  trace.clear();
  void'(ref_translate(req, ctx, build, at_cycle, trace));
endfunction

// Cycles of the reads of a request's first PTE on its slice while it was open, from the memory
// log; every walk of the request, a restarted one included, starts with that read when no walk
// cache serves it
function automatic void walk_starts(int id, ref longint unsigned starts[$]);
  req_rec_t r = reqs[id];
  ref_trace trace = new;
  int slice = slice_of(r.va);
  starts.delete();
  request_walk(id, r.accept_cycle, trace);
  if (trace.words.size() == 0) return;
  foreach (axi_log[slice][i]) begin
    axi_rec_t a = axi_log[slice][i];
    if (a.atomic || a.addr != trace.words[0] || a.start_cycle < r.accept_cycle) continue;
    if (r.answered && a.start_cycle > r.rsp_cycle) continue;
    starts.push_back(a.start_cycle);
  end
endfunction

// Address-space match of a fence and a miss: the type against V, then ASID and VMID, any address
function automatic bit fence_covers_space(fence_t fence, req_rec_t r);
  case (fence.ftype)
    `DZ_FENCE_SFENCE: return !r.virt && (fence.asid_all || fence.asid == atp_asid(r.ctx.satp));
    `DZ_FENCE_HVVMA:
    return r.virt && fence.vmid == atp_vmid(r.ctx.hgatp) &&
        (fence.asid_all || fence.asid == atp_asid(r.ctx.vsatp));
    `DZ_FENCE_HGVMA: return r.virt && (fence.vmid_all || fence.vmid == atp_vmid(r.ctx.hgatp));
    default: return 1'b0;
  endcase
endfunction

// Short name of a fence for logs
function automatic string fence_kind(fence_t fence);
  string name = fence.ftype == `DZ_FENCE_SFENCE ? "sfence" :
      fence.ftype == `DZ_FENCE_HVVMA ? "hfence.vvma" : "hfence.gvma";
  name = {name, fence.addr_all ? " all addresses" : $sformatf(" %0d pages", fence.pages)};
  if (fence.ftype != `DZ_FENCE_HGVMA)
    name = {name, fence.asid_all ? " all asids" : $sformatf(" asid %0d", fence.asid)};
  if (fence.ftype != `DZ_FENCE_SFENCE)
    name = {name, fence.vmid_all ? " all vmids" : $sformatf(" vmid %0d", fence.vmid)};
  return name;
endfunction

// Remap pages and check that a fence makes every core see the new mapping
task automatic fence_case(string what, fence_t fence, pt_mode_e mode, longint unsigned root,
                          int asid, longint unsigned va[$], longint unsigned bits);
  int id;
  int fid;
  int drains_before[MAX_CORES];
  longint unsigned old_pa = 64'h5_0000_0000 + 64'h100_0000 * ($urandom_range(63));
  longint unsigned new_pa = old_pa + 64'h80_0000;
  $display("[%0d] fences: %s", cycle, what);

  // Cache the old mapping in every core's L1 and the L2
  foreach (va[i]) void'(pt_map(mode, root, va[i], old_pa + 64'h1000 * i, 0, bits, cycle));
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (va[i]) begin
      translate(c, SIDE_D, va[i], ACC_LOAD, PRIV_S, 0, id);
      expect_ok(id, old_pa + 64'h1000 * i, `DZ_SIZE_4K, 0, {what, ": old mapping"});
    end
  end

  // Remap, fence, and read again from every core
  foreach (va[i]) void'(pt_map(mode, root, va[i], new_pa + 64'h1000 * i, 0, bits, cycle));
  for (int c = 0; c < NUM_CORES; c++) drains_before[c] = drain_ack_log[c].size();
  do_fence(0, fence, fid);
  for (int c = 0; c < NUM_CORES; c++)
    check(
        drain_ack_log[c].size() == drains_before[c] + 1 &&
                drain_ack_log[c][drain_ack_log[c].size()-1] <= fences[fid].done_cycle,
        $sformatf("%s: core %0d acknowledged one drain before done", what, c));
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (va[i]) begin
      translate(c, SIDE_D, va[i], ACC_LOAD, PRIV_S, 0, id);
      expect_ok(id, new_pa + 64'h1000 * i, `DZ_SIZE_4K, 0, $sformatf(
                "%s: core %0d new mapping after the fence", what, c));
    end
  end
endtask

task automatic test_fences();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned base = 64'h0000_0000_3000_0000;
  longint unsigned va[$];
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));

  // SFENCE.VMA forms
  va = '{base};
  fence_case("SFENCE.VMA address", fence_make(`DZ_FENCE_SFENCE, base, 0, 1, 1, 0, 0, 0), PT_SV48,
             root, 1, va, PTE_LEAF_RWX);
  va = '{base + 64'h10_0000};
  fence_case("SFENCE.VMA address, page count 0", fence_make(
             `DZ_FENCE_SFENCE, base + 64'h10_0123, 0, 0, 1, 0, 0, 0), PT_SV48, root, 1, va,
             PTE_LEAF_RWX);
  va.delete();
  for (int k = 0; k < 12; k++) va.push_back(base + 64'h20_0000 + 64'h1000 * k);
  fence_case("SFENCE.VMA range of 12", fence_make(
             `DZ_FENCE_SFENCE, base + 64'h20_0000, 0, 12, 1, 0, 0, 0), PT_SV48, root, 1, va,
             PTE_LEAF_RWX);
  va.delete();
  for (int k = 0; k < 40; k += 13) va.push_back(base + 64'h30_0000 + 64'h1000 * k);
  fence_case("SFENCE.VMA range of 40", fence_make(
             `DZ_FENCE_SFENCE, base + 64'h30_0000, 0, 40, 1, 0, 0, 0), PT_SV48, root, 1, va,
             PTE_LEAF_RWX);
  va = '{base + 64'h40_0000, base + 64'h4123_4000, base + 64'h7_0000_0000};
  fence_case("SFENCE.VMA ASID", fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 1, 0, 0, 0), PT_SV48, root, 1,
             va, PTE_LEAF_RWX);
  va = '{base + 64'h50_0000, base + 64'h5123_4000};
  fence_case("SFENCE.VMA all", fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), PT_SV48, root, 1,
             va, PTE_LEAF_RWX);
  va = '{base + 64'h60_0000};
  fence_case("SFENCE.VMA address, all ASIDs, global page", fence_make(
             `DZ_FENCE_SFENCE, base + 64'h60_0000, 0, 1, 0, 1, 0, 0), PT_SV48, root, 1, va,
             PTE_LEAF_RWX | PTE_G);
  va = '{base + 64'h70_0000};
  fence_case("SFENCE.VMA address with another ASID's bits in VMID", fence_make(
             `DZ_FENCE_SFENCE, base + 64'h70_0000, 0, 1, 1, 0, 77, 0), PT_SV48, root, 1, va,
             PTE_LEAF_RWX);
  if (HYP_EN != 0) test_hfences();
endtask

// Remap a guest page and check the fence that covers it
task automatic hfence_case(string what, guest_t g, fence_t fence, longint unsigned va,
                           longint unsigned gpa, bit remap_g, int vs_level);
  int id;
  int fid;
  longint unsigned old_pa = 64'h6_0000_0000 + 64'h100_0000 * ($urandom_range(63));
  longint unsigned new_pa = old_pa + 64'h80_0000;
  longint unsigned new_gpa = gpa + 64'h40_0000;
  longint unsigned offset = vs_level == 0 ? 64'h0 : 64'h12_3000;
  $display("[%0d] fences: %s", cycle, what);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, guest_ctx(g));
  void'(guest_map(g, va, gpa, vs_level, PTE_LEAF_URWX, old_pa, 0, PTE_GSTAGE));
  if (offset != 0)
    void'(pt_map(g.gmode, g.groot, gpa + offset, old_pa + offset, 0, PTE_GSTAGE, cycle));
  for (int c = 0; c < NUM_CORES; c++) begin
    translate(c, SIDE_D, va + offset, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, old_pa + offset, `DZ_SIZE_4K, 0, {what, ": old mapping"});
  end

  // Remap the G leaf, or point the VS leaf at a new GPA
  if (remap_g) begin
    void'(pt_map(g.gmode, g.groot, gpa + offset, new_pa + offset, 0, PTE_GSTAGE, cycle));
  end else begin
    void'(pt_map(g.gmode, g.groot, new_gpa + offset, new_pa + offset, 0, PTE_GSTAGE, cycle));
    void'(pt_map_guest(
        g.vsmode, g.vsroot, g.gmode, g.groot, va, new_gpa, vs_level, PTE_LEAF_URWX, cycle
    ));
  end
  do_fence(0, fence, fid);
  for (int c = 0; c < NUM_CORES; c++) begin
    translate(c, SIDE_D, va + offset, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, new_pa + offset, `DZ_SIZE_4K, 0, $sformatf(
              "%s: core %0d new mapping after the fence", what, c));
  end
endtask

task automatic test_hfences();
  guest_t g = guest_new(PT_SV48, PT_SV48X4, 3, 12);
  longint unsigned va = 64'h0000_0000_5000_0000;
  longint unsigned gpa = 64'h0000_0001_8000_0000;
  hfence_case("HFENCE.VVMA address", g, fence_make(`DZ_FENCE_HVVMA, va, 0, 1, 3, 0, 12, 0), va, gpa,
              0, 0);
  hfence_case("HFENCE.VVMA ASID", g, fence_make(`DZ_FENCE_HVVMA, 0, 1, 0, 3, 0, 12, 0),
              va + 64'h1000, gpa + 64'h1000, 0, 0);
  hfence_case("HFENCE.VVMA all ASIDs, vmid_all ignored", g, fence_make(
              `DZ_FENCE_HVVMA, 0, 1, 0, 0, 1, 12, 1), va + 64'h2000, gpa + 64'h2000, 0, 0);
  hfence_case("HFENCE.GVMA address", g, fence_make(
              `DZ_FENCE_HGVMA, gpa + 64'h3000, 0, 1, 0, 0, 12, 0), va + 64'h3000, gpa + 64'h3000, 1,
              0);
  hfence_case("HFENCE.GVMA VMID", g, fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 12, 0),
              va + 64'h4000, gpa + 64'h4000, 1, 0);
  hfence_case("HFENCE.GVMA all", g, fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 0, 1), va + 64'h5000,
              gpa + 64'h5000, 1, 0);

  // Splinter: a 2M VS leaf on 4K G pages, fenced by the superpage base
  hfence_case("HFENCE.VVMA address of a splintered superpage", g, fence_make(
              `DZ_FENCE_HVVMA, va + 64'h20_0000, 0, 1, 3, 0, 12, 0), va + 64'h20_0000,
              gpa + 64'h20_0000, 0, 1);
endtask

// A fence lands at every offset around a walk's last PTE read and fill
task automatic test_fence_race();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned base = 64'h0000_0000_6000_0000;
  int latency_read = 20;
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = latency_read;
    axi_cfg[s].r_latency_max = latency_read;
  end
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  if (NUM_CORES > 1) set_ctx(1, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));

  // Warm the upper levels so each walk ends in one leaf read
  void'(pt_map(PT_SV48, root, base - 64'h1000, 64'h7_0000_0000, 0, PTE_LEAF_RWX, cycle));
  check_map(0, SIDE_D, base - 64'h1000, ACC_LOAD, PRIV_S, 0, 64'h7_0000_0000, `DZ_SIZE_4K, 0,
            "warm-up");
  for (int offset = 0; offset < latency_read + 24; offset++) begin
    longint unsigned va = base + 64'h1000 * offset;
    int id;
    int fid;
    int late;
    void'(pt_map(PT_SV48, root, va, 64'h7_1000_0000 + 64'h1000 * offset, 0, PTE_LEAF_RWX, cycle));
    issue(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
    while (!reqs[id].accepted) tick();
    tick(offset);

    // Remap and fence while the walk runs
    void'(pt_map(PT_SV48, root, va, 64'h7_2000_0000 + 64'h1000 * offset, 0, PTE_LEAF_RWX, cycle));
    fid = fence_push(NUM_CORES > 1 ? 1 : 0, fence_make(`DZ_FENCE_SFENCE, va, 0, 1, 1, 0, 0, 0));
    wait_req(id);
    wait_fence(fid);

    // The in-flight answer may be either mapping; later requests see only the new one
    if (reqs[id].ppn != (64'h7_1000_0000 + 64'h1000 * offset) >> 12)
      expect_ok(id, 64'h7_2000_0000 + 64'h1000 * offset, `DZ_SIZE_4K, 0, $sformatf(
                "offset %0d: in-flight answer is one of the mappings", offset));
    translate(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, late);
    expect_ok(late, 64'h7_2000_0000 + 64'h1000 * offset, `DZ_SIZE_4K, 0, $sformatf(
              "offset %0d: request after done sees the new mapping", offset));
  end
  bfm_defaults();
endtask

// A 2 MiB guest page on 4 KiB G-stage pages, cached in parts, remapped and fenced by its base
task automatic splinter_case(string what, guest_t g, longint unsigned va, longint unsigned gpa_old,
                             longint unsigned gpa_new, bit asid_all);
  longint unsigned pa_old = 64'h0000_0009_0000_0000 + (va & 64'h3fe0_0000);
  longint unsigned pa_new = pa_old + 64'h0000_0000_4000_0000;
  longint unsigned parts[$];
  int per_slice[MAX_SLICES];
  int id;
  int fid;
  $display("[%0d] fence_splinter: %s", cycle, what);

  // Back every 4 KiB part of both guest pages at the G stage
  for (int k = 0; k < 512; k++) begin
    void'(pt_map(g.gmode, g.groot, gpa_old + 64'h1000 * k, pa_old + 64'h1000 * k, 0, PTE_GSTAGE,
                 cycle));
    void'(pt_map(g.gmode, g.groot, gpa_new + 64'h1000 * k, pa_new + 64'h1000 * k, 0, PTE_GSTAGE,
                 cycle));
  end
  void'(pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa_old, 1, PTE_LEAF_URWX, cycle));

  // Pick two parts per slice, away from the base, so they sit in sets of every slice
  for (int s = 0; s < MAX_SLICES; s++) per_slice[s] = 0;
  for (int k = 3; k < 512 && parts.size() < 2 * NUM_SLICES; k += 7) begin
    int s = slice_of(va + 64'h1000 * k);
    if (per_slice[s] < 2) begin
      per_slice[s]++;
      parts.push_back(64'h1000 * k + ((64'h18 * k) & 64'hff8));
    end
  end
  check(parts.size() == 2 * NUM_SLICES, $sformatf(
        "%s: %0d parts picked over %0d slices", what, parts.size(), NUM_SLICES));

  // Cache the parts in every core's DTLB and in the L2
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, guest_ctx(g));
  for (int c = 0; c < NUM_CORES; c++)
    foreach (parts[i]) begin
      translate(c, SIDE_D, va + parts[i], ACC_LOAD, PRIV_U, 1, id);
      expect_ok(id, pa_old + parts[i], `DZ_SIZE_4K, 0, $sformatf(
                "%s: core %0d part %h old mapping", what, c, parts[i]));
    end

  // Remap the VS leaf and fence by the superpage base, not by a touched address
  void'(pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa_new, 1, PTE_LEAF_URWX, cycle));
  do_fence(NUM_CORES - 1, fence_make(`DZ_FENCE_HVVMA, va, 0, 1, asid_all ? 0 : g.asid, asid_all,
                                     g.vmid, 0), fid);

  // The ITLBs never held the parts, so the I side reads the L2; the D side reads its L1
  for (int c = 0; c < NUM_CORES; c++) begin
    foreach (parts[i]) begin
      translate(c, SIDE_I, va + parts[i], ACC_FETCH, PRIV_U, 1, id);
      expect_ok(id, pa_new + parts[i], `DZ_SIZE_4K, 0, $sformatf(
                "%s: core %0d part %h from the L2 after the fence", what, c, parts[i]));
    end
    foreach (parts[i]) begin
      translate(c, SIDE_D, va + parts[i], ACC_LOAD, PRIV_U, 1, id);
      expect_ok(id, pa_new + parts[i], `DZ_SIZE_4K, 0, $sformatf(
                "%s: core %0d part %h from the L1 after the fence", what, c, parts[i]));
    end
  end

  // Untouched parts and the base itself
  for (int k = 0; k < 512; k += 85) begin
    translate(0, SIDE_D, va + 64'h1000 * k, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, pa_new + 64'h1000 * k, `DZ_SIZE_4K, 0, $sformatf(
              "%s: untouched part %0d after the fence", what, k));
  end
endtask

task automatic test_fence_splinter();
  guest_t g;
  if (HYP_EN == 0) begin
    check(1'b0, "fence_splinter needs a build with two-stage translation");
    return;
  end
  g = guest_new(PT_SV48, PT_SV48X4, 4, 9);
  splinter_case("HFENCE.VVMA address of the superpage base, one ASID", g,
                64'h0000_0000_7000_0000, 64'h0000_0001_2000_0000, 64'h0000_0001_2400_0000, 0);
  splinter_case("HFENCE.VVMA address of the superpage base, all ASIDs", g,
                64'h0000_0000_7020_0000, 64'h0000_0001_2800_0000, 64'h0000_0001_2c00_0000, 1);
endtask

// Fence accepted at a chosen cycle offset from the R beat of a walk's last PTE read.
// Variants: 0 SFENCE.VMA address, 1 SFENCE.VMA ASID, 2 HFENCE.VVMA address after a VS leaf
// remap, 3 HFENCE.GVMA address after a G-stage leaf remap.
task automatic leaf_race(string what, int variant, int latency_read, int span_before,
                         int span_after);
  bit guest = variant >= 2;
  int fence_core = NUM_CORES > 1 ? 1 : 0;
  longint unsigned root = 0;
  guest_t g;
  longint unsigned base = 64'h0000_0000_6800_0000 + 64'h0020_0000 * variant;
  longint unsigned gpa_base = 64'h0000_0001_4000_0000 + 64'h0040_0000 * variant;
  longint unsigned pa_base = 64'h0000_000a_0000_0000 + 64'h0100_0000 * variant;

  // Each variant has new tables, so it takes its own ASID and VMID rather than reuse one unfenced
  int asid = 1 + variant;
  int delta = -1;
  int attempts = 0;
  bit covered[int];
  int missing = 0;
  $display("[%0d] fence_leaf_race: %s, read latency %0d", cycle, what, latency_read);
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = latency_read;
    axi_cfg[s].r_latency_max = latency_read;
  end
  if (guest) begin
    g = guest_new(PT_SV48, PT_SV48X4, 6, asid + 10);
    set_ctx(0, guest_ctx(g));
    if (fence_core != 0) set_ctx(fence_core, guest_ctx(g));
  end else begin
    root = pt_new_root(PT_SV48);
    set_ctx(0, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
    if (fence_core != 0) set_ctx(fence_core, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  end

  // Step -1 calibrates the cycles from acceptance to the last read's R beat
  for (int step = -1; step <= span_before + span_after && attempts < 4 * (span_before + span_after);
       step++) begin
    int offset = step - span_before;
    longint unsigned va = base + 64'h2000 * (attempts + 1);
    longint unsigned neighbour = va + 64'h1000;
    longint unsigned gpa = gpa_base + 64'h2000 * (attempts + 1);
    longint unsigned gpa_new = gpa + 64'h0020_0000;
    longint unsigned pa_old = pa_base + 64'h2000 * (attempts + 1);
    longint unsigned pa_new = pa_old + 64'h0080_0000;
    longint unsigned watch;
    longint unsigned watch_new = 0;
    longint unsigned r_cycle = 0;
    int id;
    int fid = -1;
    int late;
    fence_t fence;
    attempts++;

    // Map the page and its neighbour; the neighbour's walk refills the walk caches
    if (guest) begin
      void'(guest_map(g, va, gpa, 0, PTE_LEAF_URWX, pa_old, 0, PTE_GSTAGE));
      void'(guest_map(g, neighbour, gpa + 64'h1000, 0, PTE_LEAF_URWX, pa_old + 64'h1000, 0,
                      PTE_GSTAGE));
      void'(pt_map(g.gmode, g.groot, gpa_new, pa_new, 0, PTE_GSTAGE, cycle));
      watch = pt_find(g.gmode, g.groot, gpa, 0);

      // A VS leaf remapped before the walk reads it sends the walk's last read to the new GPA
      if (variant == 2) watch_new = pt_find(g.gmode, g.groot, gpa_new, 0);
      check_map(0, SIDE_D, neighbour, ACC_LOAD, PRIV_U, 1, pa_old + 64'h1000, `DZ_SIZE_4K, 0,
                {what, ": neighbour"});
    end else begin
      watch = pt_map(PT_SV48, root, va, pa_old, 0, PTE_LEAF_RWX, cycle);
      void'(pt_map(PT_SV48, root, neighbour, pa_old + 64'h1000, 0, PTE_LEAF_RWX, cycle));
      check_map(0, SIDE_D, neighbour, ACC_LOAD, PRIV_S, 0, pa_old + 64'h1000, `DZ_SIZE_4K, 0,
                {what, ": neighbour"});
    end
    for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
    axi_log_on = 1'b1;
    issue(0, SIDE_D, va, ACC_LOAD, guest ? PRIV_U : PRIV_S, guest, id);
    while (!reqs[id].accepted) tick();

    // Remap the PTE, then present the fence so that it is accepted at the target cycle. The
    // target is signed, because a negative offset in an unsigned sum wraps to a far cycle.
    if (step >= 0) begin
      longint target = longint'(reqs[id].accept_cycle) + longint'(delta) + longint'(offset);
      while (longint'(cycle) + 1 < target) tick();
      case (variant)
        0: begin
          void'(pt_map(PT_SV48, root, va, pa_new, 0, PTE_LEAF_RWX, cycle));
          fence = fence_make(`DZ_FENCE_SFENCE, va, 0, 1, asid, 0, 0, 0);
        end
        1: begin
          void'(pt_map(PT_SV48, root, va, pa_new, 0, PTE_LEAF_RWX, cycle));
          fence = fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, asid, 0, 0, 0);
        end
        2: begin
          void'(pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa_new, 0, PTE_LEAF_URWX,
                             cycle));
          fence = fence_make(`DZ_FENCE_HVVMA, va, 0, 1, g.asid, 0, g.vmid, 0);
        end
        default: begin
          void'(pt_map(g.gmode, g.groot, gpa, pa_new, 0, PTE_GSTAGE, cycle));
          fence = fence_make(`DZ_FENCE_HGVMA, gpa, 0, 1, 0, 0, g.vmid, 0);
        end
      endcase
      fid = fence_push(fence_core, fence);
    end
    wait_req(id);
    if (fid >= 0) wait_fence(fid);
    axi_log_on = 1'b0;

    // Find the first read of the watched PTE after acceptance
    for (int s = 0; s < NUM_SLICES && r_cycle == 0; s++) begin
      axi_rec_t log[$] = axi_log[s];
      foreach (log[i])
        if (!log[i].atomic && (log[i].addr == watch || (watch_new != 0 && log[i].addr == watch_new)) &&
            log[i].start_cycle >= reqs[id].accept_cycle &&
            log[i].end_cycle != 0 && r_cycle == 0)
          r_cycle = log[i].end_cycle;
    end
    if (step < 0) begin
      check(r_cycle != 0, {what, ": calibration walk read its last PTE"});
      delta = int'(r_cycle - reqs[id].accept_cycle);
      expect_ok(id, pa_old, `DZ_SIZE_4K, 0, {what, ": calibration walk"});
      $display("[%0d] fence_leaf_race: last PTE read answered %0d cycles after acceptance", cycle,
               delta);
      continue;
    end

    // The in-flight answer is either mapping; a later request sees only the new one
    if (reqs[id].ppn != pa_old >> 12)
      expect_ok(id, pa_new, `DZ_SIZE_4K, 0, $sformatf(
                "%s offset %0d: in-flight answer is one of the mappings", what, offset));
    if (r_cycle != 0 && fences[fid].done) begin
      int actual = int'(fences[fid].accept_cycle) - int'(r_cycle);
      covered[actual] = 1'b1;
      if (actual != offset) begin
        delta += offset - actual;
        step--;
      end
    end
    for (int side = 0; side < 2; side++) begin
      translate(0, side, va, side == SIDE_I ? ACC_FETCH : ACC_LOAD, guest ? PRIV_U : PRIV_S,
                guest, late);
      expect_ok(late, pa_new, `DZ_SIZE_4K, 0, $sformatf(
                "%s offset %0d: %s side after done sees the new mapping", what, offset,
                side == SIDE_I ? "I" : "D"));
    end
    if (fence_core != 0) begin
      translate(fence_core, SIDE_D, va, ACC_LOAD, guest ? PRIV_U : PRIV_S, guest, late);
      expect_ok(late, pa_new, `DZ_SIZE_4K, 0, $sformatf(
                "%s offset %0d: issuing core after done sees the new mapping", what, offset));
    end
  end
  for (int offset = -span_before; offset <= span_after; offset++)
    if (!covered.exists(offset)) missing++;
  check(missing == 0, $sformatf(
        "%s: fence accepted at every offset from %0d to %0d of the last read's R beat, %0d missing",
        what, -span_before, span_after, missing));
  $display("[%0d] fence_leaf_race: %s, %0d offsets in %0d walks", cycle, what, covered.num(),
           attempts);
  bfm_defaults();
endtask

task automatic test_fence_leaf_race();
  leaf_race("SFENCE.VMA address", 0, 20, 24, 24);
  leaf_race("SFENCE.VMA ASID", 1, 20, 24, 24);
  if (HYP_EN != 0) begin
    leaf_race("HFENCE.VVMA address after a VS leaf remap", 2, 20, 24, 24);
    leaf_race("HFENCE.GVMA address after a G-stage leaf remap", 3, 20, 24, 24);
  end
endtask
