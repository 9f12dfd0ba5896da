// Walker tests of HFENCE.GVMA at a 256 TiB G-stage leaf, included in tb_walker

// Guest region of the VS tables, one 256 TiB G-stage page, and its two host copies
localparam longint unsigned GVMA256_TABLES = 64'h00f4_0000_0000_0000;
localparam longint unsigned GVMA256_OLD_PA = 64'h0034_0000_0000_0000;
localparam longint unsigned GVMA256_NEW_PA = 64'h0035_0000_0000_0000;
localparam longint unsigned GVMA256_SPAN = 64'h0001_0000_0000_0000;

// A page of the same 256 TiB G-stage page that lies in another 512 GiB than every VS table
localparam longint unsigned GVMA256_FAR_PAGE = GVMA256_TABLES + 64'h0000_8000_0000_0000;

// The first page of the next 256 TiB guest page
localparam longint unsigned GVMA256_NEXT_PAGE = GVMA256_TABLES + GVMA256_SPAN;

// Two chains of VS tables below the root, each ending at its own data page
localparam longint unsigned GVMA256_CHAIN_A = GVMA256_TABLES + 64'h2000;
localparam longint unsigned GVMA256_CHAIN_B = GVMA256_TABLES + 64'h6000;
localparam longint unsigned GVMA256_DATA_A = 64'h0000_0000_5556_a000;
localparam longint unsigned GVMA256_DATA_B = 64'h0000_0000_5556_b000;

typedef struct {
  longint unsigned groot;
  longint unsigned vsroot;
  longint unsigned g_pte;
  longint unsigned va;
  int asid;
  int vmid;
  ref_ctx_t ctx;
  longint unsigned ppn_old;
  longint unsigned ppn_new;
} gvma256_space_t;

// Walk starts, first reads and completions, by cycle
int gvma256_starts = 0;
longint unsigned gvma256_start_cycle = 0;
bit gvma256_read_wait = 0;
longint unsigned gvma256_read_cycle = 0;
longint unsigned gvma256_read_addr = 0;
longint unsigned gvma256_done_cycle = 0;

always @(posedge clk) begin
  if (!rst) begin
    if (m_rd_valid && gvma256_read_wait) begin
      gvma256_read_cycle = cycle;
      gvma256_read_addr  = 64'(m_rd_addr);
      gvma256_read_wait  = 0;
    end
    if (s_start_valid && s_start_ready) begin
      gvma256_starts++;
      gvma256_start_cycle = cycle;
      gvma256_read_wait   = 1;
    end
    if (m_done_valid && m_done_ready) gvma256_done_cycle = cycle;
  end
end

// Address of a VS-stage table of a chain at a level
function automatic longint unsigned gvma256_chain_table(longint unsigned chain, int level);
  return chain + 64'h1000 * longint'(3 - level);
endfunction

// Write one host copy of the VS tables: the root points at one chain, both chains are complete
function automatic void gvma256_write_copy(longint unsigned host, longint unsigned vsroot,
                                           longint unsigned va, longint unsigned root_chain);
  longint unsigned chains[2] = '{GVMA256_CHAIN_A, GVMA256_CHAIN_B};
  longint unsigned data  [2] = '{GVMA256_DATA_A, GVMA256_DATA_B};
  mem_write(host + (vsroot - GVMA256_TABLES) + 8 * sv57_index(0, va, 4), pt_make_pte(
            gvma256_chain_table(root_chain, 3), PTE_V), cycle);
  for (int chain = 0; chain < 2; chain++) begin
    for (int level = 3; level >= 0; level--) begin
      longint unsigned table_base = gvma256_chain_table(chains[chain], level);
      longint unsigned entry = table_base - GVMA256_TABLES + 8 * sv57_index(0, va, level);
      if (level > 0)
        mem_write(host + entry, pt_make_pte(gvma256_chain_table(chains[chain], level - 1), PTE_V),
                  cycle);
      else mem_write(host + entry, pt_make_pte(data[chain], LEAF_URWX), cycle);
    end
  end
endfunction

// Build a nested Sv57 over Sv57x4 space whose VS tables lie in one 256 TiB G-stage leaf
// The old copy's root leads to data page A and the new copy's root to data page B, so a walk
// that reads the root through the old translation ends at A whatever it reads below.
task automatic gvma256_build(int asid, int vmid, output gvma256_space_t s);
  sv57_rsp_t old_rsp;
  sv57_rsp_t new_rsp;
  s.asid = asid;
  s.vmid = vmid;
  s.groot = sv57_new_root(1);
  s.vsroot = GVMA256_TABLES + 64'h1000;
  s.va = sext57(64'h0066_5544_3322_1000);
  s.ctx = make_ctx(0, sv57_atp(s.vsroot, asid), sv57_atp(s.groot, vmid));
  gvma256_write_copy(GVMA256_OLD_PA, s.vsroot, s.va, GVMA256_CHAIN_A);
  gvma256_write_copy(GVMA256_NEW_PA, s.vsroot, s.va, GVMA256_CHAIN_B);
  void'(sv57_map(1, s.groot, GVMA256_DATA_A, 64'h0000_000b_bbbb_a000, 0, PTE_GSTAGE));
  void'(sv57_map(1, s.groot, GVMA256_DATA_B, 64'h0000_000b_bbbb_b000, 0, PTE_GSTAGE));

  // Work out both translations from the tables, new mapping first
  s.g_pte = sv57_map(1, s.groot, GVMA256_TABLES, GVMA256_NEW_PA, 4, PTE_GSTAGE);
  new_rsp = sv57_expect(s.va, ACC_LOAD, PRIV_U, 1, 1, s.vsroot, s.groot);
  mem_write(s.g_pte, pt_make_pte(GVMA256_OLD_PA, PTE_GSTAGE), cycle);
  old_rsp   = sv57_expect(s.va, ACC_LOAD, PRIV_U, 1, 1, s.vsroot, s.groot);
  s.ppn_old = old_rsp.ppn;
  s.ppn_new = new_rsp.ppn;
  check(old_rsp.fault == FAULT_NONE && new_rsp.fault == FAULT_NONE && s.ppn_old != s.ppn_new,
        "the two G-stage mappings of the VS tables give two translations");

  // Check that the far page shares the 256 TiB page and no 512 GiB page with the VS tables
  check((GVMA256_FAR_PAGE >> 48) == (GVMA256_TABLES >> 48), "the far page is in the tables' 256T");
  check(
      (GVMA256_FAR_PAGE >> 39) != (GVMA256_TABLES >> 39) &&
            ((GVMA256_CHAIN_B + 64'h4000) >> 39) == (GVMA256_TABLES >> 39),
      "the far page is outside the 512G page of every VS table");
endtask

// Load the walk caches from the old mapping, then drop the stage-1 entries for a root start,
// and remap the VS tables without a fence when asked
task automatic gvma256_prepare(gvma256_space_t s, bit root_start, bit remap);
  walk_t w;
  done_t d;
  mem_write(s.g_pte, pt_make_pte(GVMA256_OLD_PA, PTE_GSTAGE), cycle);
  fence_all();
  w = make_walk("256 TiB G-stage leaf: load the walk caches", s.va + 64'h40, ACC_LOAD, PRIV_U, 1,
                s.ctx);
  w.use_model = 0;
  w.exp_marked = 0;
  w.exp_fault = FAULT_NONE;
  w.exp_fill = 1;
  run(w, take_mshr(), d);
  check(d.ppn == s.ppn_old, $sformatf("loading walk: ppn %h, expected %h", d.ppn, s.ppn_old));
  if (root_start) fence(FENCE_HVVMA, s.asid, 1, s.vmid, 0);
  if (remap) mem_write(s.g_pte, pt_make_pte(GVMA256_NEW_PA, PTE_GSTAGE), cycle);
endtask

// Time the walk from its start to its first read and to its completion
// The first read must be the first VS table's PTE at its old host address, which shows that the
// table's page came from the nested TLB.
task automatic gvma256_calibrate(gvma256_space_t s, bit root_start, output int lead,
                                 output int length);
  walk_t w;
  done_t d;
  int reads;
  longint unsigned first_table = root_start ? s.vsroot : gvma256_chain_table(GVMA256_CHAIN_A, 0);
  int first_level = root_start ? 4 : 0;
  longint unsigned first_pte;
  string start = root_start ? "root" : "walk-cache";
  first_pte = GVMA256_OLD_PA + (first_table - GVMA256_TABLES) +
      8 * sv57_index(0, s.va, first_level);
  gvma256_prepare(s, root_start, 0);
  w = make_walk("256 TiB G-stage leaf: time the walk", s.va + 64'h80, ACC_LOAD, PRIV_U, 1, s.ctx);
  w.use_model = 0;
  w.nofill = 1;
  w.exp_marked = 0;
  w.exp_fault = FAULT_NONE;
  run_counted(w, d, reads);
  check(d.ppn == s.ppn_old, $sformatf("timed walk: ppn %h, expected %h", d.ppn, s.ppn_old));
  check(reads == (root_start ? 5 : 1), $sformatf(
        "timed walk made %0d reads, expected %0d with every guest page in the nested TLB",
        reads,
        root_start ? 5 : 1
        ));
  check(gvma256_read_addr == first_pte, $sformatf(
        "timed walk read %h first, expected the first VS table's PTE at %h",
        gvma256_read_addr,
        first_pte
        ));
  lead   = int'(gvma256_read_cycle - gvma256_start_cycle);
  length = int'(gvma256_done_cycle - gvma256_start_cycle);
  check(lead >= 3, $sformatf("timed walk read %0d cycles after its start", lead));
  $display("tb_walker: %s start: first read %0d cycles and completion %0d cycles after the start",
           start, lead, length);
endtask

// Present an address HFENCE.GVMA of one page that enters in a given cycle
task automatic gvma256_fence_at(longint unsigned target, int vmid, longint unsigned addr);
  longint unsigned page = (addr >> 12) & 64'h7fff_ffff_ffff;
  while (cycle < target) @(negedge clk);
  check(cycle == target, $sformatf("fence enters in cycle %0d, planned %0d", cycle, target));
  s_mark_valid = 1'b1;
  s_mark_type = 2'(FENCE_HGVMA);
  s_mark_asid = '0;
  s_mark_asid_all = 1'b1;
  s_mark_vmid = 14'(vmid);
  s_mark_vmid_all = 1'b0;
  s_mark_address = 1'b1;
  s_mark_first = page[`DZ_VPN_W-1:4];
  s_mark_last = page[`DZ_VPN_W-1:4];
  range_pages(page, page);
  marks_sent++;
  @(negedge clk);
  s_mark_valid   = 1'b0;
  s_mark_address = 1'b0;
endtask

// Run one walk with a fence that enters a given number of cycles after the walk's start
task automatic gvma256_fenced_run(walk_t w, int vmid, longint unsigned addr, int offset,
                                  output done_t d);
  int m = take_mshr();
  int starts = gvma256_starts;
  fork
    start_walk(m, w);
    begin
      while (gvma256_starts == starts) @(negedge clk);
      gvma256_fence_at(gvma256_start_cycle + longint'(offset), vmid, addr);
    end
  join
  wait_walk(m);
  d = results[m];
endtask

// Make a load walk of the space with the outcome a case expects
function automatic walk_t gvma256_walk(gvma256_space_t s, string name, int marked);
  walk_t w = make_walk(name, s.va + 64'h10, ACC_LOAD, PRIV_U, 1, s.ctx);
  w.use_model  = 0;
  w.exp_marked = marked;
  if (marked == 0) begin
    w.exp_fault = FAULT_NONE;
    w.exp_fill  = 1;
  end
  return w;
endfunction

// HFENCE.GVMA of a far page of the 256 TiB G-stage leaf at every cycle of a walk
// The tables are remapped before the walk, so a walk that the fence leaves unmarked must
// translate through the new mapping. From the cycle the walk looks up the VS root table's page in
// the nested TLB, the walk has started that page's translation and must be marked.
task automatic test_gvma256_lookup_cycle();
  gvma256_space_t s;
  int lead;
  int length;
  int marked_walks = 0;
  $display("tb_walker: HFENCE.GVMA at every cycle of a walk through a 256 TiB G-stage leaf");
  latency_min = 4;
  latency_max = 4;
  gvma256_build(41, 264, s);
  gvma256_calibrate(s, 1, lead, length);
  for (int offset = 1; offset <= length; offset++) begin
    walk_t w;
    done_t d;
    string name = $sformatf(
        "HFENCE.GVMA of a far page of the 256T G-stage leaf in walk cycle %0d, lookup in %0d",
        offset,
        lead - 1
    );
    gvma256_prepare(s, 1, 1);
    w = gvma256_walk(s, name, (offset >= lead - 1) ? 1 : -1);
    gvma256_fenced_run(w, s.vmid, GVMA256_FAR_PAGE, offset, d);
    if (d.marked) marked_walks++;
    else
      check(d.fault == FAULT_NONE && d.ppn == s.ppn_new, $sformatf(
            "%s: unmarked walk gave fault %0d ppn %h, expected ppn %h of the new mapping",
            name,
            d.fault,
            d.ppn,
            s.ppn_new
            ));
    if (offset == lead - 1 || offset == length)
      $display("tb_walker: %s: marked %0d", name, d.marked);
  end
  $display("tb_walker: %0d of %0d fenced walks marked", marked_walks, length);

  // Fence the next 256 TiB guest page in the lookup cycle: no mark
  gvma256_prepare(s, 1, 0);
  begin
    done_t d;
    walk_t w = gvma256_walk(
        s, "HFENCE.GVMA of the next 256T guest page in the root table's nested-TLB lookup", 0
    );
    gvma256_fenced_run(w, s.vmid, GVMA256_NEXT_PAGE, lead - 1, d);
    check(d.marked || d.ppn == s.ppn_old, $sformatf(
          "next 256T page: ppn %h, expected %h", d.ppn, s.ppn_old));
  end
endtask

// HFENCE.GVMA between the step that takes the first VS table's address and its nested-TLB lookup
// The walk records the table's guest-physical page when it takes the address, from vsatp or from
// the stage-1 walk cache, at the largest G-stage leaf until the leaf is known. That step comes
// right before the one that looks the page up and presents the first read, and each step's result
// is registered, so the lookup is in the cycle before the first read and the address is held from
// the cycle before that.
task automatic test_gvma256_table_record();
  gvma256_space_t s;
  $display("tb_walker: HFENCE.GVMA of the first VS table's 256 TiB G-stage page before its lookup");
  latency_min = 4;
  latency_max = 4;
  gvma256_build(42, 265, s);
  for (int kind = 0; kind < 2; kind++) begin
    bit root_start = (kind == 0);
    string start = root_start ? "the VS root table" : "the leaf table from the stage-1 walk cache";
    int lead;
    int length;
    done_t d;
    walk_t w;
    gvma256_calibrate(s, root_start, lead, length);

    // Fence a far page of the table's G-stage leaf between the two steps
    gvma256_prepare(s, root_start, 0);
    w = gvma256_walk(
        s,
        $sformatf(
            "HFENCE.GVMA of a far page of the 256T G-stage leaf after the walk took %s", start
        ),
        1
    );
    gvma256_fenced_run(w, s.vmid, GVMA256_FAR_PAGE, lead - 2, d);
    $display("tb_walker: %s: marked %0d", w.name, d.marked);

    // Fence it in the cycle of the nested-TLB lookup
    gvma256_prepare(s, root_start, 0);
    w = gvma256_walk(
        s,
        $sformatf(
            "HFENCE.GVMA of a far page of the 256T G-stage leaf in the lookup of %s", start
        ),
        1
    );
    gvma256_fenced_run(w, s.vmid, GVMA256_FAR_PAGE, lead - 1, d);
    $display("tb_walker: %s: marked %0d", w.name, d.marked);

    // Fence the next 256 TiB guest page between the two steps: no mark
    gvma256_prepare(s, root_start, 0);
    w = gvma256_walk(
        s, $sformatf("HFENCE.GVMA of the next 256T guest page after the walk took %s", start), 0);
    gvma256_fenced_run(w, s.vmid, GVMA256_NEXT_PAGE, lead - 2, d);
    check(d.marked || d.ppn == s.ppn_old, $sformatf(
          "%s: ppn %h, expected %h", w.name, d.ppn, s.ppn_old));

    // Fence the far page just before the walk starts: no mark
    gvma256_prepare(s, root_start, 0);
    fence_range(FENCE_HGVMA, 0, s.vmid, GVMA256_FAR_PAGE, 1);
    w = gvma256_walk(
        s,
        $sformatf(
            "HFENCE.GVMA of a far page of the 256T G-stage leaf before a walk from %s", start
        ),
        0
    );
    run(w, take_mshr(), d);
    check(d.marked || d.ppn == s.ppn_old, $sformatf(
          "%s: ppn %h, expected %h", w.name, d.ppn, s.ppn_old));
  end
endtask

task automatic run_gvma256_tests(string test);
  bit all = (test == "all");
  bit named = (test == "gvma256_lookup_cycle") || (test == "gvma256_table_record");
  if (HYP_EN == 0) begin
    check(!named, $sformatf("%s needs the G stage, which this build leaves out", test));
    return;
  end
  if (all || test == "gvma256_lookup_cycle") test_gvma256_lookup_cycle();
  if (all || test == "gvma256_table_record") test_gvma256_table_record();
endtask
