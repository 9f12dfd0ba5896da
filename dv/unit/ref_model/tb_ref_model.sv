// Reference model self-test

`include "dz_defs.vh"

module tb_ref_model;

  import dz_tb_mem_pkg::*;
  import dz_ref_pkg::*;

  int passed = 0;
  int failed = 0;

  ref_build_t build_full = '{hyp_en: 1, svadu_en: 1, svnapot_en: 1};
  ref_trace trace = new();

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_ref_model: FAIL %s", what);
    end
  endfunction

  function automatic ref_req_t make_req(longint unsigned va, int unsigned access, int unsigned priv,
                                        bit virt);
    ref_req_t req;
    req.va = va;
    req.access = access;
    req.priv = priv;
    req.virt = virt;
    return req;
  endfunction

  // Translate now and compare with a hand-computed answer
  function automatic void expect_ok(string name, ref_req_t req, ref_ctx_t ctx, ref_build_t build,
                                    longint unsigned ppn, int unsigned size, int unsigned pbmt);
    ref_rsp_t rsp = ref_translate(req, ctx, build, REF_NOW, trace);
    check(
        rsp.fault == FAULT_NONE && rsp.ppn == ppn && rsp.size == size && rsp.pbmt == pbmt &&
              rsp.gpa == 0 && !rsp.implicit,
        $sformatf(
        "%s: got %s, want ppn=%h size=%0d pbmt=%0d", name, rsp_string(rsp), ppn, size, pbmt));
  endfunction

  function automatic void expect_fault(string name, ref_req_t req, ref_ctx_t ctx, ref_build_t build,
                                       int unsigned fault, longint unsigned gpa, bit implicit);
    ref_rsp_t rsp = ref_translate(req, ctx, build, REF_NOW, trace);
    check(
        rsp.fault == fault && rsp.ppn == 0 && rsp.size == SIZE_4K && rsp.pbmt == 0 &&
              rsp.gpa == gpa && rsp.implicit == implicit,
        $sformatf(
        "%s: got %s, want fault=%s gpa=%h implicit=%0d",
        name,
        rsp_string(
            rsp
        ),
        fault_name(
            fault
        ),
        gpa,
        implicit
        ));
  endfunction

  // Return whether a fence covers what a request translates to now
  function automatic bit covers(ref_fence_t fence, ref_req_t req, ref_ctx_t ctx);
    void'(ref_translate(req, ctx, build_full, REF_NOW, trace));
    return ref_fence_covers(fence, req, ctx, build_full, trace);
  endfunction

  function automatic ref_fence_t make_fence(int unsigned ftype, longint unsigned addr, bit addr_all,
                                            int unsigned pages, int unsigned asid, bit asid_all,
                                            int unsigned vmid, bit vmid_all);
    ref_fence_t fence;
    fence.ftype = ftype;
    fence.addr = addr;
    fence.addr_all = addr_all;
    fence.pages = pages;
    fence.asid = asid;
    fence.asid_all = asid_all;
    fence.vmid = vmid;
    fence.vmid_all = vmid_all;
    return fence;
  endfunction

  // Single-stage Sv48 and Sv39
  task automatic single_stage();
    ref_ctx_t ctx = '{default: 0};
    ref_build_t no_adu = '{hyp_en: 1, svadu_en: 0, svnapot_en: 1};
    ref_build_t no_napot = '{hyp_en: 1, svadu_en: 1, svnapot_en: 0};
    longint unsigned root;
    longint unsigned root39;
    longint unsigned pte_addr;
    longint unsigned va_a = 64'h0000_0040_1234_5678;
    $display("tb_ref_model: single-stage Sv48 and Sv39 cases");

    mem_clear();
    root = pt_new_root(PT_SV48);
    ctx.satp = pt_atp(PT_SV48, root, 5);
    ctx.madue = 1;
    ctx.mpbmte = 1;

    // Leaves of every size
    pte_addr = pt_map(PT_SV48, root, va_a, 64'h9_0000_0000, 0, PTE_LEAF_URWX, 0);
    expect_ok("4K user load", make_req(va_a, ACC_LOAD, PRIV_U, 0), ctx, build_full, 64'h90_0000,
              SIZE_4K, 0);
    void'(pt_map(PT_SV48, root, 64'h4020_0000, 64'h1_2340_0000, 1, PTE_LEAF_RWX, 0));
    expect_ok("2M load", make_req(64'h4020_3000, ACC_LOAD, PRIV_S, 0), ctx, build_full, 64'h12_3403,
              SIZE_2M, 0);
    void'(pt_map(PT_SV48, root, 64'h6000_0000, 64'h1_2340_1000, 1, PTE_LEAF_RWX, 0));
    expect_fault("misaligned 2M", make_req(64'h6000_0000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    void'(pt_map(PT_SV48, root, 64'h1_8000_0000, 64'h20_0000_0000, 2, PTE_LEAF_RWX, 0));
    expect_ok("1G load", make_req(64'h1_8765_4321, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h200_7654, SIZE_1G, 0);
    void'(pt_map(PT_SV48, root, 64'h80_0000_0000, 64'h100_0000_0000, 3, PTE_LEAF_RWX, 0));
    expect_ok("512G load", make_req(64'h80_0000_1000, ACC_STORE, PRIV_S, 0), ctx, build_full,
              64'h1000_0001, SIZE_512G, 0);
    void'(pt_map_napot(PT_SV48, root, 64'h7003_0000, 64'hA_1230_0000, PTE_LEAF_RWX, 0));
    expect_ok("64K NAPOT", make_req(64'h7003_5000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'hA1_2305, SIZE_64K, 0);
    expect_fault("NAPOT without Svnapot", make_req(64'h7003_5000, ACC_LOAD, PRIV_S, 0), ctx,
                 no_napot, FAULT_PAGE, 0, 0);

    // Privilege, SUM and MXR
    expect_fault("S load of U page, SUM=0", make_req(va_a, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    ctx.sum = 1;
    expect_ok("S load of U page, SUM=1", make_req(va_a, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h90_0000, SIZE_4K, 0);
    expect_fault("S fetch of U page, SUM=1", make_req(va_a, ACC_FETCH, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    ctx.sum = 0;
    expect_fault("U load of S page", make_req(64'h4020_3000, ACC_LOAD, PRIV_U, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    void'(pt_map(PT_SV48, root, 64'h3000, 64'h9_0000_3000, 0, PTE_V | PTE_X | PTE_A | PTE_D, 0));
    expect_fault("load of X-only page, MXR=0", make_req(64'h3000, ACC_LOAD, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);
    expect_ok("fetch of X-only page", make_req(64'h3000, ACC_FETCH, PRIV_S, 0), ctx, build_full,
              64'h90_0003, SIZE_4K, 0);
    ctx.mxr = 1;
    expect_ok("load of X-only page, MXR=1", make_req(64'h3000, ACC_LOAD, PRIV_S, 0), ctx,
              build_full, 64'h90_0003, SIZE_4K, 0);
    ctx.mxr = 0;
    expect_fault("store to X-only page", make_req(64'h3000, ACC_AMO, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);

    // A and D
    void'(pt_map(PT_SV48, root, 64'h5000, 64'h9_0000_5000, 0, PTE_V | PTE_R | PTE_W, 0));
    expect_ok("A clear, ADUE=1", make_req(64'h5000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h90_0005, SIZE_4K, 0);
    expect_fault("A clear, SVADU_EN=0", make_req(64'h5000, ACC_LOAD, PRIV_S, 0), ctx, no_adu,
                 FAULT_PAGE, 0, 0);
    ctx.madue = 0;
    expect_fault("A clear, ADUE=0", make_req(64'h5000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    void'(pt_map(PT_SV48, root, 64'h6000, 64'h9_0000_6000, 0, PTE_V | PTE_R | PTE_W | PTE_A, 0));
    expect_ok("D clear load, ADUE=0", make_req(64'h6000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h90_0006, SIZE_4K, 0);
    expect_fault("D clear store, ADUE=0", make_req(64'h6000, ACC_STORE, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    ctx.madue = 1;
    expect_ok("D clear AMO, ADUE=1", make_req(64'h6000, ACC_AMO, PRIV_S, 0), ctx, build_full,
              64'h90_0006, SIZE_4K, 0);

    // Reserved encodings and PBMT
    void'(pt_map(PT_SV48, root, 64'h7000, 64'h9_0000_7000, 0, PTE_LEAF_RWX | (64'h1 << 54), 0));
    expect_fault("reserved bit 54", make_req(64'h7000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    void'(pt_map(PT_SV48, root, 64'h8000, 64'h9_0000_8000, 0, PTE_LEAF_RWX | (64'h3 << 61), 0));
    expect_fault("PBMT 3", make_req(64'h8000, ACC_LOAD, PRIV_S, 0), ctx, build_full, FAULT_PAGE, 0,
                 0);
    void'(pt_map(PT_SV48, root, 64'h9000, 64'h9_0000_9000, 0, PTE_LEAF_RWX | PTE_PBMT_NC, 0));
    expect_ok("PBMT NC", make_req(64'h9000, ACC_LOAD, PRIV_S, 0), ctx, build_full, 64'h90_0009,
              SIZE_4K, 1);
    ctx.mpbmte = 0;
    expect_fault("PBMT NC with PBMTE=0", make_req(64'h9000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    ctx.mpbmte = 1;
    void'(pt_map(PT_SV48, root, 64'hA000, 64'h9_0000_A000, 0, PTE_V | PTE_W | PTE_A | PTE_D, 0));
    expect_fault("W without R", make_req(64'hA000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    void'(pt_map(PT_SV48, root, 64'hB000, 64'h9_0000_B000, 0, PTE_V, 0));
    expect_fault("pointer at level 0", make_req(64'hB000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_PAGE, 0, 0);
    void'(pt_map(PT_SV48, root, 64'h10_0000_0000, 64'h9_1000_0000, 0, PTE_LEAF_RWX, 0));
    expect_ok("fresh branch", make_req(64'h10_0000_0000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h91_0000, SIZE_4K, 0);
    pte_addr = pt_find(PT_SV48, root, 64'h10_0000_0000, 2);
    mem_write(pte_addr, mem_read(pte_addr) | PTE_A, 0);
    expect_fault("pointer with A set", make_req(64'h10_0000_0000, ACC_LOAD, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);

    // AXI error on a PTE read
    pte_addr = pt_find(PT_SV48, root, va_a, 0);
    mem_set_error(pte_addr, MEM_RESP_SLVERR);
    expect_fault("SLVERR on leaf read", make_req(va_a, ACC_LOAD, PRIV_U, 0), ctx, build_full,
                 FAULT_ACCESS, 0, 0);
    mem_set_error(pte_addr, MEM_RESP_OKAY);
    mem_set_error(root, MEM_RESP_DECERR);
    expect_fault("DECERR on root read", make_req(va_a, ACC_LOAD, PRIV_U, 0), ctx, build_full,
                 FAULT_ACCESS, 0, 0);
    mem_set_error(root, MEM_RESP_OKAY);

    // Canonical addresses
    expect_fault("non-canonical Sv48", make_req(64'h0000_8000_0000_0000, ACC_LOAD, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);
    void'(pt_map(PT_SV48, root, 64'hFFFF_FFFF_FFFF_F000, 64'h9_0000_F000, 0, PTE_LEAF_RWX, 0));
    expect_ok("top of Sv48", make_req(64'hFFFF_FFFF_FFFF_F123, ACC_LOAD, PRIV_S, 0), ctx,
              build_full, 64'h90_000F, SIZE_4K, 0);

    // Answers without a walk
    expect_ok("M-mode", make_req(64'h00AB_CDEF_1234_5678, ACC_LOAD, PRIV_M, 0), ctx, build_full,
              64'hAB_CDEF_1234_5, SIZE_4K, 0);
    expect_fault("M-mode above 56 bits", make_req(64'h0100_0000_0000_0000, ACC_LOAD, PRIV_M, 1),
                 ctx, build_full, FAULT_ACCESS, 0, 0);
    ctx.satp = 64'hB << 60;
    expect_fault("satp mode 11", make_req(64'h1000, ACC_LOAD, PRIV_S, 0), ctx, build_full,
                 FAULT_ACCESS, 0, 0);
    ctx.satp = 0;
    expect_ok("satp Bare", make_req(64'h0012_3456_789A_BCDE, ACC_FETCH, PRIV_U, 0), ctx, build_full,
              64'h12_3456_789A_B, SIZE_4K, 0);

    // Sv39
    root39   = pt_new_root(PT_SV39);
    ctx.satp = pt_atp(PT_SV39, root39, 1);
    void'(pt_map(PT_SV39, root39, 64'h1234_5000, 64'h7_7777_7000, 0, PTE_LEAF_RWX, 0));
    expect_ok("Sv39 4K", make_req(64'h1234_5FFF, ACC_STORE, PRIV_S, 0), ctx, build_full,
              64'h77_7777, SIZE_4K, 0);
    void'(pt_map(
        PT_SV39, root39, 64'h40_0000_0000 - 64'h4000_0000, 64'hC0_0000_0000, 2, PTE_LEAF_RWX, 0
    ));
    expect_ok("Sv39 1G at the top of the lower half", make_req(64'h3F_C000_1000, ACC_LOAD, PRIV_S, 0
              ), ctx, build_full, 64'hC00_0001, SIZE_1G, 0);
    expect_fault("non-canonical Sv39", make_req(64'h40_0000_0000, ACC_LOAD, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);
    check(pt_index(PT_SV39, 64'h3F_C000_1000, 2) == 255, "Sv39 top index");
  endtask

  // Two-stage cases
  task automatic two_stage();
    ref_ctx_t ctx = '{default: 0};
    ref_build_t no_hyp = '{hyp_en: 0, svadu_en: 1, svnapot_en: 1};
    longint unsigned groot;
    longint unsigned groot39;
    longint unsigned vsroot;
    longint unsigned leaf_gpa;
    longint unsigned table_gpa;
    longint unsigned g_leaf;
    longint unsigned saved;
    longint unsigned paged_vsatp;
    longint unsigned vs_over_bare;
    $display("tb_ref_model: two-stage cases");

    mem_clear();
    groot = pt_new_root(PT_SV48X4);
    check(groot == 64'h8000_0000, "x4 root is 16 KiB aligned at the allocator base");
    vsroot = pt_new_guest_root(PT_SV48X4, groot, 0);
    ctx.hgatp = pt_atp(PT_SV48X4, groot, 3);
    ctx.vsatp = pt_atp(PT_SV48, vsroot, 7);
    ctx.madue = 1;
    ctx.hadue = 1;
    ctx.mpbmte = 1;
    ctx.hpbmte = 1;

    // Nested translations
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, 64'h40_0000, 64'h1000_0000, 0, PTE_LEAF_URWX, 0
    ));
    void'(pt_map(PT_SV48X4, groot, 64'h1000_0000, 64'hC_0000_0000, 0, PTE_GSTAGE, 0));
    expect_ok("VU load", make_req(64'h40_0ABC, ACC_LOAD, PRIV_U, 1), ctx, build_full, 64'hC0_0000,
              SIZE_4K, 0);
    expect_fault("V=1 without HYP_EN", make_req(64'h40_0ABC, ACC_LOAD, PRIV_U, 1), ctx, no_hyp,
                 FAULT_ACCESS, 0, 0);
    void'(pt_map_guest(
        PT_SV48,
        vsroot,
        PT_SV48X4,
        groot,
        64'h60_0000,
        64'h2000_0000,
        1,
        PTE_LEAF_RWX | PTE_PBMT_NC,
        0
    ));
    void'(pt_map(PT_SV48X4, groot, 64'h2000_1000, 64'hC_1000_0000, 0, PTE_GSTAGE | PTE_PBMT_IO, 0));
    expect_ok("2M over 4K, VS NC over G IO", make_req(64'h60_1234, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'hC1_0000, SIZE_4K, 1);
    void'(pt_map(PT_SV48X4, groot, 64'h8000_0000, 64'h40_0000_0000, 2, PTE_GSTAGE, 0));
    void'(pt_map_guest(
        PT_SV48,
        vsroot,
        PT_SV48X4,
        groot,
        64'h80_0000,
        64'h8020_0000,
        1,
        PTE_LEAF_RWX | PTE_PBMT_NC,
        0
    ));
    expect_ok("2M over 1G, NC kept", make_req(64'h80_5000, ACC_FETCH, PRIV_S, 1), ctx, build_full,
              64'h400_0205, SIZE_2M, 1);
    void'(pt_map_guest(
        PT_SV48,
        vsroot,
        PT_SV48X4,
        groot,
        64'hC0_0000,
        64'h1000_0000,
        0,
        PTE_V | PTE_X | PTE_A | PTE_D,
        0
    ));
    expect_fault("VS X-only load, no MXR", make_req(64'hC0_0010, ACC_LOAD, PRIV_S, 1), ctx,
                 build_full, FAULT_PAGE, 0, 0);
    ctx.mxr = 1;
    expect_ok("VS X-only load, sstatus.MXR", make_req(64'hC0_0010, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'hC0_0000, SIZE_4K, 0);
    ctx.mxr  = 0;
    ctx.vmxr = 1;
    expect_ok("VS X-only load, vsstatus.MXR", make_req(64'hC0_0010, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'hC0_0000, SIZE_4K, 0);
    ctx.vmxr   = 0;
    ctx.hpbmte = 0;
    expect_fault("VS PBMT with henvcfg.PBMTE=0", make_req(64'h80_5000, ACC_FETCH, PRIV_S, 1), ctx,
                 build_full, FAULT_PAGE, 0, 0);
    ctx.hpbmte = 1;

    // Guest page faults on the explicit access
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, 64'hA0_0000, 64'h3000_0000, 0, PTE_LEAF_RWX, 0
    ));
    expect_fault("GPA not mapped", make_req(64'hA0_0123, ACC_LOAD, PRIV_S, 1), ctx, build_full,
                 FAULT_GUEST, 64'h3000_0123, 0);
    void'(pt_map(PT_SV48X4, groot, 64'h3000_0000, 64'hC_3000_0000, 0, PTE_LEAF_RWX, 0));
    expect_fault("G leaf without U", make_req(64'hA0_0123, ACC_LOAD, PRIV_S, 1), ctx, build_full,
                 FAULT_GUEST, 64'h3000_0123, 0);
    void'(pt_map(
        PT_SV48X4,
        groot,
        64'h3000_0000,
        64'hC_3000_0000,
        0,
        PTE_V | PTE_R | PTE_U | PTE_A | PTE_D,
        0
    ));
    expect_fault("G leaf read-only, store", make_req(64'hA0_0123, ACC_STORE, PRIV_S, 1), ctx,
                 build_full, FAULT_GUEST, 64'h3000_0123, 0);
    expect_ok("G leaf read-only, load", make_req(64'hA0_0123, ACC_LOAD, PRIV_S, 1), ctx, build_full,
              64'hC3_0000, SIZE_4K, 0);

    // Execute-only G leaf under the explicit access
    void'(pt_map(
        PT_SV48X4,
        groot,
        64'h3000_0000,
        64'hC_3000_0000,
        0,
        PTE_V | PTE_X | PTE_U | PTE_A | PTE_D,
        0
    ));
    expect_fault("G leaf execute-only, load", make_req(64'hA0_0123, ACC_LOAD, PRIV_S, 1), ctx,
                 build_full, FAULT_GUEST, 64'h3000_0123, 0);
    ctx.mxr = 1;
    expect_ok("G leaf execute-only, load with sstatus.MXR", make_req(
              64'hA0_0123, ACC_LOAD, PRIV_S, 1), ctx, build_full, 64'hC3_0000, SIZE_4K, 0);
    ctx.mxr  = 0;
    ctx.vmxr = 1;
    expect_fault("G leaf execute-only, load with vsstatus.MXR", make_req(
                 64'hA0_0123, ACC_LOAD, PRIV_S, 1), ctx, build_full, FAULT_GUEST, 64'h3000_0123, 0);
    ctx.vmxr = 0;
    expect_ok("G leaf execute-only, fetch", make_req(64'hA0_0123, ACC_FETCH, PRIV_S, 1), ctx,
              build_full, 64'hC3_0000, SIZE_4K, 0);

    // Execute-only G leaf in a G-stage-only walk
    paged_vsatp = ctx.vsatp;
    ctx.vsatp   = 0;
    expect_fault("G-only walk, execute-only, load", make_req(64'h3000_0123, ACC_LOAD, PRIV_S, 1),
                 ctx, build_full, FAULT_GUEST, 64'h3000_0123, 0);
    ctx.mxr = 1;
    expect_ok("G-only walk, execute-only, load with sstatus.MXR", make_req(
              64'h3000_0123, ACC_LOAD, PRIV_S, 1), ctx, build_full, 64'hC3_0000, SIZE_4K, 0);
    ctx.mxr   = 0;
    ctx.vsatp = paged_vsatp;

    // G-stage fault on a VS-stage pointer read
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, 64'h8_0000_0000, 64'h1000_0000, 0, PTE_LEAF_RWX, 0
    ));
    table_gpa = pt_pte_pa(pt_guest_read(PT_SV48X4, groot, vsroot));
    g_leaf = pt_find(PT_SV48X4, groot, table_gpa, 0);
    saved = mem_read(g_leaf);
    mem_write(g_leaf, 0, 0);
    expect_fault("G fault on VS level-2 read", make_req(64'h8_0000_0000, ACC_STORE, PRIV_S, 1), ctx,
                 build_full, FAULT_GUEST, table_gpa + 8 * 32, 1);
    void'(pt_map(
        PT_SV48X4, groot, table_gpa, 64'hC_5000_0000, 0, PTE_V | PTE_X | PTE_U | PTE_A, 0
    ));
    expect_fault("VS table page not readable at G", make_req(64'h8_0000_0000, ACC_STORE, PRIV_S, 1),
                 ctx, build_full, FAULT_GUEST, table_gpa + 8 * 32, 1);

    // Check that no MXR bit reaches the implicit load of a VS-stage PTE
    ctx.mxr = 1;
    expect_fault("sstatus.MXR does not apply to a VS PTE read", make_req(
                 64'h8_0000_0000, ACC_STORE, PRIV_S, 1), ctx, build_full, FAULT_GUEST,
                 table_gpa + 8 * 32, 1);
    expect_fault("sstatus.MXR does not apply to a VS PTE read, load", make_req(
                 64'h8_0000_0000, ACC_LOAD, PRIV_S, 1), ctx, build_full, FAULT_GUEST,
                 table_gpa + 8 * 32, 1);
    ctx.mxr  = 0;
    ctx.vmxr = 1;
    expect_fault("vsstatus.MXR does not apply at G", make_req(64'h8_0000_0000, ACC_STORE, PRIV_S, 1
                 ), ctx, build_full, FAULT_GUEST, table_gpa + 8 * 32, 1);
    ctx.mxr = 1;
    expect_fault("neither MXR bit applies to a VS PTE read", make_req(
                 64'h8_0000_0000, ACC_LOAD, PRIV_S, 1), ctx, build_full, FAULT_GUEST,
                 table_gpa + 8 * 32, 1);
    ctx.mxr  = 0;
    ctx.vmxr = 0;
    mem_write(g_leaf, saved, 0);

    // VS-stage A/D update checked as an implicit store
    leaf_gpa = pt_map_guest(
        PT_SV48,
        vsroot,
        PT_SV48X4,
        groot,
        64'h10_0000_0000,
        64'h1000_0000,
        0,
        PTE_V | PTE_R | PTE_W,
        0
    );
    g_leaf = pt_find(PT_SV48X4, groot, leaf_gpa, 0);
    mem_write(g_leaf, (mem_read(g_leaf) & ~PTE_W), 0);
    expect_fault("VS A update, G page read-only", make_req(64'h10_0000_0000, ACC_LOAD, PRIV_S, 1),
                 ctx, build_full, FAULT_GUEST, leaf_gpa, 1);
    mem_write(g_leaf, (mem_read(g_leaf) | PTE_W) & ~PTE_D, 0);
    ctx.madue = 0;
    expect_fault("VS A update, G D clear, menvcfg.ADUE=0", make_req(
                 64'h10_0000_0000, ACC_LOAD, PRIV_S, 1), ctx, build_full, FAULT_GUEST, leaf_gpa, 1);
    ctx.madue = 1;
    expect_ok("VS A update, G D set first", make_req(64'h10_0000_0000, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'hC0_0000, SIZE_4K, 0);
    ctx.hadue = 0;
    expect_fault("VS A clear, henvcfg.ADUE=0", make_req(64'h10_0000_0000, ACC_LOAD, PRIV_S, 1), ctx,
                 build_full, FAULT_PAGE, 0, 0);
    ctx.hadue = 1;

    // vsstatus.SUM at V=1
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, 64'hE0_0000, 64'h1000_0000, 0, PTE_LEAF_URWX, 0
    ));
    expect_fault("VS load of U page, vsstatus.SUM=0", make_req(64'hE0_0040, ACC_LOAD, PRIV_S, 1),
                 ctx, build_full, FAULT_PAGE, 0, 0);
    ctx.sum = 1;
    expect_fault("sstatus.SUM does not apply at VS", make_req(64'hE0_0040, ACC_LOAD, PRIV_S, 1),
                 ctx, build_full, FAULT_PAGE, 0, 0);
    ctx.sum  = 0;
    ctx.vsum = 1;
    expect_ok("VS load of U page, vsstatus.SUM=1", make_req(64'hE0_0040, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'hC0_0000, SIZE_4K, 0);
    ctx.vsum = 0;

    // G-stage superpage shapes
    void'(pt_map(PT_SV48X4, groot, 64'h5000_0000, 64'hC_6000_1000, 1, PTE_GSTAGE, 0));
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, 64'h100_0000, 64'h5000_0000, 0, PTE_LEAF_RWX, 0
    ));
    expect_fault("misaligned G-stage 2M", make_req(64'h100_0ABC, ACC_LOAD, PRIV_S, 1), ctx,
                 build_full, FAULT_GUEST, 64'h5000_0ABC, 0);
    void'(pt_map_napot(PT_SV48X4, groot, 64'h5120_0000, 64'hC_7100_0000, PTE_GSTAGE, 0));
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, 64'h140_0000, 64'h5120_0000, 1, PTE_LEAF_RWX, 0
    ));
    expect_ok("VS 2M over G 64K NAPOT", make_req(64'h140_5678, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'hC7_1005, SIZE_64K, 0);
    expect_fault("G-stage NAPOT without Svnapot", make_req(64'h140_5678, ACC_LOAD, PRIV_S, 1), ctx,
                 '{hyp_en: 1, svadu_en: 1, svnapot_en: 0}, FAULT_GUEST, 64'h5120_5678, 0);

    // AXI errors in a nested walk
    g_leaf = pt_find(PT_SV48X4, groot, 64'h1000_0000, 0);
    mem_set_error(g_leaf, MEM_RESP_SLVERR);
    expect_fault("SLVERR on the final G-stage leaf", make_req(64'h40_0ABC, ACC_LOAD, PRIV_U, 1),
                 ctx, build_full, FAULT_ACCESS, 0, 0);
    mem_set_error(g_leaf, MEM_RESP_OKAY);
    leaf_gpa = pt_map_guest(PT_SV48, vsroot, PT_SV48X4, groot, 64'h40_0000, 64'h1000_0000, 0,
                            PTE_LEAF_URWX, 0);
    mem_set_error(pt_gpa_to_pa(PT_SV48X4, groot, leaf_gpa), MEM_RESP_DECERR);
    expect_fault("DECERR on the VS leaf read", make_req(64'h40_0ABC, ACC_LOAD, PRIV_U, 1), ctx,
                 build_full, FAULT_ACCESS, 0, 0);
    mem_set_error(pt_gpa_to_pa(PT_SV48X4, groot, leaf_gpa), MEM_RESP_OKAY);
    expect_ok("VU load again", make_req(64'h40_0ABC, ACC_LOAD, PRIV_U, 1), ctx, build_full,
              64'hC0_0000, SIZE_4K, 0);

    // G-stage only, Sv39x4 ranges
    groot39   = pt_new_root(PT_SV39X4);
    ctx.vsatp = 0;
    ctx.hgatp = pt_atp(PT_SV39X4, groot39, 3);
    void'(pt_map(PT_SV39X4, groot39, 64'h1_0000_0000, 64'hD_0000_0000, 0, PTE_GSTAGE, 0));
    expect_ok("G-stage only", make_req(64'h1_0000_0ABC, ACC_STORE, PRIV_U, 1), ctx, build_full,
              64'hD0_0000, SIZE_4K, 0);
    void'(pt_map(PT_SV39X4, groot39, 64'h1FF_C000_0000, 64'h7_C000_0000, 2, PTE_GSTAGE, 0));
    expect_ok("Sv39x4 top gigapage", make_req(64'h1FF_C000_1000, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'h7C_0001, SIZE_1G, 0);
    expect_fault("G-stage only beyond 41 bits", make_req(64'h200_0000_0010, ACC_LOAD, PRIV_U, 1),
                 ctx, build_full, FAULT_GUEST, 64'h200_0000_0010, 0);
    expect_fault("G-stage only, GPA reported as the whole VA", make_req(
                 64'hF002_0000_0000_0010, ACC_LOAD, PRIV_U, 1), ctx, build_full, FAULT_GUEST,
                 64'hF002_0000_0000_0010, 0);
    ctx.hgatp = 64'h7 << 60;
    expect_fault("hgatp mode 7, vsatp Bare", make_req(64'h1000, ACC_LOAD, PRIV_U, 1), ctx,
                 build_full, FAULT_ACCESS, 0, 0);
    ctx.hgatp = 0;
    expect_ok("both Bare", make_req(64'h1234_5678, ACC_LOAD, PRIV_U, 1), ctx, build_full,
              64'h1_2345, SIZE_4K, 0);

    // VS stage with hgatp Bare
    vs_over_bare = pt_new_root(PT_SV48);
    ctx.vsatp = pt_atp(PT_SV48, vs_over_bare, 7);
    void'(pt_map(PT_SV48, vs_over_bare, 64'h7777_7000, 64'hE_0000_0000, 0, PTE_LEAF_RWX, 0));
    expect_ok("VS stage over Bare G", make_req(64'h7777_7008, ACC_LOAD, PRIV_S, 1), ctx, build_full,
              64'hE0_0000, SIZE_4K, 0);

    // VS leaf beyond the Sv39x4 range
    ctx.hgatp = pt_atp(PT_SV39X4, groot39, 3);
    vsroot = pt_new_guest_root(PT_SV39X4, groot39, 0);
    ctx.vsatp = pt_atp(PT_SV48, vsroot, 7);
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV39X4, groot39, 64'h5000, 64'h200_0000_0000, 0, PTE_LEAF_RWX, 0
    ));
    expect_fault("VS leaf GPA beyond 41 bits", make_req(64'h5678, ACC_LOAD, PRIV_S, 1), ctx,
                 build_full, FAULT_GUEST, 64'h200_0000_0678, 0);
    ctx.hgatp = 64'h7 << 60;
    expect_fault("hgatp mode 7, vsatp paged", make_req(64'h5678, ACC_LOAD, PRIV_S, 1), ctx,
                 build_full, FAULT_ACCESS, 0, 0);
    expect_fault("non-canonical beats hgatp mode", make_req(64'h8000_0000_0000, ACC_LOAD, PRIV_S, 1
                 ), ctx, build_full, FAULT_PAGE, 0, 0);
  endtask

  // Fence contract
  task automatic fence_contract();
    ref_ctx_t ctx = '{default: 0};
    ref_ctx_t vctx = '{default: 0};
    longint unsigned root;
    longint unsigned groot;
    longint unsigned vsroot;
    ref_req_t req_a = make_req(64'h40_0000, ACC_LOAD, PRIV_S, 0);
    ref_req_t req_b = make_req(64'h4020_3000, ACC_LOAD, PRIV_S, 0);
    ref_req_t req_g = make_req(64'hC000, ACC_LOAD, PRIV_S, 0);
    ref_req_t req_v = make_req(64'h40_0000, ACC_LOAD, PRIV_S, 1);
    ref_req_t req_m = make_req(64'h40_0000, ACC_LOAD, PRIV_M, 0);
    $display("tb_ref_model: fence contract cases");

    mem_clear();
    root = pt_new_root(PT_SV48);
    ctx.satp = pt_atp(PT_SV48, root, 5);
    void'(pt_map(PT_SV48, root, 64'h40_0000, 64'h9_0000_0000, 0, PTE_LEAF_RWX, 0));
    void'(pt_map(PT_SV48, root, 64'h4020_0000, 64'h1_2340_0000, 1, PTE_LEAF_RWX, 0));
    void'(pt_map(PT_SV48, root, 64'hC000, 64'h9_0000_C000, 0, PTE_LEAF_RWX | PTE_G, 0));

    check(covers(make_fence(FENCE_SFENCE, 64'h40_0123, 0, 1, 5, 0, 0, 0), req_a, ctx),
          "SFENCE same ASID and page covers");
    check(!covers(make_fence(FENCE_SFENCE, 64'h40_0000, 0, 1, 6, 0, 0, 0), req_a, ctx),
          "SFENCE other ASID does not cover");
    check(!covers(make_fence(FENCE_SFENCE, 64'h40_1000, 0, 1, 5, 0, 0, 0), req_a, ctx),
          "SFENCE next page does not cover");
    check(covers(make_fence(FENCE_SFENCE, 64'h3F_E000, 0, 3, 5, 0, 0, 0), req_a, ctx),
          "SFENCE three-page range covers");
    check(!covers(make_fence(FENCE_SFENCE, 64'h3F_E000, 0, 2, 5, 0, 0, 0), req_a, ctx),
          "SFENCE two-page range stops short");
    check(!covers(make_fence(FENCE_SFENCE, 64'h3F_F000, 0, 0, 5, 0, 0, 0), req_a, ctx),
          "SFENCE page count 0 is one page");
    check(covers(make_fence(FENCE_SFENCE, 64'h4030_0000, 0, 1, 0, 1, 0, 0), req_b, ctx),
          "SFENCE inside a 2M page covers it");
    check(!covers(make_fence(FENCE_SFENCE, 64'hC000, 0, 1, 5, 0, 0, 0), req_g, ctx),
          "SFENCE by ASID skips global");
    check(covers(make_fence(FENCE_SFENCE, 64'hC000, 0, 1, 0, 1, 0, 0), req_g, ctx),
          "SFENCE all ASIDs covers global");
    check(!covers(make_fence(FENCE_HVVMA, 64'h40_0000, 1, 1, 0, 1, 0, 1), req_a, ctx),
          "HFENCE.VVMA skips V=0");
    check(!covers(make_fence(FENCE_SFENCE, 0, 1, 1, 0, 1, 0, 1), req_m, ctx),
          "M-mode answers are never covered");

    groot = pt_new_root(PT_SV48X4);
    vsroot = pt_new_guest_root(PT_SV48X4, groot, 0);
    vctx.hgatp = pt_atp(PT_SV48X4, groot, 3);
    vctx.vsatp = pt_atp(PT_SV48, vsroot, 7);
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, 64'h40_0000, 64'h1000_0000, 0, PTE_LEAF_RWX, 0
    ));
    void'(pt_map(PT_SV48X4, groot, 64'h1000_0000, 64'hC_0000_0000, 0, PTE_GSTAGE, 0));
    check(covers(make_fence(FENCE_HVVMA, 64'h40_0000, 0, 1, 7, 0, 3, 0), req_v, vctx),
          "HFENCE.VVMA same VMID, ASID and page covers");
    check(!covers(make_fence(FENCE_HVVMA, 64'h40_0000, 0, 1, 7, 0, 4, 1), req_v, vctx),
          "HFENCE.VVMA ignores vmid_all");
    check(!covers(make_fence(FENCE_SFENCE, 0, 1, 1, 0, 1, 0, 1), req_v, vctx), "SFENCE skips V=1");
    check(covers(make_fence(FENCE_HGVMA, 64'h1000_0000, 0, 1, 0, 0, 3, 0), req_v, vctx),
          "HFENCE.GVMA on the GPA page covers");
    check(!covers(make_fence(FENCE_HGVMA, 64'h1000_1000, 0, 1, 0, 0, 3, 0), req_v, vctx),
          "HFENCE.GVMA on the next GPA page does not cover");
    check(covers(make_fence(FENCE_HGVMA, 64'h0FFF_F000, 0, 2, 0, 0, 9, 1), req_v, vctx),
          "HFENCE.GVMA all VMIDs with a range covers");
    check(!covers(make_fence(FENCE_HGVMA, 0, 1, 1, 0, 0, 9, 0), req_v, vctx),
          "HFENCE.GVMA other VMID does not cover");
  endtask

  // Walks against memory history
  task automatic history();
    ref_ctx_t ctx = '{default: 0};
    longint unsigned root;
    longint unsigned leaf;
    ref_req_t req = make_req(64'hD000, ACC_LOAD, PRIV_S, 0);
    ref_rsp_t rsp;
    cycle_q_t edits;
    $display("tb_ref_model: memory history cases");

    mem_clear();
    root = pt_new_root(PT_SV48);
    ctx.satp = pt_atp(PT_SV48, root, 5);
    void'(pt_map(PT_SV48, root, 64'hE000, 64'h1000, 0, PTE_LEAF_RWX, 0));
    leaf = pt_map(PT_SV48, root, 64'hD000, 64'h9_0000_0000, 0, PTE_LEAF_RWX, 10);
    mem_write(leaf, pt_make_pte(64'h9_1111_1000, PTE_LEAF_RWX), 50);
    rsp = ref_translate(req, ctx, build_full, 5, trace);
    check(rsp.fault == FAULT_PAGE, "walk before the leaf was written faults");
    rsp = ref_translate(req, ctx, build_full, 10, trace);
    check(rsp.fault == FAULT_NONE && rsp.ppn == 64'h90_0000, "walk at the first write");
    rsp = ref_translate(req, ctx, build_full, 49, trace);
    check(rsp.fault == FAULT_NONE && rsp.ppn == 64'h90_0000, "walk just before the edit");
    rsp = ref_translate(req, ctx, build_full, 50, trace);
    check(rsp.fault == FAULT_NONE && rsp.ppn == 64'h91_1111, "walk at the edit");
    check(trace.words.size() == 4 && trace.words[3] == leaf, "walk read four words, leaf last");
    mem_edit_cycles(leaf, 11, 100, edits);
    check(edits.size() == 1 && edits[0] == 50, "edit list of the leaf");
    check(mem_edit_count(leaf) == 2, "edit count of the leaf");
    check(mem_read_at(leaf, 9) == 0, "word before its first write reads zero");
  endtask

  // Errors of the AtomicCompare alone, and errors that start at a cycle
  task automatic update_errors();
    ref_ctx_t ctx = '{default: 0};
    ref_rsp_t rsp;
    cycle_q_t changes;
    longint unsigned root;
    longint unsigned leaf;
    longint unsigned groot;
    longint unsigned vsroot;
    longint unsigned leaf_gpa;
    longint unsigned vs_leaf;
    longint unsigned g_leaf;
    $display("tb_ref_model: A/D update error cases");

    // Single stage: the store's D update fails, the load needs no update
    mem_clear();
    root = pt_new_root(PT_SV48);
    ctx.satp = pt_atp(PT_SV48, root, 7);
    ctx.madue = 1;
    leaf = pt_map(PT_SV48, root, 64'h7000, 64'h9_0000_7000, 0, PTE_V | PTE_R | PTE_W | PTE_A, 0);
    mem_set_compare_error(leaf, MEM_RESP_SLVERR);
    expect_fault("store, D update gets SLVERR", make_req(64'h7008, ACC_STORE, PRIV_S, 0), ctx,
                 build_full, FAULT_ACCESS, 0, 0);
    expect_ok("load beside the compare error", make_req(64'h7008, ACC_LOAD, PRIV_S, 0), ctx,
              build_full, 64'h90_0007, SIZE_4K, 0);
    expect_fault("store, D update disabled, compare error unused", make_req(
                 64'h7008, ACC_STORE, PRIV_S, 0), ctx, '{hyp_en: 1, svadu_en: 0, svnapot_en: 1},
                 FAULT_PAGE, 0, 0);
    check(mem_compare_resp(leaf, 1'b0) == MEM_RESP_SLVERR && mem_compare_resp(leaf, 1'b1
          ) == 0 && mem_error(leaf) == 0, "compare error on BRESP alone");
    mem_set_compare_error(leaf, MEM_RESP_DECERR, 1'b1);
    check(mem_compare_resp(leaf, 1'b1) == MEM_RESP_DECERR && mem_compare_resp(leaf, 1'b0) == 0,
          "compare error on RRESP alone");
    mem_set_compare_error(leaf, MEM_RESP_OKAY);
    expect_ok("store once the compare error is removed", make_req(64'h7008, ACC_STORE, PRIV_S, 0),
              ctx, build_full, 64'h90_0007, SIZE_4K, 0);

    // A word error from a cycle on, set directly and by a read of another word
    mem_set_error_at(leaf, MEM_RESP_SLVERR, 60);
    rsp = ref_translate(make_req(64'h7008, ACC_LOAD, PRIV_S, 0), ctx, build_full, 59, trace);
    check(rsp.fault == FAULT_NONE, "walk before the timed error");
    rsp = ref_translate(make_req(64'h7008, ACC_LOAD, PRIV_S, 0), ctx, build_full, 60, trace);
    check(rsp.fault == FAULT_ACCESS, "walk at the timed error");
    mem_set_error_at(leaf, MEM_RESP_OKAY, 70);
    rsp = ref_translate(make_req(64'h7008, ACC_LOAD, PRIV_S, 0), ctx, build_full, 70, trace);
    check(rsp.fault == FAULT_NONE && mem_error(leaf) == 0, "walk after the timed error ends");
    mem_state_cycles(leaf, 1, 100, changes);
    check(changes.size() == 2 && changes[0] == 60 && changes[1] == 70, "state changes of the leaf");
    mem_arm_error(root, leaf, MEM_RESP_DECERR);
    mem_note_read(leaf, 80);
    check(mem_armed_errors() == 1 && mem_error_at(leaf, 80) == 0, "armed error waits for its word");
    mem_note_read(root + 4, 81);
    check(mem_armed_errors() == 0 && mem_error_at(leaf, 80) == 0 && mem_error_at(leaf, 81
          ) == MEM_RESP_DECERR, "armed error starts at the read");

    // Two stages: the VS-stage update, and the G-stage D update of the VS leaf's page
    mem_clear();
    groot = pt_new_root(PT_SV48X4);
    vsroot = pt_new_guest_root(PT_SV48X4, groot, 0);
    ctx = '{default: 0};
    ctx.vsatp = pt_atp(PT_SV48, vsroot, 1);
    ctx.hgatp = pt_atp(PT_SV48X4, groot, 2);
    ctx.madue = 1;
    ctx.hadue = 1;
    void'(pt_map(PT_SV48X4, groot, 64'h2000_0000, 64'hA_0000_0000, 0, PTE_GSTAGE, 0));
    leaf_gpa = pt_map_guest(
        PT_SV48,
        vsroot,
        PT_SV48X4,
        groot,
        64'h9000,
        64'h2000_0000,
        0,
        PTE_V | PTE_R | PTE_W | PTE_U | PTE_A,
        0
    );
    vs_leaf = pt_gpa_to_pa(PT_SV48X4, groot, leaf_gpa);
    g_leaf = pt_find(PT_SV48X4, groot, leaf_gpa, 0);
    mem_set_compare_error(vs_leaf, MEM_RESP_SLVERR);
    expect_fault("VS store, VS D update gets SLVERR", make_req(64'h9010, ACC_STORE, PRIV_U, 1), ctx,
                 build_full, FAULT_ACCESS, 0, 0);
    mem_set_compare_error(vs_leaf, MEM_RESP_OKAY);
    mem_write(g_leaf, mem_read(g_leaf) & ~PTE_D, 0);
    mem_set_compare_error(g_leaf, MEM_RESP_DECERR);
    expect_fault("VS store, G-stage D update of the PTE's page gets DECERR", make_req(
                 64'h9010, ACC_STORE, PRIV_U, 1), ctx, build_full, FAULT_ACCESS, 0, 0);
    expect_ok("VS load beside the G-stage compare error", make_req(64'h9010, ACC_LOAD, PRIV_U, 1),
              ctx, build_full, 64'hA0_0000, SIZE_4K, 0);
    mem_set_compare_error(g_leaf, MEM_RESP_OKAY);
    expect_ok("VS store once the errors are removed", make_req(64'h9010, ACC_STORE, PRIV_U, 1), ctx,
              build_full, 64'hA0_0000, SIZE_4K, 0);
  endtask

  // Write one PTE of a hand-built table
  function automatic void put_pte(longint unsigned table_base, int index, longint unsigned pa,
                                  longint unsigned bits);
    mem_write(table_base + 8 * index, pt_make_pte(pa, bits), 0);
  endfunction

  function automatic void expect_reads(string name, int count, longint unsigned first,
                                       longint unsigned last);
    check(
        trace.words.size() == count && trace.words[0] == first &&
              trace.words[trace.words.size()-1] == last,
        $sformatf(
        "%s: %0d reads, first %h, last %h",
        name,
        trace.words.size(),
        trace.words[0],
        trace.words[trace.words.size()-1]
        ));
  endfunction

  // Sv57 at V=0, tables built by hand
  // VPN[4] is VA[56:48], VPN[3] VA[47:39], VPN[2] VA[38:30], VPN[1] VA[29:21], VPN[0] VA[20:12].
  task automatic sv57_single();
    ref_ctx_t ctx = '{default: 0};
    ref_build_t no_hyp = '{hyp_en: 0, svadu_en: 1, svnapot_en: 1};
    longint unsigned root = 64'h8000_0000;
    longint unsigned level3 = 64'h8000_1000;
    longint unsigned level2 = 64'h8000_2000;
    longint unsigned level1 = 64'h8000_3000;
    longint unsigned level0 = 64'h8000_4000;
    ref_req_t req_4k = make_req(64'h00AB_E181_423F_F678, ACC_LOAD, PRIV_S, 0);
    ref_req_t req_256t = make_req(64'h00AC_1234_5678_9ABC, ACC_LOAD, PRIV_S, 0);
    ref_req_t req_top = make_req(64'hFFFF_FFFF_FFFF_F010, ACC_LOAD, PRIV_S, 0);
    ref_req_t req_zero = make_req(64'h10, ACC_LOAD, PRIV_S, 0);
    $display("tb_ref_model: Sv57 cases");

    mem_clear();
    ctx.satp   = (64'd10 << 60) | (64'd9 << 44) | (root >> 12);
    ctx.madue  = 1;
    ctx.mpbmte = 1;

    // Walk of five levels to a 4 KiB leaf: indexes 0x0AB, 0x1C3, 5, 0x11, 0x1FF
    put_pte(root, 'h0AB, level3, PTE_V);
    put_pte(level3, 'h1C3, level2, PTE_V);
    put_pte(level2, 5, level1, PTE_V);
    put_pte(level1, 'h11, level0, PTE_V);
    put_pte(level0, 'h1FF, 64'h12_3456_7000, PTE_LEAF_RWX);
    expect_ok("Sv57 4K", req_4k, ctx, build_full, 64'h123_4567, SIZE_4K, 0);
    expect_reads("Sv57 4K walk", 5, root + 8 * 'h0AB, level0 + 8 * 'h1FF);
    expect_ok("Sv57 without HYP_EN", req_4k, ctx, no_hyp, 64'h123_4567, SIZE_4K, 0);
    expect_ok("Sv57 with vsatp and hgatp set at V=0", req_4k,
              '{satp: ctx.satp, vsatp: 64'h1, hgatp: 64'h1, madue: 1, mpbmte: 1, default: 0},
              build_full, 64'h123_4567, SIZE_4K, 0);

    // 64 KiB NAPOT leaf at index 0x105
    put_pte(level0, 'h105, 64'h12_3450_8000, PTE_LEAF_RWX | PTE_N);
    expect_ok("Sv57 64K NAPOT", make_req(64'h00AB_E181_4230_5ABC, ACC_LOAD, PRIV_S, 0), ctx,
              build_full, 64'h123_4505, SIZE_64K, 0);
    put_pte(level0, 'h106, level0, PTE_V);
    expect_fault("Sv57 pointer at level 0", make_req(64'h00AB_E181_4230_6000, ACC_LOAD, PRIV_S, 0),
                 ctx, build_full, FAULT_PAGE, 0, 0);

    // 2 MiB leaves at level 1
    put_pte(level1, 'h12, 64'h40_0020_0000, PTE_LEAF_RWX);
    expect_ok("Sv57 2M", make_req(64'h00AB_E181_4241_2345, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h400_0212, SIZE_2M, 0);
    put_pte(level1, 'h13, 64'h40_0020_1000, PTE_LEAF_RWX);
    expect_fault("Sv57 misaligned 2M", make_req(64'h00AB_E181_4260_0000, ACC_LOAD, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);

    // 1 GiB leaves at level 2
    put_pte(level2, 6, 64'h80_4000_0000, PTE_LEAF_RWX);
    expect_ok("Sv57 1G", make_req(64'h00AB_E181_9234_5678, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h805_2345, SIZE_1G, 0);
    put_pte(level2, 7, 64'h80_4020_0000, PTE_LEAF_RWX);
    expect_fault("Sv57 misaligned 1G", make_req(64'h00AB_E181_C000_0000, ACC_LOAD, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);

    // 512 GiB leaves at level 3
    put_pte(level3, 'h1C4, 64'h1000_0000_0000, PTE_LEAF_RWX);
    expect_ok("Sv57 512G", make_req(64'h00AB_E212_3456_789A, ACC_LOAD, PRIV_S, 0), ctx, build_full,
              64'h1_0123_4567, SIZE_512G, 0);
    put_pte(level3, 'h1C5, 64'h1000_4000_0000, PTE_LEAF_RWX);
    expect_fault("Sv57 misaligned 512G", make_req(64'h00AB_E280_0000_0000, ACC_LOAD, PRIV_S, 0),
                 ctx, build_full, FAULT_PAGE, 0, 0);

    // 256 TiB leaves at level 4, aligned when PPN[35:0] is zero
    put_pte(root, 'h0AC, 64'h00A0_0000_0000_0000, PTE_LEAF_RWX);
    expect_ok("Sv57 256T", req_256t, ctx, build_full, 64'hA01_2345_6789, SIZE_256T, 0);
    expect_reads("Sv57 256T walk", 1, root + 8 * 'h0AC, root + 8 * 'h0AC);
    put_pte(root, 'h0AD, 64'h00A0_8000_0000_0000, PTE_LEAF_RWX);
    expect_fault("Sv57 256T with PPN bit 35", make_req(64'h00AD_0000_0000_0000, ACC_LOAD, PRIV_S, 0
                 ), ctx, build_full, FAULT_PAGE, 0, 0);
    put_pte(root, 'h0AE, 64'h00A0_0000_0000_1000, PTE_LEAF_RWX);
    expect_fault("Sv57 256T with PPN bit 0", make_req(64'h00AE_0000_0000_0000, ACC_LOAD, PRIV_S, 0),
                 ctx, build_full, FAULT_PAGE, 0, 0);
    put_pte(root, 'h0AF, 64'h00A0_0000_0000_0000, PTE_LEAF_RWX | PTE_N);
    expect_fault("Sv57 256T with N", make_req(64'h00AF_0000_0000_0000, ACC_LOAD, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);

    // A and D update of a 256 TiB leaf
    put_pte(root, 'h0B0, 64'h00C0_0000_0000_0000, PTE_V | PTE_R | PTE_W);
    expect_ok("Sv57 256T store, A and D set by update", make_req(
              64'h00B0_0000_0000_0040, ACC_STORE, PRIV_S, 0), ctx, build_full, 64'hC00_0000_0000,
              SIZE_256T, 0);
    check(
        trace.update_addr.size() == 1 && trace.update_addr[0] == root + 8 * 'h0B0 &&
              trace.update_swap[0] == pt_make_pte(
        64'h00C0_0000_0000_0000, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D),
        "Sv57 256T update word and value");

    // Canonical rule: VA[63:57] equal to VA[56]
    put_pte(root, 'h1FF, 64'h00B0_0000_0000_0000, PTE_LEAF_RWX);
    expect_ok("Sv57 top of the upper half", req_top, ctx, build_full, 64'hB0F_FFFF_FFFF, SIZE_256T,
              0);
    expect_fault("Sv57 bit 56 set alone", make_req(64'h0100_0000_0000_0000, ACC_LOAD, PRIV_S, 0),
                 ctx, build_full, FAULT_PAGE, 0, 0);
    check(trace.local_answer && trace.words.size() == 0, "Sv57 non-canonical answered locally");
    expect_fault("Sv57 bit 56 clear under ones", make_req(
                 64'hFE00_0000_0000_0000, ACC_FETCH, PRIV_S, 0), ctx, build_full, FAULT_PAGE, 0, 0);
    expect_fault("Sv57 bit 63 alone", make_req(64'h8000_0000_0000_0000, ACC_STORE, PRIV_S, 0), ctx,
                 build_full, FAULT_PAGE, 0, 0);
    expect_fault("Sv57 walks a VA that Sv48 calls non-canonical", make_req(
                 64'h0000_8000_0000_0000, ACC_LOAD, PRIV_S, 0), ctx, build_full, FAULT_PAGE, 0, 0);
    check(!trace.local_answer && trace.words.size() == 1 && trace.words[0] == root,
          "Sv57 walk of VA 0x0000_8000_0000_0000 reads root index 0");

    // Fences at 256 TiB and across the top page
    put_pte(root, 0, 64'h00D0_0000_0000_0000, PTE_LEAF_RWX);
    check(covers(make_fence(FENCE_SFENCE, 64'h00AC_FFFF_FFFF_F000, 0, 1, 9, 0, 0, 0), req_256t, ctx
          ), "SFENCE at the last page of a 256T page covers it");
    check(!covers(make_fence(FENCE_SFENCE, 64'h00AD_0000_0000_0000, 0, 1, 9, 0, 0, 0), req_256t, ctx
          ), "SFENCE at the next 256T page does not cover");
    check(covers(make_fence(FENCE_SFENCE, 64'hFFFF_FFFF_FFFF_F000, 0, 1, 9, 0, 0, 0), req_top, ctx),
          "SFENCE of the top page covers it");
    check(!covers(make_fence(FENCE_SFENCE, 64'hFFFF_FFFF_FFFF_F000, 0, 1, 9, 0, 0, 0), req_zero, ctx
          ), "SFENCE of the top page alone does not cover page 0");
    check(covers(make_fence(FENCE_SFENCE, 64'hFFFF_FFFF_FFFF_F000, 0, 2, 9, 0, 0, 0), req_zero, ctx
          ), "SFENCE of two pages from the top page goes on at page 0");
    check(!covers(make_fence(FENCE_SFENCE, 64'hFFFF_FFFF_FFFF_E000, 0, 2, 9, 0, 0, 0), req_zero, ctx
          ), "SFENCE of the two top pages stops short of page 0");

    // Modes beyond Sv57
    ctx.satp = (64'd11 << 60) | (root >> 12);
    expect_fault("satp mode 11", req_4k, ctx, build_full, FAULT_ACCESS, 0, 0);
  endtask

  // Sv57x4 at V=1, tables built by hand
  // The G-stage root index is GPA[58:48], eleven bits, in a 16 KiB root.
  task automatic sv57x4();
    ref_ctx_t ctx = '{default: 0};
    longint unsigned groot = 64'h8000_0000;
    longint unsigned g3 = 64'h8000_4000;
    longint unsigned g2 = 64'h8000_5000;
    longint unsigned g1 = 64'h8000_6000;
    longint unsigned g0 = 64'h8000_7000;
    longint unsigned low3 = 64'h8000_8000;
    longint unsigned low2 = 64'h8000_9000;
    longint unsigned vs_table_gpa[5] = '{
        64'h0_0000_1000,
        64'h0_4000_1000,
        64'h0_8000_1000,
        64'h0_C000_1000,
        64'h1_0000_1000
    };
    longint unsigned vs_pte_gpa[5] = '{
        64'h0_0000_1018,
        64'h0_4000_1020,
        64'h0_8000_1028,
        64'h0_C000_1030,
        64'h1_0000_1038
    };
    ref_req_t req_g256t = make_req(64'h07FF_1234_5678_9ABC, ACC_LOAD, PRIV_U, 1);
    ref_req_t req_nested = make_req(64'h0003_0201_40C0_789A, ACC_LOAD, PRIV_S, 1);
    ref_req_t req_both256t = make_req(64'h0011_1234_5678_9ABC, ACC_LOAD, PRIV_S, 1);
    longint unsigned saved;
    $display("tb_ref_model: Sv57x4 cases");

    mem_clear();
    ctx.hgatp  = (64'd10 << 60) | (64'd4 << 44) | (groot >> 12);
    ctx.madue  = 1;
    ctx.hadue  = 1;
    ctx.mpbmte = 1;
    ctx.hpbmte = 1;

    // G stage alone: a 256 TiB leaf at root index 0x7FF, the last of the 16 KiB root
    put_pte(groot, 'h7FF, 64'h00D0_0000_0000_0000, PTE_GSTAGE);
    expect_ok("Sv57x4 alone, 256T", req_g256t, ctx, build_full, 64'hD01_2345_6789, SIZE_256T, 0);
    expect_reads("Sv57x4 root index 0x7FF", 1, groot + 64'h3FF8, groot + 64'h3FF8);
    check(covers(make_fence(FENCE_HGVMA, 64'h07FF_0000_0000_0000, 0, 1, 0, 0, 4, 0), req_g256t, ctx
          ), "HFENCE.GVMA at another page of a 256T G-stage leaf covers it");
    check(!covers(make_fence(FENCE_HGVMA, 64'h07FE_FFFF_FFFF_F000, 0, 1, 0, 0, 4, 0), req_g256t, ctx
          ), "HFENCE.GVMA below a 256T G-stage leaf does not cover");

    // G stage alone: five levels to a 4 KiB leaf, indexes 0x400, 1, 2, 3, 4
    put_pte(groot, 'h400, g3, PTE_V);
    put_pte(g3, 1, g2, PTE_V);
    put_pte(g2, 2, g1, PTE_V);
    put_pte(g1, 3, g0, PTE_V);
    put_pte(g0, 4, 64'h9_8765_4000, PTE_GSTAGE);
    expect_ok("Sv57x4 alone, 4K", make_req(64'h0400_0080_8060_4567, ACC_STORE, PRIV_S, 1), ctx,
              build_full, 64'h98_7654, SIZE_4K, 0);
    expect_reads("Sv57x4 4K walk", 5, groot + 8 * 'h400, g0 + 8 * 4);

    // Misaligned G-stage leaves at levels 4 and 3
    put_pte(groot, 'h401, 64'h00D0_0000_0000_1000, PTE_GSTAGE);
    expect_fault("Sv57x4 misaligned 256T", make_req(64'h0401_0000_0000_0010, ACC_LOAD, PRIV_U, 1),
                 ctx, build_full, FAULT_GUEST, 64'h0401_0000_0000_0010, 0);
    put_pte(g3, 2, 64'h1000_0000_1000, PTE_GSTAGE);
    expect_fault("Sv57x4 misaligned 512G", make_req(64'h0400_0100_0000_0020, ACC_FETCH, PRIV_U, 1),
                 ctx, build_full, FAULT_GUEST, 64'h0400_0100_0000_0020, 0);

    // Guest-physical addresses with bits 63:59 set, reported whole
    expect_fault("Sv57x4 alone, GPA bit 59", make_req(64'h0800_0000_0000_3000, ACC_LOAD, PRIV_U, 1),
                 ctx, build_full, FAULT_GUEST, 64'h0800_0000_0000_3000, 0);
    check(trace.local_answer && trace.words.size() == 0, "Sv57x4 GPA bit 59 answered locally");
    expect_fault("Sv57x4 alone, GPA bits 63:59", make_req(
                 64'hF800_0000_0000_0010, ACC_STORE, PRIV_U, 1), ctx, build_full, FAULT_GUEST,
                 64'hF800_0000_0000_0010, 0);

    // Nested: G-stage 1 GiB leaves map GPA k GiB to PA 0x40_0000_0000 + k GiB for k = 0 to 5
    put_pte(groot, 0, low3, PTE_V);
    put_pte(low3, 0, low2, PTE_V);
    for (int k = 0; k < 6; k++) put_pte(low2, k, 64'h40_0000_0000 + 64'h4000_0000 * k, PTE_GSTAGE);

    // VS tables one per GiB: root at GPA 0x1000, indexes 3, 4, 5, 6, 7
    ctx.vsatp = (64'd10 << 60) | (64'd6 << 44) | (vs_table_gpa[0] >> 12);
    for (int level = 4; level > 0; level--)
      mem_write(64'h40_0000_0000 + vs_pte_gpa[4-level], pt_make_pte(vs_table_gpa[5-level], PTE_V),
                0);
    mem_write(64'h40_0000_0000 + vs_pte_gpa[4], pt_make_pte(64'h1_4000_3000, PTE_LEAF_RWX), 0);
    expect_ok("Sv57 over Sv57x4, 4K", req_nested, ctx, build_full, 64'h414_0003, SIZE_4K, 0);
    expect_reads("Sv57 over Sv57x4, 4K walk", 23, groot, low2 + 8 * 5);
    check(trace.words[3] == 64'h40_0000_1018 && trace.words[19] == 64'h41_0000_1038,
          "Sv57 over Sv57x4 reads the VS root and leaf PTEs at their host addresses");

    // G-stage fault on each of the five VS-stage PTE reads
    for (int i = 0; i < 5; i++) begin
      saved = mem_read(low2 + 8 * i);
      mem_write(low2 + 8 * i, 0, 0);
      expect_fault($sformatf("Sv57 over Sv57x4, G fault on VS read %0d", i), req_nested, ctx,
                   build_full, FAULT_GUEST, vs_pte_gpa[i], 1);
      mem_write(low2 + 8 * i, saved, 0);
    end
    saved = mem_read(low2 + 8 * 5);
    mem_write(low2 + 8 * 5, pt_make_pte(64'h41_4000_0000, PTE_V | PTE_R | PTE_U | PTE_A), 0);
    expect_fault("Sv57 over Sv57x4, G fault on the access", make_req(
                 64'h0003_0201_40C0_789A, ACC_STORE, PRIV_S, 1), ctx, build_full, FAULT_GUEST,
                 64'h1_4000_389A, 0);
    mem_write(low2 + 8 * 5, saved, 0);

    // VS leaves of 256 TiB and 512 GiB over G-stage leaves of 1 GiB and 256 TiB
    put_pte(groot, 2, 64'h00E0_0000_0000_0000, PTE_GSTAGE);
    mem_write(64'h40_0000_1000 + 8 * 'h10, pt_make_pte(64'h0, PTE_LEAF_RWX), 0);
    expect_ok("VS 256T over G 1G", make_req(64'h0010_0001_4000_2345, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'h414_0002, SIZE_1G, 0);
    mem_write(64'h40_0000_1000 + 8 * 'h11, pt_make_pte(64'h0002_0000_0000_0000, PTE_LEAF_RWX), 0);
    expect_ok("VS 256T over G 256T", req_both256t, ctx, build_full, 64'hE01_2345_6789, SIZE_256T,
              0);
    check(covers(
          make_fence(FENCE_HVVMA, 64'h0011_FFFF_FFFF_F000, 0, 1, 6, 0, 4, 0), req_both256t, ctx),
          "HFENCE.VVMA at the last page of a VS 256T leaf covers it");
    mem_write(64'h40_4000_1000 + 8 * 5, pt_make_pte(64'h0002_0080_0000_0000, PTE_LEAF_RWX), 0);
    expect_ok("VS 512G over G 256T", make_req(64'h0003_0292_3456_7010, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'hE00_0923_4567, SIZE_512G, 0);
    mem_write(64'h40_0000_1000 + 8 * 'h12, pt_make_pte(64'h0002_0000_0000_1000, PTE_LEAF_RWX), 0);
    expect_fault("VS misaligned 256T", make_req(64'h0012_0000_0000_0000, ACC_LOAD, PRIV_S, 1), ctx,
                 build_full, FAULT_PAGE, 0, 0);

    // VS 256T leaf over a Bare G stage keeps its size
    ctx.hgatp = 0;
    ctx.vsatp = (64'd10 << 60) | (64'h40_0000_1000 >> 12);
    expect_ok("VS 256T over Bare G", make_req(64'h0011_1234_5678_9ABC, ACC_LOAD, PRIV_S, 1), ctx,
              build_full, 64'h21_2345_6789, SIZE_256T, 0);
  endtask

  // Guest-physical addresses above the Sv48x4 and Sv39x4 ranges, reported whole
  task automatic x4_ranges();
    ref_ctx_t ctx = '{default: 0};
    longint unsigned groot = 64'h8000_0000;
    longint unsigned low2 = 64'h8000_4000;
    $display("tb_ref_model: guest-physical range cases");

    // Sv48x4 root index GPA[49:39]; GPA 0 to 1 GiB maps to PA 0x40_0000_0000 by a 1 GiB leaf
    mem_clear();
    ctx.hgatp = (64'd9 << 60) | (64'd4 << 44) | (groot >> 12);
    ctx.vsatp = (64'd9 << 60) | (64'h1000 >> 12);
    put_pte(groot, 0, low2, PTE_V);
    put_pte(low2, 0, 64'h40_0000_0000, PTE_GSTAGE);

    // VS root at GPA 0x1000: index 1 points above 50 bits, index 2 is a leaf there
    mem_write(64'h40_0000_1008, pt_make_pte(64'h0010_0000_0000_0000, PTE_V), 0);
    expect_fault("Sv48x4, VS pointer above the range", make_req(
                 64'h92_0000_5000, ACC_LOAD, PRIV_S, 1), ctx, build_full, FAULT_GUEST,
                 64'h0010_0000_0000_0240, 1);
    mem_write(64'h40_0000_1010, pt_make_pte(64'h0004_0000_0000_0000, PTE_LEAF_RWX), 0);
    expect_fault("Sv48x4, VS 512G leaf above the range", make_req(
                 64'h100_0000_0ABC, ACC_STORE, PRIV_S, 1), ctx, build_full, FAULT_GUEST,
                 64'h0004_0000_0000_0ABC, 0);
    ctx.vsatp = 0;
    expect_fault("Sv48x4 alone, VA bit 50", make_req(64'h0004_0000_0000_1008, ACC_LOAD, PRIV_U, 1),
                 ctx, build_full, FAULT_GUEST, 64'h0004_0000_0000_1008, 0);
    expect_fault("Sv48x4 alone, VA bit 58", make_req(64'h0400_0000_0000_1008, ACC_LOAD, PRIV_U, 1),
                 ctx, build_full, FAULT_GUEST, 64'h0400_0000_0000_1008, 0);

    // Sv39x4 root index GPA[40:30]: GPA 0 to 1 GiB maps by a root leaf
    ctx.hgatp = (64'd8 << 60) | (64'd4 << 44) | (groot >> 12);
    ctx.vsatp = (64'd8 << 60) | (64'h1000 >> 12);
    put_pte(groot, 0, 64'h40_0000_0000, PTE_GSTAGE);
    mem_write(64'h40_0000_1018, pt_make_pte(64'h0000_0200_0000_0000, PTE_V), 0);
    expect_fault("Sv39x4, VS pointer above the range", make_req(64'hC000_0000, ACC_LOAD, PRIV_S, 1),
                 ctx, build_full, FAULT_GUEST, 64'h0000_0200_0000_0000, 1);
  endtask

  initial begin
    single_stage();
    two_stage();
    fence_contract();
    history();
    update_errors();
    sv57_single();
    sv57x4();
    x4_ranges();
    $display("tb_ref_model: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ref_model: failures");
    $finish;
  end

endmodule
