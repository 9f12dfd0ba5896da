// MXR and implicit G-stage reads, included in tb_top

// Guest of the test: tables, pages and the contexts that use them
typedef struct {
  longint unsigned groot;
  longint unsigned vsroot;
  longint unsigned other_root;
  longint unsigned table_gpa[$];
  longint unsigned root_g_leaf;
  ctx_t ctx;
  ctx_t other_ctx;
} mxr_guest_t;

localparam longint unsigned MXR_VS_ROOT_GPA = 64'h0000_0000_0E1E_4000;
localparam longint unsigned MXR_VA = 64'h0000_0000_4000_0000;
localparam longint unsigned MXR_DATA_GPA = 64'h0000_0001_5000_0000;
localparam longint unsigned MXR_DATA_PA = 64'h0000_0006_7000_0000;
localparam longint unsigned MXR_CONTROL_GPA = 64'h0000_0001_6000_0000;
localparam longint unsigned MXR_CONTROL_PA = 64'h0000_0006_7100_0000;
localparam longint unsigned MXR_OTHER_BASE = 64'h0000_0000_2000_0000;
localparam longint unsigned MXR_CONTROL_VA = 64'h0000_0000_7000_0000;
localparam longint unsigned MXR_G_EXEC_ONLY = PTE_V | PTE_X | PTE_U | PTE_A | PTE_D;
localparam int MXR_VMID = 3;
localparam int MXR_ASID = 7;
localparam int MXR_OTHER_ASID = 8;

// Check a guest page fault against the specification and the model, and report it
function automatic void mxr_expect_guest_fault(int id, longint unsigned gpa, bit implicit,
                                               string what);
  int failed_before = checks_failed;
  expect_fault(id, `DZ_FAULT_GUEST, gpa, implicit, {what, ", by the specification"});
  expect_model(id, {what, ", by the reference model"});
  $display("[%0d] mxr_implicit: %s: expected guest page fault gpa %h implicit %0d, seen %s: %s",
           cycle, what, gpa, implicit, rsp_string(id),
           checks_failed == failed_before ? "passed" : "FAILED");
endfunction

// Check a 4 KiB translation against the specification and the model, and report it
function automatic void mxr_expect_ok(int id, longint unsigned pa, string what);
  int failed_before = checks_failed;
  expect_ok(id, pa, `DZ_SIZE_4K, 0, {what, ", by the specification"});
  expect_model(id, {what, ", by the reference model"});
  $display("[%0d] mxr_implicit: %s: expected ppn %h, seen %s: %s", cycle, what, pa >> 12,
           rsp_string(id), checks_failed == failed_before ? "passed" : "FAILED");
endfunction

// Reads of the root table page's G-stage leaf while a request was outstanding
function automatic int mxr_root_leaf_reads(mxr_guest_t g, int id);
  return precise_reads_of(g.root_g_leaf, reqs[id].accept_cycle, reqs[id].rsp_cycle);
endfunction

// Report whether a walk read the root table page's G-stage leaf or took it from a cache
function automatic void mxr_report_reads(mxr_guest_t g, int id, string what);
  $display(
      "[%0d] mxr_implicit: %s: %0d reads of the root table page's G-stage leaf, %0d reads in all",
      cycle, what, mxr_root_leaf_reads(g, id), precise_reads(reqs[id].accept_cycle,
                                                             reqs[id].rsp_cycle));
endfunction

// Build the guest: VS-stage tables on execute-only G-stage pages, and a second address space
function automatic mxr_guest_t mxr_guest_new();
  mxr_guest_t g;

  // Map the data page at both stages
  g.groot  = pt_new_root(PT_SV39X4);
  g.vsroot = MXR_VS_ROOT_GPA;
  pt_back_guest_page(PT_SV39X4, g.groot, g.vsroot, cycle);
  void'(pt_map(
      PT_SV39X4,
      g.groot,
      MXR_DATA_GPA,
      MXR_DATA_PA,
      0,
      PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D,
      cycle
  ));
  void'(pt_map_guest(
      PT_SV39,
      g.vsroot,
      PT_SV39X4,
      g.groot,
      MXR_VA,
      MXR_DATA_GPA,
      0,
      PTE_V | PTE_R | PTE_W | PTE_A | PTE_D,
      cycle
  ));

  // Collect the table pages of the walk of MXR_VA
  for (int level = 2; level >= 0; level--) begin
    longint unsigned entry = pt_find_guest(PT_SV39, g.vsroot, PT_SV39X4, g.groot, MXR_VA, level);
    g.table_gpa.push_back(entry & ~64'hfff);
  end

  // Make every table page execute-only at the G stage
  foreach (g.table_gpa[i]) begin
    longint unsigned table_pa = pt_gpa_to_pa(PT_SV39X4, g.groot, g.table_gpa[i]);
    void'(pt_map(PT_SV39X4, g.groot, g.table_gpa[i], table_pa, 0, MXR_G_EXEC_ONLY, cycle));
  end
  g.root_g_leaf = pt_find(PT_SV39X4, g.groot, g.vsroot, 0);

  // Give a second address space of the VMID readable tables
  g.other_root = pt_new_guest_root(PT_SV39X4, g.groot, cycle);

  g.ctx = ctx_make(0, pt_atp(PT_SV39, g.vsroot, MXR_ASID), pt_atp(PT_SV39X4, g.groot, MXR_VMID));
  g.other_ctx = ctx_make(0, pt_atp(PT_SV39, g.other_root, MXR_OTHER_ASID),
                         pt_atp(PT_SV39X4, g.groot, MXR_VMID));
  return g;
endfunction

// Map a page of the second address space to a guest-physical page
function automatic void mxr_other_map(mxr_guest_t g, longint unsigned va, longint unsigned gpa,
                                      longint unsigned bits);
  void'(pt_map_guest(PT_SV39, g.other_root, PT_SV39X4, g.groot, va, gpa, 0, bits, cycle));
endfunction

// Switch core 0 to a context and make one request in the next cycle
task automatic mxr_request(ctx_t ctx, int access, longint unsigned va, output int id);
  ctx_push(0, ctx);
  translate(0, access_side(access), va, access, PRIV_S, 1'b1, id);
endtask

// Clear the nested TLB and every combined translation of the VMID
task automatic mxr_fence_vmid();
  int fid;
  do_fence(0, fence_make(`DZ_FENCE_HGVMA, 0, 1'b1, 0, 0, 1'b0, MXR_VMID, 1'b0), fid);
  $display("[%0d] mxr_implicit: HFENCE.GVMA of VMID %0d done", cycle, MXR_VMID);
endtask

// Fill the nested TLB with the root table page by explicit accesses of the second address space
// Show that it holds the page: the second access, to another page, reads no G-stage leaf of it.
task automatic mxr_warm(mxr_guest_t g, ctx_t ctx, int access, longint unsigned bits,
                        longint unsigned first_va, int slice, string what);
  longint unsigned second_va = page_in_slice(first_va + 64'h1000, slice);
  longint unsigned root_page_pa = pt_gpa_to_pa(PT_SV39X4, g.groot, g.vsroot);
  int id;

  // Map both pages to the root table page and clear the nested TLB
  mxr_other_map(g, first_va, g.vsroot, bits);
  mxr_other_map(g, second_va, g.vsroot, bits);
  mxr_fence_vmid();

  // Translate the first page, then the second
  mxr_request(ctx, access, first_va, id);
  mxr_expect_ok(id, root_page_pa, {what, " of the root table page by the second space"});
  mxr_request(ctx, access, second_va, id);
  mxr_expect_ok(id, root_page_pa, {what, " of the root table page through another page"});
  mxr_report_reads(g, id, {what, " through another page"});
  check(mxr_root_leaf_reads(g, id) == 0, {
        "mxr_implicit: ", what, " through another page took the root table page from the nested TLB"
        });
endtask

// Load of an execute-only G-stage page, and the PTE reads of the VS stage under MXR
task automatic test_mxr_implicit();
  mxr_guest_t g;
  longint unsigned root_pte_gpa = MXR_VS_ROOT_GPA + 8 * pt_index(PT_SV39, MXR_VA, 2);
  longint unsigned root_page_pa;
  longint unsigned va = MXR_VA + 64'h123;
  int slice = slice_of(va);
  longint unsigned fetch_va = page_in_slice(MXR_OTHER_BASE, slice);
  longint unsigned load_va = page_in_slice(fetch_va + 64'h10_0000, slice);
  longint unsigned control_va = MXR_CONTROL_VA;
  ctx_t ctx;
  int id;
  if (HYP_EN == 0) begin
    check(1'b0, "mxr_implicit needs a build with two-stage translation");
    return;
  end
  g = mxr_guest_new();
  root_page_pa = pt_gpa_to_pa(PT_SV39X4, g.groot, g.vsroot);
  precise_log_start();
  $display(
      "[%0d] mxr_implicit: VS root at guest-physical %h (host %h), root PTE at %h, %0d table pages execute-only at the G stage, slice %0d",
      cycle, g.vsroot, root_page_pa, root_pte_gpa, g.table_gpa.size(), slice);

  // Expect every walk of va to fault on the root PTE. RISC-V checks a VS-stage PTE read at the
  // G stage as an implicit load, and MXR widens explicit loads only.
  ctx = g.ctx;
  mxr_request(ctx, ACC_LOAD, va, id);
  mxr_expect_guest_fault(id, root_pte_gpa, 1'b1, "load, MXR clear");
  mxr_report_reads(g, id, "load, MXR clear");

  // Set sstatus.MXR alone and load again
  ctx.mxr = 1'b1;
  mxr_request(ctx, ACC_LOAD, va, id);
  mxr_expect_guest_fault(id, root_pte_gpa, 1'b1, "same load, sstatus.MXR set");
  mxr_report_reads(g, id, "same load, sstatus.MXR set");

  // Set vsstatus.MXR alone, after a fence that clears what a wrong answer may have cached
  mxr_fence_vmid();
  ctx.mxr  = 1'b0;
  ctx.vmxr = 1'b1;
  mxr_request(ctx, ACC_LOAD, va, id);
  mxr_expect_guest_fault(id, root_pte_gpa, 1'b1, "load, vsstatus.MXR set");

  // Set both MXR bits
  ctx.mxr = 1'b1;
  mxr_request(ctx, ACC_LOAD, va, id);
  mxr_expect_guest_fault(id, root_pte_gpa, 1'b1, "load, both MXR bits set");

  // Fetch with sstatus.MXR set, whose PTE read is the same implicit load
  mxr_fence_vmid();
  ctx.vmxr = 1'b0;
  mxr_request(ctx, ACC_FETCH, va, id);
  mxr_expect_guest_fault(id, root_pte_gpa, 1'b1, "fetch, sstatus.MXR set");

  // Cache the root table page's G-stage translation by fetches of the second address space
  mxr_warm(g, g.other_ctx, ACC_FETCH, PTE_V | PTE_X | PTE_A, fetch_va, slice, "fetch");

  // Load with sstatus.MXR set while the nested TLB holds the root table page
  ctx = g.ctx;
  ctx.mxr = 1'b1;
  mxr_request(ctx, ACC_LOAD, va, id);
  mxr_expect_guest_fault(id, root_pte_gpa, 1'b1, "load after the fetches, sstatus.MXR set");
  mxr_report_reads(g, id, "load after the fetches, sstatus.MXR set");

  // Cache it again by explicit loads under sstatus.MXR
  ctx = g.other_ctx;
  ctx.mxr = 1'b1;
  mxr_warm(g, ctx, ACC_LOAD, PTE_V | PTE_R | PTE_A, load_va, slice, "MXR load");

  // Load with sstatus.MXR set
  ctx = g.ctx;
  ctx.mxr = 1'b1;
  mxr_request(ctx, ACC_LOAD, va, id);
  mxr_expect_guest_fault(id, root_pte_gpa, 1'b1, "load after the MXR loads, sstatus.MXR set");
  mxr_report_reads(g, id, "load after the MXR loads, sstatus.MXR set");

  // Check the explicit load of an execute-only G-stage data page
  void'(pt_map(PT_SV39X4, g.groot, MXR_CONTROL_GPA, MXR_CONTROL_PA, 0, MXR_G_EXEC_ONLY, cycle));
  mxr_other_map(g, control_va, MXR_CONTROL_GPA, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D);
  ctx = g.other_ctx;
  mxr_request(ctx, ACC_LOAD, control_va + 64'h48, id);
  mxr_expect_guest_fault(id, MXR_CONTROL_GPA + 64'h48, 1'b0, "explicit load, MXR clear");
  ctx.mxr = 1'b1;
  mxr_request(ctx, ACC_LOAD, control_va + 64'h50, id);
  mxr_expect_ok(id, MXR_CONTROL_PA, "explicit load, sstatus.MXR set");
  ctx.mxr  = 1'b0;
  ctx.vmxr = 1'b1;
  mxr_request(ctx, ACC_LOAD, control_va + 64'h58, id);
  mxr_expect_guest_fault(id, MXR_CONTROL_GPA + 64'h58, 1'b0, "explicit load, vsstatus.MXR set");
  ctx.vmxr = 1'b0;
  mxr_request(ctx, ACC_LOAD, control_va + 64'h60, id);
  mxr_expect_guest_fault(id, MXR_CONTROL_GPA + 64'h60, 1'b0,
                         "explicit load, MXR clear after the translation");
endtask
