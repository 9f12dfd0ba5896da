// Walker tests of address fences against A/D compares in flight, included in tb_walker

// Track compares per ID and per PTE word
bit amo_busy[4] = '{0, 0, 0, 0};
longint unsigned amo_word[4];
int amo_fired[longint unsigned];

always @(posedge clk) begin
  if (rst) begin
    for (int id = 0; id < 4; id++) amo_busy[id] = 0;
  end else begin
    if (s_amorsp_valid) amo_busy[s_amorsp_id] = 0;
    if (m_amo_valid && m_amo_ready) begin
      amo_busy[m_amo_id] = 1;
      amo_word[m_amo_id] = 64'(m_amo_addr) & ~64'h7;
      if (!amo_fired.exists(64'(m_amo_addr) & ~64'h7)) amo_fired[64'(m_amo_addr)&~64'h7] = 0;
      amo_fired[64'(m_amo_addr)&~64'h7]++;
    end
  end
end

function automatic int compares_to(longint unsigned word);
  return amo_fired.exists(word) ? amo_fired[word] : 0;
endfunction

// Return the ID of the compare in flight on a PTE word, or -1
function automatic int compare_id(longint unsigned word);
  for (int id = 0; id < 4; id++) if (amo_busy[id] && amo_word[id] == word) return id;
  return -1;
endfunction

// Return 1 when the pages of a fence meet the page [base, base + span) at its own size
function automatic bit page_meets(longint unsigned base, longint unsigned span,
                                  longint unsigned addr, int pages);
  longint unsigned page_first = (base & 64'h3_ffff_ffff_ffff) >> 12;
  longint unsigned page_last = ((base & 64'h3_ffff_ffff_ffff) + span - 1) >> 12;
  longint unsigned fence_first = (addr & 64'h3_ffff_ffff_ffff) >> 12;
  longint unsigned fence_last = fence_first + longint'((pages > 1) ? pages - 1 : 0);
  return fence_first <= page_last && fence_last >= page_first;
endfunction

// Wait for a compare on a PTE word to be accepted and return its ID
task automatic wait_compare(longint unsigned word, output int id);
  id = compare_id(word);
  while (id < 0) begin
    @(negedge clk);
    id = compare_id(word);
  end
endtask

// Fence while a compare is in flight; a covered fence's settle follows the compare's response
task automatic fence_during_compare(string name, int id, int ftype, int asid, int vmid,
                                    longint unsigned addr, int pages, bit covered);
  int settles = settles_seen;
  longint unsigned entered;
  fence_range_at(ftype, asid, vmid, addr, pages, entered);
  if (covered) begin
    while (amo_busy[id]) begin
      check(settles_seen == settles, $sformatf(
            "%s: settle before the covered compare returned", name));
      @(negedge clk);
    end
    repeat (3) @(negedge clk);
    check(settles_seen == settles + 1, $sformatf(
          "%s: %0d settles within 3 cycles of the compare's response, expected 1",
          name,
          settles_seen - settles
          ));
  end else begin
    repeat (3) @(negedge clk);
    check(amo_busy[id], $sformatf("%s: the compare is still in flight", name));
    check(settles_seen == settles + 1, $sformatf(
          "%s: %0d settles within 3 cycles of an uncovered fence, expected 1",
          name,
          settles_seen - settles
          ));
  end
  $display("tb_walker: %s: fence entered at cycle %0d, covered %0d, settled", name, entered,
           covered);
endtask

// Run one V=0 walk with an A update and fence it while the compare is in flight
task automatic ad_fence_case(string name, walk_t w, longint unsigned leaf_pte, int asid,
                             longint unsigned addr, int pages);
  int m = take_mshr();
  int id;
  int earlier = compares_to(leaf_pte);
  ref_trace trace = new();
  ref_rsp_t rsp;
  bit covered;
  rsp = ref_translate(w.req, w.ctx, build, REF_NOW, trace);
  check(trace.s1_known, $sformatf("%s: model gives the leaf", name));
  covered = page_meets(trace.s1_base, trace.s1_span, addr, pages);
  w.name = name;
  w.exp_marked = covered || fence_meets(trace.s1_base, trace.s1_span, addr, pages);
  start_walk(m, w);
  wait_compare(leaf_pte, id);
  fence_during_compare(name, id, FENCE_SFENCE, asid, 0, addr, pages, covered);
  wait_walk(m);
  check(compares_to(leaf_pte) == earlier + 1, $sformatf(
        "%s: %0d compares on the leaf, expected 1", name, compares_to(leaf_pte) - earlier));
endtask

// Stage-1 walks: uncovered page of the block, the page itself, a superpage holding the page
task automatic test_fence_ad_stage1(string which);
  longint unsigned root = pt_new_root(PT_SV39);
  int asid = 117;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, asid), 0, 0);
  longint unsigned v = 64'h0000_0000_3c40_5000;
  longint unsigned big = 64'h0000_0000_5e00_0000;
  longint unsigned leaf_pte;
  walk_t w;
  $display("tb_walker: address fence against a compare in flight, %s", which);
  latency_min = 40;
  latency_max = 40;
  fence_all();
  if (which == "uncovered" || which == "covered_4k") begin
    leaf_pte = pt_map(PT_SV39, root, v, 64'h0000_000e_0000_0000, 0, PTE_V | PTE_R | PTE_W, cycle);
    void'(pt_map(PT_SV39, root, v + 64'h1000, 64'h0000_000e_0000_1000, 0, LEAF_RW, cycle));
    w = make_walk("", v + 64'h20, ACC_LOAD, PRIV_S, 0, c);
    if (which == "uncovered")
      ad_fence_case("SFENCE.VMA of the next page of the block, A compare in flight", w, leaf_pte,
                    asid, v + 64'h1000, 1);
    else
      ad_fence_case("SFENCE.VMA of the walk's 4 KiB page, A compare in flight", w, leaf_pte, asid,
                    v, 1);
  end else begin
    // A 2 MiB leaf, fenced at a page of another 16-page block than the walk's page
    leaf_pte = pt_map(PT_SV39, root, big, 64'h0000_000e_4000_0000, 1, PTE_V | PTE_R | PTE_W, cycle);
    w = make_walk("", big + 64'h3_1040, ACC_LOAD, PRIV_S, 0, c);
    ad_fence_case("SFENCE.VMA of another page of a 2 MiB leaf, A compare in flight", w, leaf_pte,
                  asid, big + 64'h1a_7000, 1);
  end
  latency_min = 4;
  latency_max = 4;
endtask

// A guest whose VS leaf has D clear, with its VS tables behind one G-stage leaf
task automatic guest_ad_setup(bit table_2m, int vmid, output ref_ctx_t g,
                              output longint unsigned gv, output longint unsigned leaf_gpa,
                              output longint unsigned leaf_pa,
                              output longint unsigned table_gpas[$]);
  longint unsigned groot = pt_new_root(PT_SV39X4);
  longint unsigned vsroot;
  longint unsigned data_gpa = 64'h0000_0000_7e80_3000;
  int asid = 29;
  gv = 64'h0000_0000_4a60_7000;
  if (table_2m) begin
    longint unsigned region = pt_alloc_guest(0, 64'h20_0000);
    void'(pt_map(
        PT_SV39X4, groot, region, pt_alloc(64'h20_0000, 64'h20_0000), 1, PTE_GSTAGE, cycle
    ));
  end else begin
    void'(pt_alloc_guest(0, 64'h1_0000));
  end
  vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
  g = make_ctx(0, pt_atp(PT_SV39, vsroot, asid), pt_atp(PT_SV39X4, groot, vmid));
  leaf_gpa = pt_map_guest(
      PT_SV39,
      vsroot,
      PT_SV39X4,
      groot,
      gv,
      data_gpa,
      0,
      PTE_V | PTE_R | PTE_W | PTE_U | PTE_A,
      cycle
  );
  void'(pt_map(PT_SV39X4, groot, data_gpa, 64'h0000_0003_1a00_3000, 0, PTE_GSTAGE, cycle));
  leaf_pa = pt_gpa_to_pa(PT_SV39X4, groot, leaf_gpa);
  vs_pte_gpas(PT_SV39, vsroot, PT_SV39X4, groot, gv, table_gpas);
  table_gpas.push_back(data_gpa);
  for (int index = 0; index < table_gpas.size(); index++) begin
    longint unsigned base;
    longint unsigned span;
    longint unsigned pte;
    g_leaf_page(PT_SV39X4, groot, table_gpas[index], base, span, pte);
    check(span == ((table_2m && index + 1 < table_gpas.size()) ? 64'h20_0000 : 64'h1000), $sformatf(
          "guest page %0d has the G-stage leaf size the case needs", index));
  end
endtask

// Return 1 when an HFENCE.GVMA of one page meets a G-stage leaf of any page the walk translates
function automatic bit gvma_covers(longint unsigned table_gpas[$], bit table_2m,
                                   longint unsigned target);
  foreach (table_gpas[index]) begin
    longint unsigned span = (table_2m && index + 1 < table_gpas.size()) ? 64'h20_0000 : 64'h1000;
    if (page_meets(table_gpas[index] & ~(span - 1), span, target, 1)) return 1;
  end
  return 0;
endfunction

// HFENCE.GVMA of a guest page taken from the nested TLB, with a VS-stage D compare in flight
task automatic test_gvma_ad(bit table_2m);
  int vmid = table_2m ? 612 : 611;
  ref_ctx_t g;
  longint unsigned gv;
  longint unsigned leaf_gpa;
  longint unsigned leaf_pa;
  longint unsigned gpas[$];
  longint unsigned targets[$];
  bit covers[$];
  $display("tb_walker: HFENCE.GVMA against a VS-stage D compare in flight, %s G-stage leaf",
           table_2m ? "2 MiB" : "4 KiB");
  latency_min = 40;
  latency_max = 40;
  guest_ad_setup(table_2m, vmid, g, gv, leaf_gpa, leaf_pa, gpas);
  if (table_2m) begin
    // Another 4 KiB page of the 2 MiB leaf, in another 16-page block than every VS table
    longint unsigned target = (leaf_gpa & ~64'h1f_ffff) | 64'h1b_5000;
    foreach (gpas[index])
    check((gpas[index] >> 16) != (target >> 16),
          "the fenced page shares no 16-page block with the walk's pages");
    targets.push_back(target);
    targets.push_back(target);
  end else begin
    // The VS leaf table's own page, then a page of its block that the walk never translates
    targets.push_back(leaf_gpa & ~64'hfff);
    for (int offset = 1; offset < 16; offset++) begin
      longint unsigned target = (leaf_gpa & ~64'hffff) | (longint'(offset ^ int'(leaf_gpa[15:12]))
                                                          << 12);
      if (!gvma_covers(gpas, 0, target) && targets.size() == 1) targets.push_back(target);
    end
  end
  foreach (targets[index]) covers.push_back(gvma_covers(gpas, table_2m, targets[index]));
  check(covers[0], "the bench rule covers the first fenced page");
  if (!table_2m) check(targets.size() == 2 && !covers[1], "an uncovered page of the block exists");

  foreach (targets[index]) begin
    done_t loaded;
    walk_t w;
    int m;
    int id;
    int earlier;
    bit cold = table_2m && index == 1;
    string name = table_2m ? (cold ?
        "HFENCE.GVMA of another 4 KiB page of the 2 MiB G-stage leaf read from memory, D compare in flight" :
        "HFENCE.GVMA of another 4 KiB page of the 2 MiB G-stage leaf, D compare in flight") :
        (covers[index] ? "HFENCE.GVMA of the nested-TLB page of the VS leaf, D compare in flight" :
         "HFENCE.GVMA of an untranslated page of that block, D compare in flight");

    // Load the nested TLB and the stage-1 walk cache with a load walk, or empty both
    if (cold) begin
      fence_all();
    end else begin
      w = make_walk($sformatf("%s: load first", name), gv + 64'h88, ACC_LOAD, PRIV_U, 1, g);
      w.exp_fault = FAULT_NONE;
      w.exp_marked = 0;
      run(w, take_mshr(), loaded);
    end

    // Store walk that updates D through the nested TLB's translation
    w = make_walk(name, gv + 64'h88, ACC_STORE, PRIV_U, 1, g);
    w.exp_marked = 1;
    m = take_mshr();
    earlier = compares_to(leaf_pa);
    start_walk(m, w);
    wait_compare(leaf_pa, id);
    check(compares_to(leaf_pa) == earlier + 1, $sformatf("%s: the walk's first compare", name));
    fence_during_compare(name, id, FENCE_HGVMA, 0, vmid, targets[index], 1, covers[index]);
    wait_walk(m);
    check(compares_to(leaf_pa) == earlier + 1, $sformatf(
          "%s: %0d compares on the VS leaf, expected 1", name, compares_to(leaf_pa) - earlier));

    // Clear D again for the next round
    mem_write(leaf_pa, pt_make_pte(64'h0000_0000_7e80_3000, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A),
              cycle);
  end
  latency_min = 4;
  latency_max = 4;
endtask

// A fence that marks a walk after its leaf read and before its compare stops the compare
task automatic test_fence_ad_mark_before_compare();
  longint unsigned root = pt_new_root(PT_SV39);
  int asid = 121;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, asid), 0, 0);
  longint unsigned va = 64'h0000_0000_3d00_2000;
  longint unsigned vb = 64'h0000_0000_3d80_9000;
  longint unsigned pte_a;
  longint unsigned pte_b;
  longint unsigned entered;
  walk_t w;
  int ma;
  int mb;
  int settles;
  $display("tb_walker: fence between a walk's leaf read and its compare");
  fence_all();
  latency_min = 40;
  latency_max = 40;

  // Fence the page while its leaf read is in flight: the A update never issues
  pte_b = pt_map(PT_SV39, root, vb, 64'h0000_000f_0000_9000, 0, PTE_V | PTE_R | PTE_W, cycle);
  w = make_walk("", vb + 64'h40, ACC_LOAD, PRIV_S, 0, c);
  begin
    longint unsigned fences[$] = '{vb};
    int earlier = compares_to(pte_b);
    fenced_walk("SFENCE.VMA of the page during the leaf read of a walk that needs A", w, pte_b,
                FENCE_SFENCE, asid, 0, fences, 1);
    check(compares_to(pte_b) == earlier, "no compare after a mark during the leaf read");
  end

  // Hold the compare channel with one walk while another waits to issue its compare
  fence_all();
  pte_a = pt_map(PT_SV39, root, va, 64'h0000_000f_0000_2000, 0, PTE_V | PTE_R | PTE_W, cycle);
  mem_write(pte_b, pt_make_pte(64'h0000_000f_0000_9000, PTE_V | PTE_R | PTE_W), cycle);
  atomic_ready_pct = 0;
  ma = take_mshr();
  w = make_walk("walk holding the compare channel", va + 64'h40, ACC_LOAD, PRIV_S, 0, c);
  w.exp_marked = 0;
  w.exp_fault = FAULT_NONE;
  start_walk(ma, w);
  while (!(m_amo_valid && 64'(m_amo_addr) == pte_a)) @(negedge clk);
  mb = take_mshr();
  w = make_walk("walk marked while waiting to issue its compare", vb + 64'h40, ACC_LOAD, PRIV_S, 0,
                c);
  w.exp_marked = 1;
  watch_addr = pte_b;
  watch_seen = 0;
  start_walk(mb, w);
  while (!watch_seen || watch_busy) @(negedge clk);
  repeat (12) @(negedge clk);
  check(m_amo_valid && 64'(m_amo_addr) == pte_a, "the first walk still presents its compare");
  settles = settles_seen;
  fence_range_at(FENCE_SFENCE, asid, 0, vb, 1, entered);
  repeat (3) @(negedge clk);
  check(settles_seen == settles + 1, "settle without a compare of the marked walk in flight");
  atomic_ready_pct = 100;
  wait_all();
  watch_addr = ~64'h0;
  check(compares_to(pte_b) == 0, $sformatf(
        "%0d compares from the walk marked before its compare, expected 0", compares_to(pte_b)));
  check(compares_to(pte_a) == 1, "the unmarked walk's compare went once");
  latency_min = 4;
  latency_max = 4;
endtask

// A fence during the recheck after a lost compare stops the retry
task automatic test_fence_ad_mark_in_retry();
  longint unsigned root = pt_new_root(PT_SV39);
  int asid = 123;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, asid), 0, 0);
  longint unsigned v = 64'h0000_0000_3e20_4000;
  longint unsigned pte;
  walk_t w;
  int m;
  int id;
  int settles;
  longint unsigned entered;
  $display("tb_walker: fence during the recheck after a lost compare");
  fence_all();
  latency_min = 40;
  latency_max = 40;
  pte = pt_map(PT_SV39, root, v, 64'h0000_000f_4000_4000, 0, PTE_V | PTE_R | PTE_W, cycle);
  race_armed = 1;
  race_addr = pte;
  race_data = pt_make_pte(64'h0000_000f_4000_8000, PTE_V | PTE_R | PTE_W);
  m = take_mshr();
  w = make_walk("walk fenced in its recheck after a lost compare", v + 64'h40, ACC_LOAD, PRIV_S, 0,
                c);
  w.exp_marked = 1;
  start_walk(m, w);
  wait_compare(pte, id);
  while (!(s_amorsp_valid && s_amorsp_id == 2'(id))) @(negedge clk);
  check(s_amorsp_data != pt_make_pte(64'h0000_000f_4000_4000, PTE_V | PTE_R | PTE_W),
        "the compare lost to the second agent");
  settles = settles_seen;
  fence_range_at(FENCE_SFENCE, asid, 0, v, 1, entered);
  repeat (3) @(negedge clk);
  check(settles_seen == settles + 1, "settle with no compare in flight");
  wait_walk(m);
  race_armed = 0;
  check(compares_to(pte) == 1, $sformatf("%0d compares, expected 1 and no retry", compares_to(pte)
        ));
  check(mem_read(pte) == race_data, "the PTE keeps the second agent's value");
  latency_min = 4;
  latency_max = 4;
endtask

task automatic run_fence_ad_tests(string test);
  bit all = (test == "all");
  if (SVADU_EN == 0) return;
  if (all || test == "fence_ad_uncovered") test_fence_ad_stage1("uncovered");
  if (all || test == "fence_ad_covered_4k") test_fence_ad_stage1("covered_4k");
  if (all || test == "fence_ad_covered_super") test_fence_ad_stage1("covered_super");
  if (HYP_EN != 0 && (all || test == "gvma_ntlb_ad")) test_gvma_ad(0);
  if (HYP_EN != 0 && (all || test == "gvma_2m_other_page")) test_gvma_ad(1);
  if (all || test == "fence_ad_mark_before_compare") test_fence_ad_mark_before_compare();
  if (all || test == "fence_ad_mark_in_retry") test_fence_ad_mark_in_retry();
endtask
