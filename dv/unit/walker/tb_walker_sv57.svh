// Sv57 and Sv57x4 walker tests, included in tb_walker

// The expected results come from the translation rules of The RISC-V Instruction Set Manual,
// Volume II: Privileged Architecture, sections Sv57 and Two-Stage Address Translation, applied
// to the tables below as the testbench built them.

localparam longint unsigned SV57_MODE = 64'd10;
localparam int SV57_SIZE_256T = 5;
localparam longint unsigned SV57_GUEST_TABLES = 64'h00f1_0000_0000_0000;

typedef struct {
  int fault;
  longint unsigned ppn;
  int size;
  int s1_size;
  longint unsigned gpa;
  bit implicit;
  int reads;
} sv57_rsp_t;

longint unsigned sv57_next_gpa = SV57_GUEST_TABLES;

function automatic longint unsigned sext57(longint unsigned va);
  return va[56] ? (va | 64'hfe00_0000_0000_0000) : (va & 64'h01ff_ffff_ffff_ffff);
endfunction

function automatic longint unsigned sv57_atp(longint unsigned root, longint unsigned id);
  return (SV57_MODE << `DZ_ATP_MODE_LO) | (id << `DZ_ATP_ASID_LO) | (root >> 12);
endfunction

// Table index at a level; the Sv57x4 root index has two more bits
function automatic longint unsigned sv57_index(bit x4, longint unsigned addr, int level);
  longint unsigned mask = (x4 && level == 4) ? 64'h7ff : 64'h1ff;
  return (addr >> (12 + 9 * level)) & mask;
endfunction

function automatic int sv57_level_size(int level);
  case (level)
    1: return SIZE_2M;
    2: return SIZE_1G;
    3: return SIZE_512G;
    4: return SV57_SIZE_256T;
    default: return SIZE_4K;
  endcase
endfunction

function automatic longint unsigned sv57_new_root(bit x4);
  longint unsigned bytes = x4 ? 64'h4000 : 64'h1000;
  return pt_alloc(bytes, bytes);
endfunction

// Host-physical tables: address of the PTE for an address at a level, making tables on the way
function automatic longint unsigned sv57_walk_make(bit x4, longint unsigned root,
                                                   longint unsigned addr, int level);
  longint unsigned table_base = root;
  for (int i = 4; i > level; i--) begin
    longint unsigned pte_addr = table_base + 8 * sv57_index(x4, addr, i);
    longint unsigned pte = mem_read(pte_addr);
    if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) begin
      longint unsigned next = pt_alloc(64'h1000, 64'h1000);
      mem_write(pte_addr, pt_make_pte(next, PTE_V), cycle);
      table_base = next;
    end else begin
      table_base = pt_pte_pa(pte);
    end
  end
  return table_base + 8 * sv57_index(x4, addr, level);
endfunction

// Map an address with a leaf at a level; return the PTE address
function automatic longint unsigned sv57_map(bit x4, longint unsigned root, longint unsigned addr,
                                             longint unsigned pa, int level, longint unsigned bits);
  longint unsigned pte_addr = sv57_walk_make(x4, root, addr, level);
  mem_write(pte_addr, pt_make_pte(pa, bits), cycle);
  return pte_addr;
endfunction

// Host address of a guest-physical word under the Sv57x4 tables (~0 when unmapped)
function automatic longint unsigned sv57_gpa_to_pa(longint unsigned groot, longint unsigned gpa);
  longint unsigned table_base = groot;
  for (int i = 4; i >= 0; i--) begin
    longint unsigned pte = mem_read(table_base + 8 * sv57_index(1, gpa, i));
    if ((pte & PTE_V) == 0) return ~64'h0;
    if ((pte & PTE_RWX) != 0) begin
      longint unsigned span = 64'h1 << (12 + 9 * i);
      return (pt_pte_pa(pte) & ~(span - 1)) | (gpa & (span - 1));
    end
    table_base = pt_pte_pa(pte);
  end
  return ~64'h0;
endfunction

// Take a fresh guest page for a VS-stage table and back it with its own 4 KiB G-stage leaf
function automatic longint unsigned sv57_guest_table(longint unsigned groot);
  longint unsigned gpa = sv57_next_gpa;
  sv57_next_gpa += 64'h1000;
  void'(sv57_map(1, groot, gpa, pt_alloc(64'h1000, 64'h1000), 0, PTE_GSTAGE));
  return gpa;
endfunction

// Map va in VS-stage Sv57 tables held in guest memory; return the GPA of the PTE at each level
function automatic void sv57_map_guest(longint unsigned vsroot, longint unsigned groot,
                                       longint unsigned va, longint unsigned gpa, int level,
                                       longint unsigned bits, output longint unsigned pte_gpa[5]);
  longint unsigned table_base = vsroot;
  for (int i = 0; i < 5; i++) pte_gpa[i] = 0;
  for (int i = 4; i > level; i--) begin
    longint unsigned entry_gpa = table_base + 8 * sv57_index(0, va, i);
    longint unsigned pte = mem_read(sv57_gpa_to_pa(groot, entry_gpa));
    pte_gpa[i] = entry_gpa;
    if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) begin
      longint unsigned next = sv57_guest_table(groot);
      mem_write(sv57_gpa_to_pa(groot, entry_gpa), pt_make_pte(next, PTE_V), cycle);
      table_base = next;
    end else begin
      table_base = pt_pte_pa(pte);
    end
  end
  pte_gpa[level] = table_base + 8 * sv57_index(0, va, level);
  mem_write(sv57_gpa_to_pa(groot, pte_gpa[level]), pt_make_pte(gpa, bits), cycle);
endfunction

// Expected G-stage translation: 1 and the host address, or 0 for a guest page fault
// Every test PTE has A and D set, so no update is expected.
function automatic bit sv57_expect_g(longint unsigned groot, longint unsigned gpa, int access,
                                     bit implicit, bit mxr, output longint unsigned pa,
                                     output int size, inout int reads);
  longint unsigned table_base = groot;
  pa   = 0;
  size = SIZE_4K;
  if ((gpa >> 59) != 0) return 0;
  for (int level = 4; level >= 0; level--) begin
    longint unsigned pte = mem_read(table_base + 8 * sv57_index(1, gpa, level));
    longint unsigned ppn = (pte >> `DZ_PTE_PPN_LO) & ((64'h1 << 44) - 1);
    bit r = pte[`DZ_PTE_R];
    bit w = pte[`DZ_PTE_W];
    bit x = pte[`DZ_PTE_X];
    reads++;
    if (!pte[`DZ_PTE_V] || (w && !r)) return 0;
    if (r || x) begin
      longint unsigned span = 64'h1 << (12 + 9 * level);
      bit allowed;
      if ((ppn & ((64'h1 << (9 * level)) - 1)) != 0) return 0;
      if (!pte[`DZ_PTE_U]) return 0;
      if (implicit) allowed = r || (mxr && x);
      else if (access == ACC_FETCH) allowed = x;
      else if (access == ACC_LOAD) allowed = r || (mxr && x);
      else allowed = w;
      if (!allowed) return 0;
      pa   = ((ppn << 12) & ~(span - 1)) | (gpa & (span - 1));
      size = sv57_level_size(level);
      return 1;
    end
    if (level == 0) return 0;
    table_base = ppn << 12;
  end
  return 0;
endfunction

// Expected result of a walk: Sv57 at stage 1 when s1_root is given, Sv57x4 when virt
function automatic sv57_rsp_t sv57_expect(longint unsigned va, int access, int priv, bit virt,
                                          bit s1_paged, longint unsigned s1_root,
                                          longint unsigned groot);
  sv57_rsp_t rsp;
  longint unsigned gpa = va;
  int s1_size = SIZE_4K;
  longint unsigned pa;
  int g_size;
  rsp.fault = FAULT_NONE;
  rsp.gpa = 0;
  rsp.implicit = 0;
  rsp.reads = 0;
  rsp.ppn = 0;
  rsp.size = SIZE_4K;
  rsp.s1_size = SIZE_4K;
  if (s1_paged) begin
    longint unsigned table_base = s1_root;
    bit leaf_found = 0;
    for (int level = 4; level >= 0 && !leaf_found; level--) begin
      longint unsigned pte_addr = table_base + 8 * sv57_index(0, va, level);
      longint unsigned pte;
      longint unsigned ppn;
      bit r;
      bit w;
      bit x;
      if (virt) begin
        if (!sv57_expect_g(groot, pte_addr, ACC_LOAD, 1, 0, pa, g_size, rsp.reads)) begin
          rsp.fault = FAULT_GUEST;
          rsp.gpa = pte_addr;
          rsp.implicit = 1;
          return rsp;
        end
        pte_addr = pa;
      end
      pte = mem_read(pte_addr);
      rsp.reads++;
      ppn = (pte >> `DZ_PTE_PPN_LO) & ((64'h1 << 44) - 1);
      r   = pte[`DZ_PTE_R];
      w   = pte[`DZ_PTE_W];
      x   = pte[`DZ_PTE_X];
      if (!pte[`DZ_PTE_V] || (w && !r)) begin
        rsp.fault = FAULT_PAGE;
        return rsp;
      end
      if (r || x) begin
        longint unsigned span = 64'h1 << (12 + 9 * level);
        bit allowed;
        if ((ppn & ((64'h1 << (9 * level)) - 1)) != 0) begin
          rsp.fault = FAULT_PAGE;
          return rsp;
        end
        if (priv == PRIV_U) allowed = pte[`DZ_PTE_U];
        else allowed = !pte[`DZ_PTE_U];
        if (access == ACC_FETCH) allowed &= x;
        else if (access == ACC_LOAD) allowed &= r;
        else allowed &= w;
        if (!allowed) begin
          rsp.fault = FAULT_PAGE;
          return rsp;
        end
        gpa = ((ppn << 12) & ~(span - 1)) | (va & (span - 1));
        s1_size = sv57_level_size(level);
        leaf_found = 1;
      end else if (level == 0) begin
        rsp.fault = FAULT_PAGE;
        return rsp;
      end else begin
        table_base = ppn << 12;
      end
    end
  end
  rsp.s1_size = s1_size;
  if (!virt) begin
    rsp.ppn  = gpa >> 12;
    rsp.size = s1_size;
    return rsp;
  end
  if (!sv57_expect_g(groot, gpa, access, 0, 0, pa, g_size, rsp.reads)) begin
    rsp.fault = FAULT_GUEST;
    rsp.gpa   = gpa & ~64'hfff;
    return rsp;
  end
  rsp.ppn  = pa >> 12;
  rsp.size = (s1_paged && s1_size < g_size) ? s1_size : g_size;
  if (!s1_paged) rsp.s1_size = g_size;
  return rsp;
endfunction

// Run one walk and compare it with the expected result
task automatic sv57_run(string name, longint unsigned va, int access, int priv, bit virt,
                        ref_ctx_t c, bit s1_paged, longint unsigned s1_root, longint unsigned groot,
                        bit nofill, output done_t d, output int reads);
  walk_t w = make_walk(name, va, access, priv, virt, c);
  sv57_rsp_t e = sv57_expect(va, access, priv, virt, s1_paged, s1_root, groot);
  w.use_model = 0;
  w.nofill = nofill;
  w.exp_fault = e.fault;
  if (e.fault == FAULT_NONE) begin
    w.exp_size = e.size;
    w.exp_s1_size = e.s1_size;
  end
  run_counted(w, d, reads);
  if (d.marked) return;
  if (e.fault == FAULT_NONE) begin
    check(d.ppn == e.ppn, $sformatf("%s: ppn %h, expected %h", name, d.ppn, e.ppn));
    check(d.fill == !nofill, $sformatf("%s: fill %0d", name, d.fill));
  end
  if (e.fault == FAULT_GUEST) begin
    check(d.implicit == e.implicit, $sformatf(
          "%s: implicit %0d, expected %0d", name, d.implicit, e.implicit));
    check(d.gpa == e.gpa, $sformatf("%s: gpa %h, expected %h", name, d.gpa, e.gpa));
  end
  if (nofill)
    check(reads == e.reads, $sformatf("%s: %0d reads, expected %0d", name, reads, e.reads));
endtask

// Sv57 leaves of every size, misaligned superpages and an access fault at the root
task automatic test_sv57_single();
  longint unsigned root = sv57_new_root(0);
  int asid = 57;
  ref_ctx_t c = make_ctx(sv57_atp(root, asid), 0, 0);
  longint unsigned va[5];
  longint unsigned pa[5];
  done_t d;
  int reads;
  $display("tb_walker: single stage Sv57");
  fence_all();
  va[0] = sext57(64'h00ab_cdef_1234_5000);
  va[1] = sext57(64'h0123_4560_0040_0000);
  va[2] = sext57(64'h0045_0000_4000_0000);
  va[3] = sext57(64'h0067_8000_0000_0000);
  va[4] = sext57(64'h0189_0000_0000_0000);
  pa[0] = 64'h0000_0001_2345_6000;
  pa[1] = 64'h0000_0002_0040_0000;
  pa[2] = 64'h0001_0000_4000_0000;
  pa[3] = 64'h0000_8000_0000_0000;
  pa[4] = 64'h0012_0000_0000_0000;
  for (int level = 0; level < 5; level++)
    void'(sv57_map(0, root, va[level], pa[level], level, LEAF_RWX));
  measure = 1;
  measure_kind = "single-stage Sv57";
  for (int level = 0; level < 5; level++) begin
    for (int access = 0; access < 4; access ++) begin
      longint unsigned offset = 64'h12_3678 & ((64'h1 << (12 + 9 * level)) - 1);
      sv57_run($sformatf("Sv57 L%0d acc%0d", level, access), va[level] + offset, access, PRIV_S, 0,
               c, 1, root, 0, access == 0, d, reads);
      if (level == 4) check(d.size == SV57_SIZE_256T, "Sv57 level-4 leaf is 256 TiB");
    end
  end

  // Walk every level without walk caches: five reads
  fence_all();
  sv57_run("Sv57 five reads", va[0], ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 1, d, reads);
  check(reads == 5, $sformatf("Sv57 4 KiB walk read %0d PTEs", reads));
  measure = 0;

  // Misaligned superpages at every level, including PPN bit 35 alone at level 4
  for (int level = 1; level < 5; level++) begin
    longint unsigned bad_va = sext57(64'h0155_0000_0000_0000 + (64'h1 << (12 + 9 * level)));
    longint unsigned bad_pa = pa[level] + 64'h1000;
    void'(sv57_map(0, root, bad_va, bad_pa, level, LEAF_RWX));
    sv57_run($sformatf("Sv57 misaligned L%0d", level), bad_va + 64'h10, ACC_LOAD, PRIV_S, 0, c, 1,
             root, 0, 0, d, reads);
    check(d.fault == FAULT_PAGE, $sformatf("Sv57 misaligned level %0d is a page fault", level));
  end
  begin
    longint unsigned bad_va = sext57(64'h01f7_0000_0000_0000);
    void'(sv57_map(0, root, bad_va, 64'h0000_8000_0000_0000, 4, LEAF_RWX));
    sv57_run("Sv57 misaligned 256T PPN bit 35", bad_va, ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 0, d,
             reads);
    check(d.fault == FAULT_PAGE, "Sv57 256T leaf with PPN bit 35 set is a page fault");
    void'(sv57_map(
        0, root, bad_va, 64'h0100_0000_0000_0000 - 64'h0001_0000_0000_0000, 4, LEAF_RWX
    ));
    sv57_run("Sv57 aligned 256T top", bad_va + 64'h0000_ffff_ffff_f000, ACC_LOAD, PRIV_S, 0, c, 1,
             root, 0, 0, d, reads);
  end

  // Invalid PTE and non-leaf at level 0
  begin
    longint unsigned hole = sext57(64'h0033_0000_0000_0000);
    void'(sv57_map(0, root, hole, 64'h0, 4, 0));
    sv57_run("Sv57 invalid root PTE", hole, ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 0, d, reads);
    check(d.fault == FAULT_PAGE, "Sv57 invalid root PTE is a page fault");
  end

  // AXI error on the root read
  begin
    longint unsigned root_pte = root + 8 * sv57_index(0, va[0], 4);
    walk_t w = make_walk("Sv57 root read error", va[0], ACC_LOAD, PRIV_S, 0, c);
    fence_all();
    mem_set_error(root_pte, MEM_RESP_SLVERR);
    w.use_model = 0;
    w.exp_fault = FAULT_ACCESS;
    w.exp_fill  = 0;
    run(w, take_mshr(), d);
    mem_set_error(root_pte, MEM_RESP_OKAY);
  end
endtask

// Level-4 entries of the stage-1 non-leaf cache
task automatic test_sv57_s1_cache();
  longint unsigned root = sv57_new_root(0);
  int asid = 157;
  ref_ctx_t c = make_ctx(sv57_atp(root, asid), 0, 0);
  longint unsigned a = sext57(64'h0066_1111_2222_3000);
  longint unsigned b = a ^ (64'h1 << 40);
  longint unsigned far_va = sext57(a ^ (64'h1 << 56));
  done_t d;
  int reads;
  $display("tb_walker: Sv57 stage-1 walk cache");
  fence_all();
  void'(sv57_map(0, root, a, 64'h0000_0003_0000_1000, 0, LEAF_RW));
  void'(sv57_map(0, root, b, 64'h0000_0003_0000_2000, 0, LEAF_RW));
  void'(sv57_map(0, root, far_va, 64'h0000_0003_0000_3000, 0, LEAF_RW));
  sv57_run("Sv57 cold", a, ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 0, d, reads);
  check(reads == 5, $sformatf("cold Sv57 walk read %0d PTEs", reads));
  sv57_run("Sv57 warm", a + 64'h8, ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 0, d, reads);
  check(reads == 1, $sformatf("warm Sv57 walk read %0d PTEs", reads));
  sv57_run("Sv57 level-4 hit", b, ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 0, d, reads);
  check(reads == 4, $sformatf("Sv57 walk through a cached level-4 entry read %0d PTEs", reads));
  sv57_run("Sv57 other top index", far_va, ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 0, d, reads);
  check(reads == 5, $sformatf("Sv57 walk with another VPN[4] read %0d PTEs", reads));

  // One root and ASID read first as Sv39, then as Sv57: the Sv39 entries never serve Sv57
  begin
    longint unsigned shared_root = pt_new_root(PT_SV39);
    longint unsigned low_va = 64'h0000_0000_4020_1000;
    ref_ctx_t c39 = make_ctx(pt_atp(PT_SV39, shared_root, asid + 1), 0, 0);
    ref_ctx_t c57 = make_ctx(sv57_atp(shared_root, asid + 1), 0, 0);
    void'(pt_map(PT_SV39, shared_root, low_va, 64'h0000_0003_0000_5000, 0, LEAF_RW, cycle));
    run_counted(make_walk("Sv39 on a shared root", low_va, ACC_LOAD, PRIV_S, 0, c39), d, reads);
    check(d.fault == FAULT_NONE, "Sv39 walk on the shared root translates");
    sv57_run("Sv57 on a shared root", low_va, ACC_LOAD, PRIV_S, 0, c57, 1, shared_root, 0, 0, d,
             reads);
    check(d.fault == FAULT_PAGE, "Sv57 walk on a root holding only Sv39 entries is a page fault");
  end

  // Point the level-4 PTE at a new table and fence: the walk takes the new table
  begin
    longint unsigned top = root + 8 * sv57_index(0, a, 4);
    longint unsigned old_pte = mem_read(top);
    longint unsigned c_va = a ^ (64'h1 << 41);
    longint unsigned new_table = pt_alloc(64'h1000, 64'h1000);
    mem_write(top, pt_make_pte(new_table, PTE_V), cycle);
    void'(sv57_map(0, root, c_va, 64'h0000_0003_0000_4000, 0, LEAF_RW));
    fence(FENCE_SFENCE, asid, 0, 0, 0);
    sv57_run("Sv57 new level-3 table", c_va, ACC_LOAD, PRIV_S, 0, c, 1, root, 0, 0, d, reads);
    check(reads == 5, $sformatf("Sv57 walk after its ASID's fence read %0d PTEs", reads));
    mem_write(top, old_pte, cycle);
    fence(FENCE_SFENCE, asid, 0, 0, 0);
  end
endtask

// Sv57x4 G-stage-only walks: every leaf size, 59-bit addresses, misaligned leaves, caches
task automatic test_sv57x4_gstage();
  longint unsigned groot = sv57_new_root(1);
  int vmid = 570;
  ref_ctx_t c = make_ctx(0, 0, sv57_atp(groot, vmid));
  longint unsigned gpa[5];
  longint unsigned pa[5];
  done_t d;
  int reads;
  $display("tb_walker: Sv57x4 G-stage only");
  fence_all();
  gpa[0] = 64'h05ab_cdef_0123_4000;
  gpa[1] = 64'h07ff_0000_0060_0000;
  gpa[2] = 64'h0400_0001_8000_0000;
  gpa[3] = 64'h0123_0080_0000_0000;
  gpa[4] = 64'h0777_0000_0000_0000;
  pa[0]  = 64'h0000_0004_5678_9000;
  pa[1]  = 64'h0000_0004_0020_0000;
  pa[2]  = 64'h0000_0005_4000_0000;
  pa[3]  = 64'h0000_0800_0000_0000;
  pa[4]  = 64'h00ab_0000_0000_0000;
  for (int level = 0; level < 5; level++)
    void'(sv57_map(1, groot, gpa[level], pa[level], level, PTE_GSTAGE));
  measure = 1;
  measure_kind = "G-stage Sv57x4";
  for (int level = 0; level < 5; level++) begin
    for (int access = 0; access < 4; access ++) begin
      fence_all();
      sv57_run($sformatf("Sv57x4 G L%0d acc%0d", level, access), gpa[level] + 64'h3a8, access,
               PRIV_U, 1, c, 0, 0, groot, access == 0, d, reads);
    end
  end
  measure = 0;

  // Level-4 G-stage cache entry and the nested TLB's 47-bit guest page
  begin
    longint unsigned a = gpa[0];
    longint unsigned b = a ^ (64'h1 << 40);
    longint unsigned top = a ^ (64'h1 << 58);
    void'(sv57_map(1, groot, b, 64'h0000_0004_5678_a000, 0, PTE_GSTAGE));
    void'(sv57_map(1, groot, top, 64'h0000_0004_5678_b000, 0, PTE_GSTAGE));
    fence_all();
    sv57_run("Sv57x4 cold", a, ACC_LOAD, PRIV_U, 1, c, 0, 0, groot, 0, d, reads);
    check(reads == 5, $sformatf("cold Sv57x4 walk read %0d PTEs", reads));
    sv57_run("Sv57x4 nested TLB", a + 64'h10, ACC_LOAD, PRIV_U, 1, c, 0, 0, groot, 0, d, reads);
    check(reads == 0, $sformatf("Sv57x4 walk of a page in the nested TLB read %0d PTEs", reads));
    sv57_run("Sv57x4 level-4 hit", b, ACC_LOAD, PRIV_U, 1, c, 0, 0, groot, 0, d, reads);
    check(reads == 4, $sformatf("Sv57x4 walk through a cached level-4 entry read %0d PTEs", reads));
    sv57_run("Sv57x4 GPA bit 58", top, ACC_LOAD, PRIV_U, 1, c, 0, 0, groot, 0, d, reads);
    check(reads == 5, $sformatf("Sv57x4 walk differing in GPA bit 58 read %0d PTEs", reads));
  end

  // One G-stage root and VMID read first as Sv39x4, then as Sv57x4: no Sv39x4 entry serves Sv57x4
  begin
    longint unsigned shared_root = sv57_new_root(1);
    longint unsigned low_gpa = 64'h0000_0000_4020_1000;
    ref_ctx_t c39 = make_ctx(0, 0, pt_atp(PT_SV39X4, shared_root, vmid + 1));
    ref_ctx_t c57 = make_ctx(0, 0, sv57_atp(shared_root, vmid + 1));
    void'(pt_map(PT_SV39X4, shared_root, low_gpa, 64'h0000_0004_5678_c000, 0, PTE_GSTAGE, cycle));
    run_counted(make_walk("Sv39x4 on a shared root", low_gpa, ACC_LOAD, PRIV_U, 1, c39), d, reads);
    check(d.fault == FAULT_NONE, "Sv39x4 walk on the shared root translates");
    sv57_run("Sv57x4 on a shared root", low_gpa, ACC_LOAD, PRIV_U, 1, c57, 0, 0, shared_root, 0, d,
             reads);
    check(d.fault == FAULT_GUEST, "Sv57x4 walk on a root holding only Sv39x4 entries faults");
  end

  // Misaligned G-stage leaves at every superpage level
  for (int level = 1; level < 5; level++) begin
    longint unsigned bad = 64'h0600_0000_0000_0000 + (64'h1 << (12 + 9 * level)) * 3;
    void'(sv57_map(1, groot, bad, pa[level] + 64'h1000, level, PTE_GSTAGE));
    sv57_run($sformatf("Sv57x4 misaligned L%0d", level), bad + 64'h20, ACC_STORE, PRIV_U, 1, c, 0,
             0, groot, 0, d, reads);
    check(d.fault == FAULT_GUEST && !d.implicit && d.gpa == bad, $sformatf(
          "Sv57x4 misaligned level %0d: fault %0d gpa %h implicit %0d",
          level,
          d.fault,
          d.gpa,
          d.implicit
          ));
  end

  // Invalid G-stage root PTE, and an AXI error on the G-stage root read
  begin
    longint unsigned hole = 64'h0599_0000_0000_0000;
    longint unsigned root_pte = groot + 8 * sv57_index(1, gpa[1], 4);
    walk_t w;
    sv57_run("Sv57x4 invalid root PTE", hole, ACC_LOAD, PRIV_U, 1, c, 0, 0, groot, 0, d, reads);
    check(d.fault == FAULT_GUEST && d.gpa == hole, "Sv57x4 invalid root PTE is a guest page fault");
    fence_all();
    mem_set_error(root_pte, MEM_RESP_DECERR);
    w = make_walk("Sv57x4 root read error", gpa[1], ACC_LOAD, PRIV_U, 1, c);
    w.use_model = 0;
    w.exp_fault = FAULT_ACCESS;
    w.exp_fill = 0;
    run(w, take_mshr(), d);
    mem_set_error(root_pte, MEM_RESP_OKAY);
  end
endtask

// Build a nested Sv57 over Sv57x4 space with one 4 KiB leaf; return the VS PTE addresses
function automatic void sv57_nested_space(longint unsigned va, longint unsigned data_gpa,
                                          longint unsigned data_pa, output longint unsigned groot,
                                          output longint unsigned vsroot,
                                          output longint unsigned pte_gpa[5]);
  groot  = sv57_new_root(1);
  vsroot = sv57_guest_table(groot);
  sv57_map_guest(vsroot, groot, va, data_gpa, 0, LEAF_URWX, pte_gpa);
  void'(sv57_map(1, groot, data_gpa, data_pa, 0, PTE_GSTAGE));
endfunction

// Full nested walk of 35 reads, its overhead, and the warm walk
task automatic test_sv57_nested();
  longint unsigned va = sext57(64'h0132_4657_68a9_b000);
  longint unsigned groot;
  longint unsigned vsroot;
  longint unsigned pte_gpa[5];
  ref_ctx_t c;
  done_t d;
  int reads;
  int vmid = 571;
  int read_count_before;
  $display("tb_walker: nested Sv57 over Sv57x4");
  sv57_nested_space(va, 64'h0000_0000_5555_6000, 64'h0000_0009_9999_a000, groot, vsroot, pte_gpa);
  c = make_ctx(0, sv57_atp(vsroot, 9), sv57_atp(groot, vmid));
  fence_all();
  measure = 1;
  measure_kind = "nested Sv57x4";
  read_count_before = overhead_count.exists(measure_kind) ? int'(overhead_count[measure_kind]) : 0;
  sv57_run("Sv57x4 nested 35 reads", va + 64'h123, ACC_LOAD, PRIV_U, 1, c, 1, vsroot, groot, 1, d,
           reads);
  check(reads == 35, $sformatf("full Sv57 over Sv57x4 walk read %0d PTEs", reads));
  check(d.fault == FAULT_NONE && d.ppn == (64'h0000_0009_9999_a000 >> 12),
        "full nested walk translates");
  check(overhead_count.exists(measure_kind
        ) && (int'(overhead_count[measure_kind]) - read_count_before == 34), $sformatf(
        "35-read walk measured %0d read-to-read gaps",
        overhead_count.exists(
            measure_kind
        ) ? int'(overhead_count[measure_kind]) - read_count_before : 0
        ));
  check(overhead_count.exists(measure_kind) && overhead_max[measure_kind] <= 4, $sformatf(
        "35-read walk overhead %0d above 4 cycles per read",
        overhead_count.exists(
            measure_kind
        ) ? overhead_max[measure_kind] : 0
        ));
  for (int access = 0; access < 4; access ++) begin
    sv57_run($sformatf("Sv57x4 nested acc%0d", access), va + 64'h8 * access, access, PRIV_U, 1, c,
             1, vsroot, groot, 1, d, reads);
  end
  measure = 0;
  sv57_run("Sv57x4 nested fill", va, ACC_LOAD, PRIV_U, 1, c, 1, vsroot, groot, 0, d, reads);
  sv57_run("Sv57x4 nested warm", va + 64'h40, ACC_LOAD, PRIV_U, 1, c, 1, vsroot, groot, 0, d,
           reads);
  check(reads == 1, $sformatf("warm Sv57 over Sv57x4 walk read %0d PTEs", reads));

  // 256 TiB VS-stage leaves over a 256 TiB and a 4 KiB G-stage leaf
  begin
    longint unsigned big_va = sext57(64'h0054_0000_0000_0000);
    longint unsigned small_va = sext57(64'h0056_0000_0000_0000);
    longint unsigned big_gpa[5];
    longint unsigned small_gpa[5];
    sv57_map_guest(vsroot, groot, big_va, 64'h0042_0000_0000_0000, 4, LEAF_URWX, big_gpa);
    void'(sv57_map(1, groot, 64'h0042_0000_0000_0000, 64'h0013_0000_0000_0000, 4, PTE_GSTAGE));
    sv57_map_guest(vsroot, groot, small_va, 64'h0043_0000_0000_0000, 4, LEAF_URWX, small_gpa);
    void'(sv57_map(1, groot, 64'h0043_0000_1234_5000, 64'h0000_0009_9999_c000, 0, PTE_GSTAGE));
    fence(FENCE_HVVMA, 9, 0, vmid, 0);
    for (int access = 0; access < 4; access ++) begin
      fence(FENCE_HGVMA, 0, 0, vmid, 0);
      sv57_run($sformatf("Sv57x4 256T over 256T acc%0d", access), big_va + 64'h0000_8765_4321_0abc,
               access, PRIV_U, 1, c, 1, vsroot, groot, 0, d, reads);
      check(d.size == SV57_SIZE_256T && d.s1_size == SV57_SIZE_256T, $sformatf(
            "256T over 256T: size %0d, VS size %0d", d.size, d.s1_size));
    end
    sv57_run("Sv57x4 256T over 4K", small_va + 64'h0000_0000_1234_5abc, ACC_LOAD, PRIV_U, 1, c, 1,
             vsroot, groot, 0, d, reads);
    check(d.size == SIZE_4K && d.s1_size == SV57_SIZE_256T, $sformatf(
          "256T over 4K: size %0d, VS size %0d", d.size, d.s1_size));
  end

  // Walk another top index through the same root after an HFENCE.VVMA
  begin
    longint unsigned other = va ^ (64'h1 << 55);
    longint unsigned other_gpa[5];
    sv57_map_guest(vsroot, groot, other, 64'h0000_0000_5555_7000, 0, LEAF_URWX, other_gpa);
    void'(sv57_map(1, groot, 64'h0000_0000_5555_7000, 64'h0000_0009_9999_b000, 0, PTE_GSTAGE));
    fence(FENCE_HVVMA, 9, 0, vmid, 0);
    sv57_run("Sv57x4 nested other top", other, ACC_LOAD, PRIV_U, 1, c, 1, vsroot, groot, 0, d,
             reads);
  end
endtask

// A G-stage fault on each of the five VS-stage PTE reads
task automatic test_sv57_guest_faults();
  longint unsigned va = sext57(64'h01fe_dcba_9876_5000);
  longint unsigned groot;
  longint unsigned vsroot;
  longint unsigned pte_gpa[5];
  ref_ctx_t c;
  done_t d;
  int reads;
  int vmid = 572;
  $display("tb_walker: Sv57x4 guest page faults on VS-stage PTE reads");
  sv57_nested_space(va, 64'h0000_0000_7777_8000, 64'h0000_000a_aaaa_b000, groot, vsroot, pte_gpa);
  c = make_ctx(0, sv57_atp(vsroot, 10), sv57_atp(groot, vmid));
  for (int level = 4; level >= 0; level--) begin
    longint unsigned g_leaf = sv57_walk_make(1, groot, pte_gpa[level], 0);
    longint unsigned saved = mem_read(g_leaf);
    fence_all();
    mem_write(g_leaf, 0, cycle);
    sv57_run($sformatf("Sv57x4 G fault at VS L%0d", level), va + 64'h18, ACC_STORE, PRIV_U, 1, c, 1,
             vsroot, groot, 0, d, reads);
    check(d.fault == FAULT_GUEST && d.implicit && d.gpa == pte_gpa[level], $sformatf(
          "G fault at VS level %0d: fault %0d implicit %0d gpa %h, expected gpa %h",
          level,
          d.fault,
          d.implicit,
          d.gpa,
          pte_gpa[level]
          ));
    mem_write(g_leaf, saved, cycle);
  end

  // Take the leaf table's address from the stage-1 cache after its nested TLB entry is fenced
  begin
    longint unsigned g_leaf = sv57_walk_make(1, groot, pte_gpa[0], 0);
    longint unsigned saved = mem_read(g_leaf);
    fence_all();
    sv57_run("Sv57x4 fill before fault", va, ACC_LOAD, PRIV_U, 1, c, 1, vsroot, groot, 0, d, reads);
    fence_range(FENCE_HGVMA, 0, vmid, pte_gpa[0], 1);
    mem_write(g_leaf, 0, cycle);
    sv57_run("Sv57x4 G fault at cached VS L0", va + 64'h18, ACC_STORE, PRIV_U, 1, c, 1, vsroot,
             groot, 0, d, reads);
    check(d.fault == FAULT_GUEST && d.implicit && d.gpa == pte_gpa[0], $sformatf(
          "G fault at cached VS level 0: fault %0d implicit %0d gpa %h", d.fault, d.implicit, d.gpa
          ));
    check(reads == 1, $sformatf("G fault at cached VS level 0 read %0d PTEs", reads));
    mem_write(g_leaf, saved, cycle);
  end
  fence_all();

  // The data page itself: a guest page fault of the access, not implicit
  begin
    longint unsigned g_leaf = sv57_walk_make(1, groot, 64'h0000_0000_7777_8000, 0);
    longint unsigned saved = mem_read(g_leaf);
    mem_write(g_leaf, saved & ~PTE_W, cycle);
    sv57_run("Sv57x4 G fault on the data page", va + 64'h18, ACC_STORE, PRIV_U, 1, c, 1, vsroot,
             groot, 0, d, reads);
    check(d.fault == FAULT_GUEST && !d.implicit && d.gpa == 64'h0000_0000_7777_8000,
          "G fault on the data page reports its guest page");
    mem_write(g_leaf, saved, cycle);
    fence_all();
  end

  // A VS-stage table pointer above Sv48x4's range reports the whole guest-physical address
  begin
    longint unsigned g48 = pt_new_root(PT_SV48X4);
    longint unsigned vs48 = pt_new_guest_root(PT_SV48X4, g48, cycle);
    longint unsigned va48 = sext48(64'h0000_1234_5678_9000);
    longint unsigned high_table = 64'h0080_0000_0000_0000;
    longint unsigned expect_gpa = high_table + 8 * pt_index(PT_SV48, va48, 2);
    ref_ctx_t n = make_ctx(0, pt_atp(PT_SV48, vs48, 3), pt_atp(PT_SV48X4, g48, 573));
    walk_t w = make_walk("Sv48x4 table above range", va48, ACC_LOAD, PRIV_U, 1, n);
    pt_guest_write(PT_SV48X4, g48, vs48 + 8 * pt_index(PT_SV48, va48, 3), pt_make_pte(
                   high_table, PTE_V), cycle);
    w.use_model = 0;
    w.exp_fault = FAULT_GUEST;
    w.exp_fill  = 0;
    run(w, take_mshr(), d);
    check(d.implicit && d.gpa == expect_gpa, $sformatf(
          "VS table above the Sv48x4 range: gpa %h implicit %0d, expected %h",
          d.gpa,
          d.implicit,
          expect_gpa
          ));
  end
endtask

// Address fences during the read of a 256 TiB leaf, at both stages
task automatic test_sv57_fence_marks();
  longint unsigned root = sv57_new_root(0);
  int asid = 257;
  ref_ctx_t c = make_ctx(sv57_atp(root, asid), 0, 0);
  longint unsigned base = sext57(64'h0134_0000_0000_0000);
  longint unsigned leaf_pte;
  longint unsigned fences[$];
  walk_t w;
  $display("tb_walker: Sv57 fence marks at 256 TiB leaves");
  latency_min = 40;
  latency_max = 40;

  // SFENCE.VMA during the root read that returns a 256 TiB leaf
  leaf_pte = sv57_map(0, root, base, 64'h0021_0000_0000_0000, 4, LEAF_RW);
  w = make_walk("", base + 64'h10, ACC_LOAD, PRIV_S, 0, c);
  w.use_model = 0;
  w.exp_fault = FAULT_NONE;
  w.exp_size = SV57_SIZE_256T;
  fences = '{base + 64'h0000_ba98_7654_3000};
  fenced_walk("SFENCE.VMA of another page of a 256T leaf during its read", w, leaf_pte,
              FENCE_SFENCE, asid, 0, fences, 1);
  fences = '{base + 64'h0001_0000_0000_0000};
  fenced_walk("SFENCE.VMA of the next 256T page during the leaf read", w, leaf_pte, FENCE_SFENCE,
              asid, 0, fences, 0);

  // HFENCE.GVMA during the G-stage root read that returns a 256 TiB leaf
  if (HYP_EN != 0) begin
    longint unsigned groot = sv57_new_root(1);
    int vmid = 258;
    ref_ctx_t g = make_ctx(0, 0, sv57_atp(groot, vmid));
    longint unsigned gbase = 64'h0765_0000_0000_0000;
    longint unsigned g_pte = sv57_map(1, groot, gbase, 64'h0022_0000_0000_0000, 4, PTE_GSTAGE);
    w = make_walk("", gbase + 64'h0000_0000_0000_3010, ACC_LOAD, PRIV_U, 1, g);
    w.use_model = 0;
    w.exp_fault = FAULT_NONE;
    w.exp_size = SV57_SIZE_256T;
    fences = '{gbase + 64'h0000_fedc_ba98_7000};
    fenced_walk("HFENCE.GVMA of another page of a 256T G-stage leaf during its read", w, g_pte,
                FENCE_HGVMA, 0, vmid, fences, 1);
    fences = '{gbase - 64'h0001_0000_0000_0000};
    fenced_walk("HFENCE.GVMA of the previous 256T guest page during the G-stage leaf read", w,
                g_pte, FENCE_HGVMA, 0, vmid, fences, 0);
  end

  // HFENCE.GVMA of a far page of the 256 TiB G-stage leaf that holds every VS-stage table, during
  // the last G-stage read of a nested walk
  if (HYP_EN != 0) begin
    longint unsigned groot = sv57_new_root(1);
    int vmid = 259;
    longint unsigned table_gpa = 64'h00f2_0000_0000_0000;
    longint unsigned table_pa = 64'h0030_0000_0000_0000;
    longint unsigned vsroot = table_gpa + 64'h1000;
    longint unsigned va = sext57(64'h0087_6543_2109_8000);
    longint unsigned data_gpa = 64'h0000_0000_5555_9000;
    longint unsigned table_base = vsroot;
    longint unsigned data_pte;
    ref_ctx_t n = make_ctx(0, sv57_atp(vsroot, 11), sv57_atp(groot, vmid));
    void'(sv57_map(1, groot, table_gpa, table_pa, 4, PTE_GSTAGE));
    for (int level = 4; level > 0; level--) begin
      longint unsigned next = table_gpa + 64'h1000 * longint'(7 - level);
      mem_write(table_pa + (table_base - table_gpa) + 8 * sv57_index(0, va, level), pt_make_pte(
                next, PTE_V), cycle);
      table_base = next;
    end
    mem_write(table_pa + (table_base - table_gpa) + 8 * sv57_index(0, va, 0), pt_make_pte(
              data_gpa, LEAF_URWX), cycle);
    data_pte = sv57_map(1, groot, data_gpa, 64'h0000_000b_bbbb_c000, 0, PTE_GSTAGE);
    w = make_walk("", va + 64'h20, ACC_LOAD, PRIV_U, 1, n);
    w.use_model = 0;
    w.exp_fault = FAULT_NONE;
    w.exp_size = SIZE_4K;
    fences = '{table_gpa + 64'h0000_8000_0000_0000};
    fenced_walk("HFENCE.GVMA of a far page of the 256T G-stage leaf holding the VS tables", w,
                data_pte, FENCE_HGVMA, 0, vmid, fences, 1);
    fences = '{table_gpa + 64'h0001_0000_0000_0000};
    fenced_walk("HFENCE.GVMA of the next 256T guest page during the last G-stage read", w, data_pte,
                FENCE_HGVMA, 0, vmid, fences, 0);
  end
  latency_min = 4;
  latency_max = 4;
endtask

task automatic run_sv57_tests(string test);
  bit all = (test == "all");
  if (all || test == "sv57") begin
    test_sv57_single();
    test_sv57_s1_cache();
    test_sv57_fence_marks();
  end
  if (HYP_EN != 0 && (all || test == "sv57x4")) begin
    test_sv57x4_gstage();
    test_sv57_nested();
    test_sv57_guest_faults();
  end
endtask
