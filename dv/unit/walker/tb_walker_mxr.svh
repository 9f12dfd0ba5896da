// MXR walker tests, included in tb_walker

// The expected results come from The RISC-V Instruction Set Manual, Volume II: Privileged
// Architecture, section Two-Stage Address Translation. sstatus.MXR makes execute-only pages
// readable by explicit loads at both stages and vsstatus.MXR at the VS stage only. The G-stage
// translation of a VS-stage PTE read is an implicit load, which no MXR bit widens.

localparam longint unsigned MXR_EXECUTE_ONLY = PTE_V | PTE_X | PTE_U | PTE_A | PTE_D;
localparam longint unsigned MXR_EXECUTE_ONLY_UNACCESSED = PTE_V | PTE_X | PTE_U;
localparam longint unsigned MXR_VS_LEAF = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;
localparam longint unsigned MXR_VA = 64'h0000_0000_4000_0000;
localparam int MXR_ASID = 7;

typedef struct {
  longint unsigned groot;
  longint unsigned vsroot;
  longint unsigned pte_gpa[3];
  longint unsigned data_gpa;
  longint unsigned data_pa;
  int vmid;
  ref_ctx_t ctx;
  ref_ctx_t g_only;
} mxr_space_t;

// Reads of one watched host page
longint unsigned mxr_watch_page = ~64'h0;
int mxr_watch_reads = 0;

always @(posedge clk) begin
  if (!rst && m_rd_valid && m_rd_ready && ((longint'(m_rd_addr) & ~64'hfff) == mxr_watch_page))
    mxr_watch_reads++;
end

// Nested Sv39 over Sv39x4 space with one 4 KiB VS-stage leaf and a readable G-stage data page
function automatic mxr_space_t mxr_new_space(int vmid, longint unsigned data_gpa,
                                             longint unsigned data_pa);
  mxr_space_t s;
  s.vmid = vmid;
  s.data_gpa = data_gpa;
  s.data_pa = data_pa;
  s.groot = pt_new_root(PT_SV39X4);
  s.vsroot = pt_new_guest_root(PT_SV39X4, s.groot, cycle);
  s.pte_gpa[0] =
      pt_map_guest(PT_SV39, s.vsroot, PT_SV39X4, s.groot, MXR_VA, data_gpa, 0, MXR_VS_LEAF, cycle);
  void'(pt_map(PT_SV39X4, s.groot, data_gpa, data_pa, 0, PTE_GSTAGE, cycle));

  // Find the PTE of each VS-stage level
  s.pte_gpa[2] = pt_find_guest(PT_SV39, s.vsroot, PT_SV39X4, s.groot, MXR_VA, 2);
  s.pte_gpa[1] = pt_find_guest(PT_SV39, s.vsroot, PT_SV39X4, s.groot, MXR_VA, 1);
  check(pt_find_guest(PT_SV39, s.vsroot, PT_SV39X4, s.groot, MXR_VA, 0) == s.pte_gpa[0],
        "MXR space: the VS-stage leaf sits in the level-0 table");

  s.ctx = make_ctx(0, pt_atp(PT_SV39, s.vsroot, MXR_ASID), pt_atp(PT_SV39X4, s.groot, vmid));
  s.g_only = make_ctx(0, 0, pt_atp(PT_SV39X4, s.groot, vmid));
  return s;
endfunction

// Rewrite the permission bits of the 4 KiB G-stage leaf of a guest page
function automatic void mxr_set_g_leaf(mxr_space_t s, longint unsigned gpa, longint unsigned bits);
  longint unsigned g_leaf = pt_find(PT_SV39X4, s.groot, gpa, 0);
  longint unsigned pa = pt_gpa_to_pa(PT_SV39X4, s.groot, gpa & ~64'hfff);
  check(g_leaf != 0, $sformatf("MXR space: guest page %h has a 4 KiB G-stage leaf", gpa));
  mem_write(g_leaf, pt_make_pte(pa, bits), cycle);
endfunction

// Host page of a guest-physical address
function automatic longint unsigned mxr_host_page(mxr_space_t s, longint unsigned gpa);
  return pt_gpa_to_pa(PT_SV39X4, s.groot, gpa) & ~64'hfff;
endfunction

// Walk a VS-stage PTE read whose table page the G stage maps execute-only
task automatic mxr_table_fault(string name, mxr_space_t s, int level, int access, bit mxr,
                               bit vmxr);
  walk_t w = make_walk(name, MXR_VA + 64'h123, access, PRIV_S, 1, s.ctx);
  done_t d;
  int watched = mxr_watch_reads;
  int atomics = atomics_seen;
  w.ctx.mxr   = mxr;
  w.ctx.vmxr  = vmxr;
  w.use_model = 0;
  w.exp_fault = FAULT_GUEST;
  w.exp_fill  = 0;
  run(w, take_mshr(), d);
  if (d.marked) return;
  check(d.implicit && d.gpa == s.pte_gpa[level], $sformatf(
        "%s: implicit %0d gpa %h, expected implicit 1 gpa %h",
        name,
        d.implicit,
        d.gpa,
        s.pte_gpa[level]
        ));
  check(mxr_watch_reads == watched, $sformatf(
        "%s: %0d reads of the execute-only table page", name, mxr_watch_reads - watched));
  check(atomics_seen == atomics, $sformatf(
        "%s: %0d atomics, expected none", name, atomics_seen - atomics));
endtask

// Walk an explicit access of the guest page at gpa through the G stage alone
task automatic mxr_g_only(string name, mxr_space_t s, longint unsigned gpa, int access, bit mxr,
                          output int reads);
  walk_t w = make_walk(name, gpa, access, PRIV_S, 1, s.g_only);
  done_t d;
  w.ctx.mxr   = mxr;
  w.use_model = 0;
  w.exp_fault = FAULT_NONE;
  w.exp_fill  = 1;
  w.exp_size  = SIZE_4K;
  run_counted(w, d, reads);
  if (d.marked) return;
  check(d.ppn == (mxr_host_page(s, gpa) >> 12), $sformatf(
        "%s: ppn %h, expected %h", name, d.ppn, mxr_host_page(s, gpa) >> 12));
endtask

// Walk an explicit V=1 load of the data page
task automatic mxr_final_load(string name, mxr_space_t s, bit mxr, bit vmxr, output int reads);
  walk_t w = make_walk(name, MXR_VA + 64'h238, ACC_LOAD, PRIV_S, 1, s.ctx);
  done_t d;
  bit allowed = mxr;
  w.ctx.mxr   = mxr;
  w.ctx.vmxr  = vmxr;
  w.use_model = 0;
  w.exp_fault = allowed ? FAULT_NONE : FAULT_GUEST;
  if (allowed) begin
    w.exp_fill = 1;
    w.exp_size = SIZE_4K;
    w.exp_s1_size = SIZE_4K;
    w.exp_gperm = gperm_of(MXR_EXECUTE_ONLY);
  end
  run_counted(w, d, reads);
  if (d.marked) return;
  if (allowed) begin
    check(d.ppn == (s.data_pa >> 12), $sformatf(
          "%s: ppn %h, expected %h", name, d.ppn, s.data_pa >> 12));
  end else begin
    check(!d.implicit && d.gpa == s.data_gpa, $sformatf(
          "%s: implicit %0d gpa %h, expected implicit 0 gpa %h", name, d.implicit, d.gpa, s.data_gpa
          ));
  end
endtask

// Execute-only table page at each VS-stage level, walked at the G stage
task automatic test_mxr_table_walk();
  $display("tb_walker: MXR and G-stage reads of VS-stage PTEs, walked");
  for (int level = 2; level >= 0; level--) begin
    mxr_space_t s = mxr_new_space(
        440 + level, 64'h0000_0000_3a50_0000 + 64'h1000 * level, 64'h0000_0007_a500_0000
    );
    mxr_set_g_leaf(s, s.pte_gpa[level], MXR_EXECUTE_ONLY);
    mxr_watch_page = mxr_host_page(s, s.pte_gpa[level]);

    // Try every MXR pair
    for (int pair = 0; pair < 4; pair++) begin
      bit mxr = pair[1];
      bit vmxr = pair[0];
      fence_all();
      mxr_table_fault(
          $sformatf(
          "execute-only VS L%0d table, sstatus.MXR %0d, vsstatus.MXR %0d", level, mxr, vmxr), s,
          level, ACC_LOAD, mxr, vmxr);
    end

    // Fetch and store make the same implicit load
    fence_all();
    mxr_table_fault($sformatf("execute-only VS L%0d table, fetch, sstatus.MXR 1", level), s, level,
                    ACC_FETCH, 1, 1);
    fence_all();
    mxr_table_fault($sformatf("execute-only VS L%0d table, store, sstatus.MXR 1", level), s, level,
                    ACC_STORE, 1, 1);
  end

  // Fault before any A update of an unaccessed execute-only table page
  begin
    mxr_space_t s = mxr_new_space(443, 64'h0000_0000_3a58_0000, 64'h0000_0007_a501_0000);
    longint unsigned g_leaf = pt_find(PT_SV39X4, s.groot, s.pte_gpa[2], 0);
    longint unsigned leaf_before;
    mxr_set_g_leaf(s, s.pte_gpa[2], MXR_EXECUTE_ONLY_UNACCESSED);
    leaf_before = mem_read(g_leaf);
    mxr_watch_page = mxr_host_page(s, s.pte_gpa[2]);
    fence_all();
    mxr_table_fault("unaccessed execute-only VS root table, sstatus.MXR 1", s, 2, ACC_LOAD, 1, 0);
    check(mem_read(g_leaf) == leaf_before, "the execute-only G-stage leaf keeps A clear");
  end
  mxr_watch_page = ~64'h0;
endtask

// Execute-only table page whose G-stage translation an explicit access left in the nested TLB
task automatic test_mxr_table_ntlb();
  mxr_space_t s = mxr_new_space(450, 64'h0000_0000_3a60_0000, 64'h0000_0007_a600_0000);
  int reads;
  $display("tb_walker: MXR and G-stage reads of VS-stage PTEs, nested TLB hits");
  mxr_set_g_leaf(s, s.vsroot, MXR_EXECUTE_ONLY);
  mxr_watch_page = mxr_host_page(s, s.vsroot);
  for (int fill_access = 0; fill_access < 2; fill_access++) begin
    int access = (fill_access == 0) ? ACC_LOAD : ACC_FETCH;
    string kind = (fill_access == 0) ? "load with sstatus.MXR 1" : "fetch";

    // Fill the nested TLB by an explicit access of the table page
    fence_all();
    mxr_g_only($sformatf("table page filled by a %s", kind), s, s.vsroot + 64'h10, access, 1,
               reads);
    check(reads > 0, $sformatf("table page filled by a %s: no G-stage read", kind));
    mxr_g_only($sformatf("table page hit by a %s", kind), s, s.vsroot + 64'h18, access, 1, reads);
    check(reads == 0, $sformatf(
          "table page hit by a %s: %0d reads, expected a nested TLB hit", kind, reads));

    // Read the VS-stage root PTE through that entry, each time with an empty stage-1 walk cache
    for (int pair = 3; pair >= 0; pair--) begin
      bit mxr = pair[1];
      bit vmxr = pair[0];
      fence(FENCE_HVVMA, 0, 1, s.vmid, 0);
      mxr_table_fault($sformatf(
                      "VS root table from the nested TLB (%s), sstatus.MXR %0d, vsstatus.MXR %0d",
                      kind,
                      mxr,
                      vmxr
                      ), s, 2, ACC_LOAD, mxr, vmxr);
    end

    // Check the entry is still held
    mxr_g_only($sformatf("table page hit again after a %s", kind), s, s.vsroot + 64'h20, access, 1,
               reads);
    check(reads == 0, $sformatf(
          "table page hit again after a %s: %0d reads, expected a nested TLB hit", kind, reads));
  end
  mxr_watch_page = ~64'h0;
endtask

// Execute-only data page, walked at the G stage or hit in the nested TLB
task automatic test_mxr_final(bit from_ntlb);
  mxr_space_t s = mxr_new_space(
      460 + int'(from_ntlb), 64'h0000_0000_3a70_0000, 64'h0000_0007_a700_0000 + 64'h1000 * from_ntlb
  );
  string how = from_ntlb ? "nested TLB hit" : "G-stage walk";
  int reads;
  $display("tb_walker: sstatus.MXR and explicit loads of an execute-only G-stage page, %s", how);
  mxr_set_g_leaf(s, s.data_gpa, MXR_EXECUTE_ONLY);

  // Fill the nested TLB with the data page by a fetch
  if (from_ntlb) begin
    walk_t w = make_walk(
        "execute-only data page, fetch", MXR_VA + 64'h40, ACC_FETCH, PRIV_S, 1, s.ctx
    );
    done_t d;
    fence_all();
    w.use_model = 0;
    w.exp_fault = FAULT_NONE;
    w.exp_fill  = 1;
    run(w, take_mshr(), d);
    check(d.marked || d.ppn == (s.data_pa >> 12), $sformatf(
          "execute-only data page, fetch: ppn %h, expected %h", d.ppn, s.data_pa >> 12));
  end

  // Alternate loads that translate and loads that fault
  for (int step = 0; step < 5; step++) begin
    bit mxr = (step % 2) == 0;
    bit vmxr = (step == 2) || (step == 3);
    string name = $sformatf(
        "execute-only data page, %s, sstatus.MXR %0d, vsstatus.MXR %0d", how, mxr, vmxr
    );
    if (!from_ntlb) fence_all();
    mxr_final_load(name, s, mxr, vmxr, reads);

    // Expect the VS leaf read alone where the G-stage page comes from the nested TLB
    if (from_ntlb && mxr)
      check(reads == 1, $sformatf("%s: %0d reads, expected the VS-stage leaf alone", name, reads));
  end
endtask

task automatic run_mxr_tests(string test);
  bit all = (test == "all");
  bit named = (test == "mxr_table_walk") || (test == "mxr_table_ntlb") ||
      (test == "mxr_final_walk") || (test == "mxr_final_ntlb");
  if (HYP_EN == 0) begin
    check(!named, $sformatf("%s needs the G stage, which this build leaves out", test));
    return;
  end
  if (all || test == "mxr_table_walk") test_mxr_table_walk();
  if (all || test == "mxr_table_ntlb") test_mxr_table_ntlb();
  if (all || test == "mxr_final_walk") test_mxr_final(0);
  if (all || test == "mxr_final_ntlb") test_mxr_final(1);
endtask
