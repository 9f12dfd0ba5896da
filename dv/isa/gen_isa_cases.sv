// Instruction-set cross-check case generator

`include "dz_defs.vh"

module gen_isa_cases;

  import dz_tb_mem_pkg::*;
  import dz_ref_pkg::*;

  // Fixed places in the program's memory map (see link.ld)
  localparam longint unsigned STUB_PA = 64'h8000_1000;
  localparam longint unsigned STUB_VA_S = 64'h1000_0000;
  localparam longint unsigned STUB_VA_U = 64'h1000_1000;
  localparam longint unsigned TABLE_BASE = 64'h8020_0000;
  localparam longint unsigned DATA_BASE = 64'h8100_0000;
  localparam longint unsigned DATA_LIMIT = 64'hC000_0000;
  localparam longint unsigned STUB_GPA = 64'h9000_0000;
  localparam longint unsigned GUEST_TABLE_BASE = 64'h4000_0000;
  localparam longint unsigned GUEST_DATA_BASE = 64'h1_0000_0000;
  localparam longint unsigned VMID = 5;

  // Mapping flags for infrastructure leaves
  localparam longint unsigned LEAF_SRW = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D;

  typedef struct {
    ref_ctx_t ctx;
    bit virt;
    longint unsigned va;
    int unsigned access;
    int unsigned priv;
    bit mprv;
    string name;
  } isa_test_t;

  isa_test_t tests[$];
  longint unsigned next_data = DATA_BASE;
  longint unsigned next_guest_data = GUEST_DATA_BASE;
  longint unsigned root48;
  longint unsigned root39;
  longint unsigned groot48;
  longint unsigned groot39;
  longint unsigned vsroot48;
  longint unsigned vsroot39;
  longint unsigned root57;
  longint unsigned groot57;
  longint unsigned vsroot57;
  ref_build_t build = '{hyp_en: 1, svadu_en: 1, svnapot_en: 1};
  int image_fd;
  int expect_fd;

  function automatic longint unsigned satp_of(pt_mode_e mode);
    return pt_atp(mode, mode == PT_SV39 ? root39 : root48, 0);
  endfunction

  // Take a fresh data page
  function automatic longint unsigned data_page(longint unsigned bytes);
    longint unsigned base = (next_data + bytes - 1) & ~(bytes - 1);
    next_data = base + bytes;
    if (next_data > DATA_LIMIT) $fatal(1, "gen_isa_cases: data region full");
    return base;
  endfunction

  function automatic void add_test(pt_mode_e mode, string name, longint unsigned va,
                                   int unsigned access, int unsigned priv, bit sum, bit mxr,
                                   bit adue, bit pbmte);
    isa_test_t test;
    test.ctx = '{default: 0};
    test.ctx.satp = satp_of(mode);
    test.ctx.sum = sum;
    test.ctx.mxr = mxr;
    test.ctx.madue = adue;
    test.ctx.mpbmte = pbmte;
    test.virt = 0;
    test.va = va;
    test.access = access;
    test.priv = priv;
    test.mprv = 0;
    test.name = name;
    tests.push_back(test);
  endfunction

  // Two-stage helpers

  function automatic pt_mode_e g_mode(bit sv39);
    return sv39 ? PT_SV39X4 : PT_SV48X4;
  endfunction

  function automatic pt_mode_e vs_mode(bit sv39);
    return sv39 ? PT_SV39 : PT_SV48;
  endfunction

  // Context of a guest, every enable set. A henvcfg bit is read-only zero while its menvcfg bit is
  // clear, so the cases never set one without the other.
  function automatic ref_ctx_t guest_ctx(bit sv39, bit vs_bare);
    ref_ctx_t ctx = '{default: 0};
    ctx.hgatp  = pt_atp(g_mode(sv39), sv39 ? groot39 : groot48, VMID);
    ctx.vsatp  = vs_bare ? 0 : pt_atp(vs_mode(sv39), sv39 ? vsroot39 : vsroot48, 3);
    ctx.madue  = 1;
    ctx.mpbmte = 1;
    ctx.hadue  = 1;
    ctx.hpbmte = 1;
    return ctx;
  endfunction

  function automatic longint unsigned guest_page(longint unsigned bytes);
    longint unsigned base = (next_guest_data + bytes - 1) & ~(bytes - 1);
    next_guest_data = base + bytes;
    return base;
  endfunction

  function automatic longint unsigned g_map(bit sv39, longint unsigned gpa, longint unsigned pa,
                                            int level, longint unsigned bits);
    return pt_map(g_mode(sv39), sv39 ? groot39 : groot48, gpa, pa, level, bits, 0);
  endfunction

  function automatic longint unsigned vs_map(bit sv39, longint unsigned va, longint unsigned gpa,
                                             int level, longint unsigned bits);
    return pt_map_guest(
        vs_mode(
            sv39
        ),
        sv39 ? vsroot39 : vsroot48,
        g_mode(
            sv39
        ),
        sv39 ? groot39 : groot48,
        va,
        gpa,
        level,
        bits,
        0
    );
  endfunction

  // Address of the G-stage leaf that backs a guest-physical page
  function automatic longint unsigned g_leaf_of(bit sv39, longint unsigned gpa);
    return pt_find(g_mode(sv39), sv39 ? groot39 : groot48, gpa & ~64'hfff, 0);
  endfunction

  function automatic void add_guest_test(ref_ctx_t ctx, string name, longint unsigned va,
                                         int unsigned access, int unsigned priv);
    isa_test_t test;
    test.ctx = ctx;
    test.virt = 1;
    test.va = va;
    test.access = access;
    test.priv = priv;
    test.mprv = 0;
    test.name = name;
    tests.push_back(test);
  endfunction

  // Map va through a fresh guest page and a fresh host page, then add one access
  function automatic void guest_test(bit sv39, ref_ctx_t ctx, string name, longint unsigned va,
                                     longint unsigned vs_bits, longint unsigned g_bits,
                                     int unsigned access, int unsigned priv);
    longint unsigned gpa = guest_page(64'h1000);
    void'(vs_map(sv39, va & ~64'hfff, gpa, 0, vs_bits));
    void'(g_map(sv39, gpa, data_page(64'h1000), 0, g_bits));
    add_guest_test(ctx, name, va, access, priv);
  endfunction

  // Two-stage cases for one pair of formats
  function automatic void guest_cases(bit sv39);
    string tag = sv39 ? "Sv39 over Sv39x4" : "Sv48 over Sv48x4";
    longint unsigned region = sv39 ? 64'h4000_0000 : 64'h30_0000_0000;
    longint unsigned far = sv39 ? 64'h3F_0000_0000 : 64'h7000_0000_0000;
    longint unsigned own = region + 64'h4000_0000;
    ref_ctx_t ctx = guest_ctx(sv39, 0);
    ref_ctx_t variant;
    longint unsigned gpa;
    longint unsigned pa;
    longint unsigned leaf_gpa;
    longint unsigned g_leaf;

    // Stubs through both stages, and for the G stage alone
    void'(vs_map(sv39, STUB_VA_S, STUB_GPA, 0, PTE_V | PTE_R | PTE_X | PTE_A));
    void'(vs_map(sv39, STUB_VA_U, STUB_GPA, 0, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A));
    void'(g_map(sv39, STUB_GPA, STUB_PA, 0, PTE_GSTAGE));
    void'(g_map(sv39, STUB_VA_S, STUB_PA, 0, PTE_GSTAGE));
    void'(g_map(sv39, STUB_VA_U, STUB_PA, 0, PTE_GSTAGE));

    // Permissions of both stages
    guest_test(sv39, ctx, {tag, " VS load"}, region + 64'h0_0008, LEAF_SRW, PTE_GSTAGE, ACC_LOAD,
               PRIV_S);
    guest_test(sv39, ctx, {tag, " VU store"}, region + 64'h1_0010, LEAF_SRW | PTE_U, PTE_GSTAGE,
               ACC_STORE, PRIV_U);
    guest_test(sv39, ctx, {tag, " VS fetch"}, region + 64'h2_0018, PTE_V | PTE_X | PTE_A,
               PTE_GSTAGE, ACC_FETCH, PRIV_S);
    guest_test(sv39, ctx, {tag, " VU AMO"}, region + 64'h3_0020, LEAF_SRW | PTE_U, PTE_GSTAGE,
               ACC_AMO, PRIV_U);
    guest_test(sv39, ctx, {tag, " G leaf without U"}, region + 64'h4_0028, LEAF_SRW, LEAF_SRW,
               ACC_LOAD, PRIV_S);
    guest_test(sv39, ctx, {tag, " store to G read-only"}, region + 64'h5_0030, LEAF_SRW,
               PTE_V | PTE_R | PTE_U | PTE_A | PTE_D, ACC_STORE, PRIV_S);
    guest_test(sv39, ctx, {tag, " load of G X-only, no MXR"}, region + 64'h6_0038, LEAF_SRW,
               PTE_V | PTE_X | PTE_U | PTE_A | PTE_D, ACC_LOAD, PRIV_S);
    variant = ctx;
    variant.mxr = 1;
    guest_test(sv39, variant, {tag, " load of G X-only, sstatus.MXR"}, region + 64'h7_0040,
               LEAF_SRW, PTE_V | PTE_X | PTE_U | PTE_A | PTE_D, ACC_LOAD, PRIV_S);
    variant = ctx;
    variant.vmxr = 1;
    guest_test(sv39, variant, {tag, " load of G X-only, vsstatus.MXR"}, region + 64'h8_0048,
               LEAF_SRW, PTE_V | PTE_X | PTE_U | PTE_A | PTE_D, ACC_LOAD, PRIV_S);
    guest_test(sv39, variant, {tag, " load of VS X-only, vsstatus.MXR"}, region + 64'h9_0050,
               PTE_V | PTE_X | PTE_A, PTE_GSTAGE, ACC_LOAD, PRIV_S);
    variant = ctx;
    variant.mxr = 1;
    guest_test(sv39, variant, {tag, " load of VS X-only, sstatus.MXR"}, region + 64'hA_0058,
               PTE_V | PTE_X | PTE_A, PTE_GSTAGE, ACC_LOAD, PRIV_S);
    guest_test(sv39, ctx, {tag, " VS load of U page, vsstatus.SUM=0"}, region + 64'hB_0060,
               LEAF_SRW | PTE_U, PTE_GSTAGE, ACC_LOAD, PRIV_S);
    variant = ctx;
    variant.sum = 1;
    guest_test(sv39, variant, {tag, " VS load of U page, sstatus.SUM only"}, region + 64'hC_0068,
               LEAF_SRW | PTE_U, PTE_GSTAGE, ACC_LOAD, PRIV_S);
    variant = ctx;
    variant.vsum = 1;
    guest_test(sv39, variant, {tag, " VS load of U page, vsstatus.SUM=1"}, region + 64'hD_0070,
               LEAF_SRW | PTE_U, PTE_GSTAGE, ACC_LOAD, PRIV_S);

    // A, D and PBMT of both stages
    variant = ctx;
    variant.hadue = 0;
    guest_test(sv39, variant, {tag, " VS A clear, henvcfg.ADUE=0"}, region + 64'hE_0078,
               PTE_V | PTE_R | PTE_W, PTE_GSTAGE, ACC_LOAD, PRIV_S);
    guest_test(sv39, ctx, {tag, " VS A and D clear store, ADUE=1"}, region + 64'hF_0080,
               PTE_V | PTE_R | PTE_W, PTE_GSTAGE, ACC_STORE, PRIV_S);
    variant = ctx;
    variant.madue = 0;
    variant.hadue = 0;
    guest_test(sv39, variant, {tag, " G A clear, menvcfg.ADUE=0"}, region + 64'h10_0088, LEAF_SRW,
               PTE_V | PTE_R | PTE_W | PTE_U, ACC_LOAD, PRIV_S);
    guest_test(sv39, variant, {tag, " G D clear store, menvcfg.ADUE=0"}, region + 64'h11_0090,
               LEAF_SRW, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A, ACC_STORE, PRIV_S);
    guest_test(sv39, ctx, {tag, " G A and D clear AMO, ADUE=1"}, region + 64'h12_0098, LEAF_SRW,
               PTE_V | PTE_R | PTE_W | PTE_U, ACC_AMO, PRIV_S);
    variant = ctx;
    variant.hpbmte = 0;
    guest_test(sv39, variant, {tag, " VS PBMT NC, henvcfg.PBMTE=0"}, region + 64'h13_00A0,
               LEAF_SRW | PTE_PBMT_NC, PTE_GSTAGE, ACC_LOAD, PRIV_S);
    variant = ctx;
    variant.mpbmte = 0;
    variant.hpbmte = 0;
    guest_test(sv39, variant, {tag, " G PBMT IO, menvcfg.PBMTE=0"}, region + 64'h14_00A8, LEAF_SRW,
               PTE_GSTAGE | PTE_PBMT_IO, ACC_LOAD, PRIV_S);
    guest_test(sv39, ctx, {tag, " both PBMT set"}, region + 64'h15_00B0, LEAF_SRW | PTE_PBMT_NC,
               PTE_GSTAGE | PTE_PBMT_IO, ACC_LOAD, PRIV_S);

    // Guest-physical address not mapped
    void'(vs_map(sv39, region + 64'h16_0000, guest_page(64'h1000), 0, LEAF_SRW));
    add_guest_test(ctx, {tag, " GPA not mapped"}, region + 64'h16_0AB8, ACC_STORE, PRIV_S);

    // Superpage combinations
    gpa = guest_page(64'h20_0000);
    pa  = data_page(64'h20_0000);
    void'(vs_map(sv39, region + 64'h20_0000, gpa, 1, LEAF_SRW));
    void'(g_map(sv39, gpa + 64'h3000, pa + 64'h5000, 0, PTE_GSTAGE));
    add_guest_test(ctx, {tag, " VS 2M over G 4K"}, region + 64'h20_3450, ACC_LOAD, PRIV_S);
    gpa = guest_page(64'h20_0000);
    void'(vs_map(sv39, region + 64'h40_0000, gpa + 64'h7000, 0, LEAF_SRW));
    void'(g_map(sv39, gpa, pa, 1, PTE_GSTAGE));
    add_guest_test(ctx, {tag, " VS 4K over G 2M"}, region + 64'h40_0128, ACC_LOAD, PRIV_S);
    gpa = guest_page(64'h20_0000);
    void'(vs_map(sv39, region + 64'h60_0000, gpa, 0, LEAF_SRW));
    void'(g_map(sv39, gpa, pa + 64'h1000, 1, PTE_GSTAGE));
    add_guest_test(ctx, {tag, " misaligned G 2M"}, region + 64'h60_0130, ACC_LOAD, PRIV_S);
    gpa = guest_page(64'h1_0000);
    void'(vs_map(sv39, region + 64'h80_0000, gpa + 64'h4000, 0, LEAF_SRW));
    void'(pt_map_napot(
        g_mode(sv39), sv39 ? groot39 : groot48, gpa, data_page(64'h1_0000), PTE_GSTAGE, 0
    ));
    add_guest_test(ctx, {tag, " VS 4K over G 64K NAPOT"}, region + 64'h80_0E38, ACC_LOAD, PRIV_S);

    // G-stage fault on the read of a VS-stage PTE, in a 2 MiB region of its own
    leaf_gpa = vs_map(sv39, own + 64'h20_0000, guest_page(64'h1000), 0, LEAF_SRW);
    mem_write(g_leaf_of(sv39, leaf_gpa), 0, 0);
    add_guest_test(ctx, {tag, " G fault on the VS leaf read"}, own + 64'h20_0010, ACC_LOAD, PRIV_S);

    // VS-stage A update as an implicit store
    gpa = guest_page(64'h1000);
    leaf_gpa = vs_map(sv39, own + 64'h40_0000, gpa, 0, PTE_V | PTE_R | PTE_W);
    void'(g_map(sv39, gpa, data_page(64'h1000), 0, PTE_GSTAGE));
    g_leaf = g_leaf_of(sv39, leaf_gpa);
    mem_write(g_leaf, mem_read(g_leaf) & ~PTE_W, 0);
    add_guest_test(ctx, {tag, " VS A update, G page read-only"}, own + 64'h40_0018, ACC_LOAD,
                   PRIV_S);
    gpa = guest_page(64'h1000);
    leaf_gpa = vs_map(sv39, own + 64'h60_0000, gpa, 0, PTE_V | PTE_R | PTE_W | PTE_A);
    void'(g_map(sv39, gpa, data_page(64'h1000), 0, PTE_GSTAGE));
    g_leaf = g_leaf_of(sv39, leaf_gpa);
    mem_write(g_leaf, mem_read(g_leaf) & ~PTE_D, 0);
    variant = ctx;
    variant.hadue = 0;
    add_guest_test(variant, {tag, " VS D clear, henvcfg.ADUE=0"}, own + 64'h60_0020, ACC_STORE,
                   PRIV_S);
    gpa = guest_page(64'h1000);
    leaf_gpa = vs_map(sv39, own + 64'h80_0000, gpa, 0, PTE_V | PTE_R | PTE_W | PTE_A);
    void'(g_map(sv39, gpa, data_page(64'h1000), 0, PTE_GSTAGE));
    g_leaf = g_leaf_of(sv39, leaf_gpa);
    mem_write(g_leaf, mem_read(g_leaf) & ~PTE_D, 0);
    add_guest_test(ctx, {tag, " VS D update, G D set first"}, own + 64'h80_0028, ACC_STORE, PRIV_S);

    // G stage alone
    variant = guest_ctx(sv39, 1);
    gpa = guest_page(64'h1000);
    void'(g_map(sv39, gpa, data_page(64'h1000), 0, PTE_GSTAGE));
    add_guest_test(variant, {tag, " G stage alone"}, gpa + 64'h7F8, ACC_LOAD, PRIV_U);
    add_guest_test(variant, {tag, " G stage alone, GPA out of range"},
                   sv39 ? 64'h200_0000_1008 : 64'h4_0000_0000_1008, ACC_LOAD, PRIV_U);

    // VS leaf whose GPA is out of range
    void'(vs_map(
        sv39, region + 64'hA0_0000, sv39 ? 64'h400_0000_0000 : 64'h8_0000_0000_0000, 0, LEAF_SRW
    ));
    add_guest_test(ctx, {tag, " VS leaf GPA out of range"}, region + 64'hA0_0238, ACC_LOAD, PRIV_S);

    // Addresses far above the range, reported whole
    add_guest_test(variant_bare(sv39), {tag, " G stage alone, GPA bit 57"}, 64'h0200_0000_0000_1008,
                   ACC_LOAD, PRIV_U);
    add_guest_test(variant_bare(sv39), {tag, " G stage alone, GPA bit 63"}, 64'h8000_0000_0000_1010,
                   ACC_STORE, PRIV_U);
    pt_guest_write(g_mode(sv39), sv39 ? groot39 : groot48,
                   (sv39 ? vsroot39 : vsroot48) + 8 * pt_index(vs_mode(sv39), far, sv39 ? 2 : 3),
                   pt_make_pte(sv39 ? 64'h200_0000_0000 : 64'h10_0000_0000_0000, PTE_V), 0);
    add_guest_test(ctx, {tag, " VS pointer above the range"}, far + 64'h1008, ACC_LOAD, PRIV_S);
  endfunction

  function automatic ref_ctx_t variant_bare(bit sv39);
    return guest_ctx(sv39, 1);
  endfunction

  // Map a 4 KiB page to a fresh data page and add one access to it
  function automatic void page_test(pt_mode_e mode, string name, longint unsigned va,
                                    longint unsigned bits, int unsigned access, int unsigned priv,
                                    bit sum, bit mxr, bit adue, bit pbmte);
    void'(pt_map(
        mode, mode == PT_SV39 ? root39 : root48, va & ~64'hfff, data_page(64'h1000), 0, bits, 0
    ));
    add_test(mode, name, va, access, priv, sum, mxr, adue, pbmte);
  endfunction

  // Build both page tables and the case list
  function automatic void build_cases();
    longint unsigned pa;
    longint unsigned pte_addr;
    pt_mode_e modes[2] = '{PT_SV48, PT_SV39};

    mem_clear();
    pt_alloc_init(TABLE_BASE, GUEST_TABLE_BASE);
    root48   = pt_new_root(PT_SV48);
    root39   = pt_new_root(PT_SV39);
    groot48  = pt_new_root(PT_SV48X4);
    groot39  = pt_new_root(PT_SV39X4);
    vsroot48 = pt_new_guest_root(PT_SV48X4, groot48, 0);
    vsroot39 = pt_new_guest_root(PT_SV39X4, groot39, 0);

    foreach (modes[m]) begin
      pt_mode_e mode = modes[m];
      longint unsigned root = mode == PT_SV39 ? root39 : root48;
      longint unsigned region = mode == PT_SV39 ? 64'h4000_0000 : 64'h30_0000_0000;
      string tag = mode == PT_SV39 ? "Sv39" : "Sv48";

      // Stubs for S and U
      void'(pt_map(mode, root, STUB_VA_S, STUB_PA, 0, PTE_V | PTE_R | PTE_X | PTE_A, 0));
      void'(pt_map(mode, root, STUB_VA_U, STUB_PA, 0, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A, 0));

      // Permissions
      page_test(mode, {tag, " S load"}, region + 64'h0_0008, LEAF_SRW, ACC_LOAD, PRIV_S, 0, 0, 0,
                0);
      page_test(mode, {tag, " S store"}, region + 64'h1_0010, LEAF_SRW, ACC_STORE, PRIV_S, 0, 0, 0,
                0);
      page_test(mode, {tag, " S AMO"}, region + 64'h2_0018, LEAF_SRW, ACC_AMO, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " U load of U page"}, region + 64'h3_0020, LEAF_SRW | PTE_U, ACC_LOAD,
                PRIV_U, 0, 0, 0, 0);
      page_test(mode, {tag, " S load of U page, SUM=0"}, region + 64'h4_0028, LEAF_SRW | PTE_U,
                ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " S load of U page, SUM=1"}, region + 64'h5_0030, LEAF_SRW | PTE_U,
                ACC_LOAD, PRIV_S, 1, 0, 0, 0);
      page_test(mode, {tag, " S fetch of U page, SUM=1"}, region + 64'h6_0038,
                LEAF_SRW | PTE_X | PTE_U, ACC_FETCH, PRIV_S, 1, 0, 0, 0);
      page_test(mode, {tag, " U store to S page"}, region + 64'h7_0040, LEAF_SRW, ACC_STORE, PRIV_U,
                0, 0, 0, 0);
      page_test(mode, {tag, " X-only load, MXR=0"}, region + 64'h8_0048,
                PTE_V | PTE_X | PTE_A | PTE_D, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " X-only load, MXR=1"}, region + 64'h9_0050,
                PTE_V | PTE_X | PTE_A | PTE_D, ACC_LOAD, PRIV_S, 0, 1, 0, 0);
      page_test(mode, {tag, " X-only fetch"}, region + 64'hA_0058, PTE_V | PTE_X | PTE_A | PTE_D,
                ACC_FETCH, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " U fetch"}, region + 64'hB_0060, PTE_V | PTE_X | PTE_U | PTE_A,
                ACC_FETCH, PRIV_U, 0, 0, 0, 0);
      page_test(mode, {tag, " store to read-only page"}, region + 64'hC_0068,
                PTE_V | PTE_R | PTE_A | PTE_D, ACC_STORE, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " AMO to read-only page"}, region + 64'hD_0070,
                PTE_V | PTE_R | PTE_A | PTE_D, ACC_AMO, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " W without R"}, region + 64'hE_0078, PTE_V | PTE_W | PTE_A | PTE_D,
                ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " invalid leaf"}, region + 64'hF_0080, PTE_R | PTE_W | PTE_A | PTE_D,
                ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " pointer at level 0"}, region + 64'h10_0088, PTE_V, ACC_LOAD, PRIV_S,
                0, 0, 0, 0);

      // A and D
      page_test(mode, {tag, " A clear, ADUE=0"}, region + 64'h11_0090, PTE_V | PTE_R | PTE_W,
                ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " A clear, ADUE=1"}, region + 64'h12_0098, PTE_V | PTE_R | PTE_W,
                ACC_LOAD, PRIV_S, 0, 0, 1, 0);
      page_test(mode, {tag, " D clear store, ADUE=0"}, region + 64'h13_00A0,
                PTE_V | PTE_R | PTE_W | PTE_A, ACC_STORE, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " D clear load, ADUE=0"}, region + 64'h14_00A8,
                PTE_V | PTE_R | PTE_W | PTE_A, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " D clear AMO, ADUE=1"}, region + 64'h15_00B0,
                PTE_V | PTE_R | PTE_W | PTE_A, ACC_AMO, PRIV_S, 0, 0, 1, 0);

      // Reserved encodings and PBMT
      page_test(mode, {tag, " reserved bit 54"}, region + 64'h16_00B8, LEAF_SRW | (64'h1 << 54),
                ACC_LOAD, PRIV_S, 0, 0, 0, 1);
      page_test(mode, {tag, " PBMT 3"}, region + 64'h17_00C0, LEAF_SRW | (64'h3 << 61), ACC_LOAD,
                PRIV_S, 0, 0, 0, 1);
      page_test(mode, {tag, " PBMT NC, PBMTE=0"}, region + 64'h18_00C8, LEAF_SRW | PTE_PBMT_NC,
                ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      page_test(mode, {tag, " PBMT NC, PBMTE=1"}, region + 64'h19_00D0, LEAF_SRW | PTE_PBMT_NC,
                ACC_LOAD, PRIV_S, 0, 0, 0, 1);
      page_test(mode, {tag, " RSW bits ignored"}, region + 64'h1A_00D8, LEAF_SRW | (64'h3 << 8),
                ACC_LOAD, PRIV_S, 0, 0, 0, 0);

      // Pointer with A set, in its own 1 GiB region
      void'(pt_map(
          mode, root, region + 64'h4000_0000 + 64'h1000, data_page(64'h1000), 0, LEAF_SRW, 0
      ));
      pte_addr = pt_find(mode, root, region + 64'h4000_0000, 1);
      mem_write(pte_addr, mem_read(pte_addr) | PTE_A, 0);
      add_test(mode, {tag, " pointer with A set"}, region + 64'h4000_1000, ACC_LOAD, PRIV_S, 0, 0,
               0, 0);

      // Superpages
      pa = data_page(64'h20_0000);
      void'(pt_map(mode, root, region + 64'h20_0000, pa, 1, LEAF_SRW, 0));
      add_test(mode, {tag, " 2M load"}, region + 64'h21_2340, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      void'(pt_map(mode, root, region + 64'h40_0000, pa + 64'h1000, 1, LEAF_SRW, 0));
      add_test(mode, {tag, " misaligned 2M"}, region + 64'h40_0100, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      void'(pt_map(mode, root, region + 64'h8000_0000, 64'h8000_0000, 2, LEAF_SRW, 0));
      add_test(mode, {tag, " 1G load"}, region + 64'h8000_0000 + (data_page(64'h1000
               ) - 64'h8000_0000) + 64'h1F8, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      void'(pt_map(mode, root, region + 64'hC000_0000, 64'h8000_1000, 2, LEAF_SRW, 0));
      add_test(mode, {tag, " misaligned 1G"}, region + 64'hC000_0000, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      pa = data_page(64'h1_0000);
      void'(pt_map_napot(mode, root, region + 64'h60_0000, pa, LEAF_SRW, 0));
      add_test(mode, {tag, " 64K NAPOT load"}, region + 64'h60_A1F0, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
      void'(pt_map(mode, root, region + 64'h70_0000, pa + 64'h1000, 0, LEAF_SRW | PTE_N, 0));
      add_test(mode, {tag, " NAPOT with wrong PPN bits"}, region + 64'h70_0000, ACC_LOAD, PRIV_S, 0,
               0, 0, 0);

      // Access fault on a PTE read outside memory
      pte_addr = pt_find(mode, root, region + 64'h80_0000, 1);
      if (pte_addr == 0) $fatal(1, "gen_isa_cases: no level-1 table");
      mem_write(pte_addr, pt_make_pte(64'h4000_0000, PTE_V), 0);
      mem_set_error(64'h4000_0000 + 8 * pt_index(mode, region + 64'h80_0000, 0), MEM_RESP_DECERR);
      add_test(mode, {tag, " PTE read outside memory"}, region + 64'h80_0000, ACC_STORE, PRIV_S, 0,
               0, 0, 0);

      // Canonical forms
      add_test(mode, {tag, " non-canonical"},
               mode == PT_SV39 ? 64'h40_0000_0000 : 64'h8000_0000_0000, ACC_LOAD, PRIV_S, 0, 0, 0,
               0);
      page_test(mode, {tag, " top of the upper half"}, 64'hFFFF_FFFF_FFFF_F010, LEAF_SRW, ACC_LOAD,
                PRIV_S, 0, 0, 0, 0);
    end

    // Sv48 only
    void'(pt_map(PT_SV48, root48, 64'h80_0000_0000, 64'h0, 3, LEAF_SRW, 0));
    add_test(PT_SV48, "Sv48 512G load", 64'h80_0000_0000 + data_page(64'h1000) + 64'h2A8, ACC_LOAD,
             PRIV_S, 0, 0, 0, 0);
    void'(pt_map(PT_SV48, root48, 64'h100_0000_0000, 64'h4000_0000, 3, LEAF_SRW, 0));
    add_test(PT_SV48, "Sv48 misaligned 512G", 64'h100_0000_0000, ACC_LOAD, PRIV_S, 0, 0, 0, 0);
  endfunction

  // Draw from a fixed xorshift sequence, so the cases do not depend on the simulator
  longint unsigned random_state = 64'h2545_F491_4F6C_DD1D;
  function automatic longint unsigned draw(longint unsigned limit);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state % limit;
  endfunction

  // Random leaves and accesses, each in its own 1 GiB slot
  function automatic void random_cases(int count);
    for (int i = 0; i < count; i++) begin
      pt_mode_e mode = draw(2) == 0 ? PT_SV48 : PT_SV39;
      longint unsigned root = mode == PT_SV39 ? root39 : root48;
      longint unsigned slot = (mode == PT_SV39 ? 64'h1_4000_0000 : 64'h40_0000_0000) +
          64'h4000_0000 * longint'(i);
      int shape = int'(draw(20));
      int level = shape < 10 ? 0 : shape < 15 ? 1 : shape < 18 ? 2 : 0;
      bit napot = shape >= 18;
      longint unsigned span = napot ? 64'h1_0000 : 64'h1000 << (9 * level);
      longint unsigned pa;
      longint unsigned va;
      longint unsigned bits = 0;
      longint unsigned pointer;
      int pick;

      // Leaf bits, mostly valid
      if (draw(16) != 0) bits |= PTE_V;
      if (draw(3) != 0) bits |= PTE_R;
      if (draw(2) != 0) bits |= PTE_W;
      if (draw(2) != 0) bits |= PTE_X;
      if (draw(2) != 0) bits |= PTE_U;
      if (draw(4) == 0) bits |= PTE_G;
      if (draw(4) != 0) bits |= PTE_A;
      if (draw(3) != 0) bits |= PTE_D;
      if ((bits & (PTE_R | PTE_X)) == 0 && draw(4) != 0) bits |= PTE_R;
      pick = int'(draw(24));
      if (pick == 0) bits |= 64'h1 << (54 + draw(7));
      else if (pick == 1) bits |= 64'h3 << 61;
      else if (pick < 4) bits |= PTE_PBMT_NC;
      else if (pick == 4) bits |= PTE_PBMT_IO;

      // Target of the leaf
      if (level == 2) pa = 64'h8000_0000;
      else pa = data_page(span);
      if (draw(12) == 0) pa += 64'h1000 * (1 + draw(3));
      va = slot +
          (level == 2 ? 64'h0 : level == 1 ? 64'h20_0000 * draw(512) : 64'h1000 * draw(512));
      va &= ~(span - 1);
      if (level == 2) va += data_page(64'h1000) - 64'h8000_0000;
      else va += draw(span) & ~64'hfff;
      va += draw(512) * 8;
      if (napot) void'(pt_map_napot(mode, root, va, pa, bits, 0));
      else void'(pt_map(mode, root, va, pa, level, bits, 0));

      // Spoil the pointer above the leaf now and then, where the slot owns it
      if (draw(12) == 0 && level < 2) begin
        pointer = pt_find(mode, root, va, level + 1);
        pick = int'(draw(6));
        mem_write(pointer, mem_read(pointer
                  ) | (pick == 0 ? PTE_A : pick == 1 ? PTE_D : pick == 2 ? PTE_U :
                       pick == 3 ? PTE_N : pick == 4 ? PTE_PBMT_NC : (64'h1 << 60)),
                  0);
      end

      add_test(mode, $sformatf(
               "random %0d level %0d%s bits %h", i, level, napot ? " NAPOT" : "", bits), va,
               int'(draw(4)), draw(2) == 0 ? PRIV_U : PRIV_S, draw(2) == 0, draw(2) == 0, draw(2
               ) == 0, draw(2) == 0);
    end
  endfunction

  // Random bits of a leaf, mostly valid
  function automatic longint unsigned random_leaf_bits(bit g_stage);
    longint unsigned bits = 0;
    if (draw(32) != 0) bits |= PTE_V;
    if (draw(8) != 0) bits |= PTE_R;
    if (draw(4) != 0) bits |= PTE_W;
    if (draw(4) != 0) bits |= PTE_X;
    if (g_stage ? draw(16) != 0 : draw(2) != 0) bits |= PTE_U;
    if (draw(8) != 0) bits |= PTE_A;
    if (draw(4) != 0) bits |= PTE_D;
    case (draw(
        48
    ))
      0: bits |= 64'h1 << (54 + draw(7));
      1: bits |= 64'h3 << 61;
      2, 3: bits |= PTE_PBMT_NC;
      4: bits |= PTE_PBMT_IO;
      default: ;
    endcase
    return bits;
  endfunction

  // Random two-stage cases, each in its own 1 GiB slot of guest-virtual space
  // Clear one permission or A/D bit of a G-stage leaf
  function automatic void spoil_g_leaf(longint unsigned g_leaf);
    case (draw(
        5
    ))
      0: mem_write(g_leaf, mem_read(g_leaf) & ~PTE_W, 0);
      1: mem_write(g_leaf, mem_read(g_leaf) & ~PTE_D, 0);
      2: mem_write(g_leaf, mem_read(g_leaf) & ~PTE_A, 0);
      3: mem_write(g_leaf, mem_read(g_leaf) & ~PTE_U, 0);
      default: mem_write(g_leaf, mem_read(g_leaf) & ~PTE_R, 0);
    endcase
  endfunction

  // Draw status and enables, henvcfg bits only under their menvcfg bits
  function automatic void random_status(ref ref_ctx_t ctx);
    ctx.sum = draw(2) == 0;
    ctx.mxr = draw(4) == 0;
    ctx.vsum = draw(2) == 0;
    ctx.vmxr = draw(4) == 0;
    ctx.madue = draw(3) != 0;
    ctx.hadue = ctx.madue && draw(3) != 0;
    ctx.mpbmte = draw(4) != 0;
    ctx.hpbmte = ctx.mpbmte && draw(4) != 0;
  endfunction

  function automatic void random_guest_cases(int count);
    for (int i = 0; i < count; i++) begin
      bit sv39 = draw(2) == 0;
      bit g_only = draw(10) == 0;
      ref_ctx_t ctx = guest_ctx(sv39, g_only);
      longint unsigned slot = (sv39 ? 64'h1_4000_0000 : 64'h40_0000_0000) + 64'h4000_0000 *
          longint'(i);
      int vs_level = draw(5) < 3 ? 0 : 1;
      int g_shape = int'(draw(10));
      longint unsigned g_span = g_shape < 5 ? 64'h1000 : g_shape < 8 ? 64'h20_0000 : 64'h1_0000;
      longint unsigned vs_bits = random_leaf_bits(0);
      longint unsigned g_bits = random_leaf_bits(1);
      longint unsigned gpa_chunk = guest_page(64'h20_0000);
      longint unsigned va;
      longint unsigned gpa;
      longint unsigned pa;
      longint unsigned leaf_gpa = 0;

      // Guest-virtual and guest-physical addresses of the access
      if (g_only) begin
        gpa = gpa_chunk + (draw(64'h20_0000) & ~64'h7);
        va  = gpa;
      end else if (vs_level == 1) begin
        va = slot + (draw(64'h20_0000) & ~64'h7);
        gpa = gpa_chunk + (va & 64'h1f_ffff);
        leaf_gpa = vs_map(sv39, slot, gpa_chunk, 1, vs_bits);
      end else begin
        va = slot + 64'h1000 * draw(512) + 8 * draw(512);
        gpa = gpa_chunk + 64'h1000 * draw(512) + (va & 64'hfff);
        leaf_gpa = vs_map(sv39, va & ~64'hfff, gpa & ~64'hfff, 0, vs_bits);
      end

      // G-stage leaf over the guest-physical page
      pa = data_page(g_span);
      if (draw(12) == 0) pa += 64'h1000 * (1 + draw(3));
      if (g_span == 64'h1_0000)
        void'(pt_map_napot(g_mode(sv39), sv39 ? groot39 : groot48, gpa & ~64'hffff, pa, g_bits, 0));
      else void'(g_map(sv39, gpa & ~(g_span - 1), pa, g_span == 64'h1000 ? 0 : 1, g_bits));

      // Spoil the G-stage leaf of the VS leaf's table page now and then
      if (leaf_gpa != 0 && draw(5) == 0) spoil_g_leaf(g_leaf_of(sv39, leaf_gpa));

      random_status(ctx);
      add_guest_test(ctx, $sformatf(
                     "random guest %0d%s VS level %0d bits %h G span %h bits %h",
                     i,
                     g_only ? " G only" : "",
                     vs_level,
                     vs_bits,
                     g_span,
                     g_bits
                     ), va, int'(draw(4)), draw(2) == 0 ? PRIV_U : PRIV_S);
    end
  endfunction

  // Five-level formats

  function automatic longint unsigned atp57(longint unsigned root, longint unsigned id);
    return (MODE_SV57 << `DZ_ATP_MODE_LO) | (id << `DZ_ATP_ASID_LO) | (root >> 12);
  endfunction

  // Index of an address at a level; the Sv57x4 root index is GPA[58:48]
  function automatic longint unsigned index57(bit x4, longint unsigned va, int level);
    longint unsigned mask = (level == 4 && x4) ? 64'h7ff : 64'h1ff;
    return (va >> (12 + 9 * level)) & mask;
  endfunction

  // Address of the PTE for va at a level of host-physical tables, making tables on the way
  function automatic longint unsigned walk57(bit x4, longint unsigned root, longint unsigned va,
                                             int level);
    longint unsigned table_base = root;
    for (int i = 4; i > level; i--) begin
      longint unsigned pte_addr = table_base + 8 * index57(x4, va, i);
      longint unsigned pte = mem_read(pte_addr);
      if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) begin
        longint unsigned next = pt_alloc(64'h1000, 64'h1000);
        mem_write(pte_addr, pt_make_pte(next, PTE_V), 0);
        table_base = next;
      end else begin
        table_base = pt_pte_pa(pte);
      end
    end
    return table_base + 8 * index57(x4, va, level);
  endfunction

  function automatic longint unsigned map57(bit x4, longint unsigned root, longint unsigned va,
                                            longint unsigned pa, int level, longint unsigned bits);
    longint unsigned pte_addr = walk57(x4, root, va, level);
    mem_write(pte_addr, pt_make_pte(pa, bits), 0);
    return pte_addr;
  endfunction

  // Map a 64 KiB NAPOT page as sixteen level-0 PTEs
  function automatic void napot57(bit x4, longint unsigned root, longint unsigned va,
                                  longint unsigned pa, longint unsigned bits);
    for (int i = 0; i < 16; i++)
    void'(map57(
        x4, root, (va & ~64'hffff) + 64'h1000 * i, (pa & ~64'hffff) | 64'h8000, 0, bits | PTE_N
    ));
  endfunction

  // Translate a GPA through the Sv57x4 tables as they stand (~0 when unmapped)
  function automatic longint unsigned g57_to_pa(longint unsigned gpa);
    longint unsigned table_base = groot57;
    for (int i = 4; i >= 0; i--) begin
      longint unsigned pte = mem_read(table_base + 8 * index57(1, gpa, i));
      if ((pte & PTE_V) == 0) return ~64'h0;
      if ((pte & PTE_RWX) != 0) begin
        longint unsigned span = (pte & PTE_N) != 0 ? 64'h1_0000 : 64'h1 << (12 + 9 * i);
        return (pt_pte_pa(pte) & ~(span - 1)) | (gpa & (span - 1));
      end
      table_base = pt_pte_pa(pte);
    end
    return ~64'h0;
  endfunction

  // Take a guest table page, backed by a 4 KiB G-stage leaf of its own
  function automatic longint unsigned guest_table57();
    longint unsigned gpa = pt_alloc_guest(64'h1000, 64'h1000);
    void'(map57(1, groot57, gpa, pt_alloc(64'h1000, 64'h1000), 0, PTE_GSTAGE));
    return gpa;
  endfunction

  // GPA of the VS-stage PTE for va at a level, making guest tables on the way
  function automatic longint unsigned vs_walk57(longint unsigned vsroot, longint unsigned va,
                                                int level);
    longint unsigned table_base = vsroot;
    for (int i = 4; i > level; i--) begin
      longint unsigned entry = table_base + 8 * index57(0, va, i);
      longint unsigned pte = mem_read(g57_to_pa(entry));
      if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) begin
        longint unsigned next = guest_table57();
        mem_write(g57_to_pa(entry), pt_make_pte(next, PTE_V), 0);
        table_base = next;
      end else begin
        table_base = pt_pte_pa(pte);
      end
    end
    return table_base + 8 * index57(0, va, level);
  endfunction

  // Map va to gpa with a VS-stage leaf at a level; return the leaf PTE's GPA
  function automatic longint unsigned vs_map57(longint unsigned vsroot, longint unsigned va,
                                               longint unsigned gpa, int level,
                                               longint unsigned bits);
    longint unsigned entry = vs_walk57(vsroot, va, level);
    mem_write(g57_to_pa(entry), pt_make_pte(gpa, bits), 0);
    return entry;
  endfunction

  // Context of an Sv57x4 guest, every enable set
  function automatic ref_ctx_t ctx57(bit vs_bare);
    ref_ctx_t ctx = '{default: 0};
    ctx.hgatp  = atp57(groot57, VMID);
    ctx.vsatp  = vs_bare ? 0 : atp57(vsroot57, 3);
    ctx.madue  = 1;
    ctx.mpbmte = 1;
    ctx.hadue  = 1;
    ctx.hpbmte = 1;
    return ctx;
  endfunction

  function automatic void add_test57(string name, longint unsigned va, int unsigned access,
                                     int unsigned priv, bit adue);
    isa_test_t test;
    test.ctx = '{default: 0};
    test.ctx.satp = atp57(root57, 0);
    test.ctx.madue = adue;
    test.virt = 0;
    test.va = va;
    test.access = access;
    test.priv = priv;
    test.mprv = 0;
    test.name = name;
    tests.push_back(test);
  endfunction

  // Map a 4 KiB page to a fresh data page and add one access to it
  function automatic void page_test57(string name, longint unsigned va, longint unsigned bits,
                                      int unsigned access, int unsigned priv, bit adue);
    void'(map57(0, root57, va & ~64'hfff, data_page(64'h1000), 0, bits));
    add_test57(name, va, access, priv, adue);
  endfunction

  // Single-stage Sv57 cases, each group under a root index of its own
  function automatic void sv57_cases();
    longint unsigned region = 64'h0012_0000_0000_0000;
    longint unsigned supers = 64'h0013_0000_0000_0000;
    longint unsigned pa;
    root57 = pt_alloc(64'h1000, 64'h1000);

    // Stubs for S and U
    void'(map57(0, root57, STUB_VA_S, STUB_PA, 0, PTE_V | PTE_R | PTE_X | PTE_A));
    void'(map57(0, root57, STUB_VA_U, STUB_PA, 0, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A));

    // Permissions and A/D at 4 KiB
    page_test57("Sv57 S load", region + 64'h0_0008, LEAF_SRW, ACC_LOAD, PRIV_S, 0);
    page_test57("Sv57 S store", region + 64'h1_0010, LEAF_SRW, ACC_STORE, PRIV_S, 0);
    page_test57("Sv57 S AMO", region + 64'h2_0018, LEAF_SRW, ACC_AMO, PRIV_S, 0);
    page_test57("Sv57 U load of U page", region + 64'h3_0020, LEAF_SRW | PTE_U, ACC_LOAD, PRIV_U,
                0);
    page_test57("Sv57 X-only fetch", region + 64'h4_0028, PTE_V | PTE_X | PTE_A, ACC_FETCH, PRIV_S,
                0);
    page_test57("Sv57 store to read-only page", region + 64'h5_0030, PTE_V | PTE_R | PTE_A | PTE_D,
                ACC_STORE, PRIV_S, 0);
    page_test57("Sv57 A clear, ADUE=0", region + 64'h6_0038, PTE_V | PTE_R | PTE_W, ACC_LOAD,
                PRIV_S, 0);
    page_test57("Sv57 D clear store, ADUE=1", region + 64'h7_0040, PTE_V | PTE_R | PTE_W | PTE_A,
                ACC_STORE, PRIV_S, 1);
    page_test57("Sv57 pointer at level 0", region + 64'h8_0048, PTE_V, ACC_LOAD, PRIV_S, 0);

    // Leaves at every level, and misaligned superpages
    pa = data_page(64'h1_0000);
    napot57(0, root57, supers + 64'h60_0000, pa, LEAF_SRW);
    add_test57("Sv57 64K NAPOT load", supers + 64'h60_B1F0, ACC_LOAD, PRIV_S, 0);
    void'(map57(0, root57, supers + 64'h70_0000, pa + 64'h1000, 0, LEAF_SRW | PTE_N));
    add_test57("Sv57 NAPOT with wrong PPN bits", supers + 64'h70_0010, ACC_LOAD, PRIV_S, 0);
    pa = data_page(64'h20_0000);
    void'(map57(0, root57, supers + 64'h20_0000, pa, 1, LEAF_SRW));
    add_test57("Sv57 2M load", supers + 64'h21_2340, ACC_LOAD, PRIV_S, 0);
    void'(map57(0, root57, supers + 64'h40_0000, pa + 64'h1000, 1, LEAF_SRW));
    add_test57("Sv57 misaligned 2M", supers + 64'h40_0100, ACC_LOAD, PRIV_S, 0);
    void'(map57(0, root57, supers + 64'h8000_0000, 64'h8000_0000, 2, LEAF_SRW));
    add_test57("Sv57 1G store", supers + data_page(64'h1000) + 64'h1F8, ACC_STORE, PRIV_S, 0);
    void'(map57(0, root57, supers + 64'hC000_0000, 64'h8020_0000, 2, LEAF_SRW));
    add_test57("Sv57 misaligned 1G", supers + 64'hC000_0000, ACC_LOAD, PRIV_S, 0);
    void'(map57(0, root57, supers + 64'h80_0000_0000, 64'h0, 3, LEAF_SRW));
    add_test57("Sv57 512G load", supers + 64'h80_0000_0000 + data_page(64'h1000) + 64'h2A8,
               ACC_LOAD, PRIV_S, 0);
    void'(map57(0, root57, supers + 64'h100_0000_0000, 64'h4000_0000, 3, LEAF_SRW));
    add_test57("Sv57 misaligned 512G", supers + 64'h100_0000_0000, ACC_LOAD, PRIV_S, 0);
    void'(map57(0, root57, 64'h0014_0000_0000_0000, 64'h0, 4, LEAF_SRW | PTE_X));
    add_test57("Sv57 256T load", 64'h0014_0000_0000_0000 + data_page(64'h1000) + 64'h3B0, ACC_LOAD,
               PRIV_S, 0);
    add_test57("Sv57 256T fetch", 64'h0014_0000_0000_0000 + data_page(64'h1000), ACC_FETCH, PRIV_S,
               0);
    void'(map57(0, root57, 64'h0015_0000_0000_0000, 64'h80_0000_0000, 4, LEAF_SRW));
    add_test57("Sv57 misaligned 256T, PPN bit 27", 64'h0015_0000_0000_0000, ACC_LOAD, PRIV_S, 0);
    void'(map57(0, root57, 64'h0016_0000_0000_0000, 64'h1000, 4, LEAF_SRW));
    add_test57("Sv57 misaligned 256T, PPN bit 0", 64'h0016_0000_0000_0040, ACC_STORE, PRIV_S, 0);
    void'(map57(0, root57, 64'h0017_0000_0000_0000, 64'h0, 4, PTE_V | PTE_R | PTE_W));
    add_test57("Sv57 256T store, A and D clear, ADUE=1", 64'h0017_0000_0000_0000 + data_page(
               64'h1000) + 64'h18, ACC_STORE, PRIV_S, 1);

    // Invalid PTE at each level
    for (int level = 4; level >= 0; level--) begin
      longint unsigned va = 64'h0018_0000_0000_0000 + (64'(4 - level) << 48) + 64'h1234_5000;
      if (level < 4) void'(walk57(0, root57, va, level));
      add_test57($sformatf("Sv57 invalid PTE at level %0d", level), va, ACC_LOAD, PRIV_S, 0);
    end

    // Canonical forms: VA[63:57] equal to VA[56]
    add_test57("Sv57 non-canonical, bit 56 alone", 64'h0100_0000_0000_0000, ACC_LOAD, PRIV_S, 0);
    add_test57("Sv57 non-canonical, bits 63:57 alone", 64'hFE00_0000_0000_1000, ACC_STORE, PRIV_S,
               0);
    add_test57("Sv57 non-canonical, bit 63 alone", 64'h8000_0000_0000_2000, ACC_FETCH, PRIV_S, 0);
    page_test57("Sv57 top of the upper half", 64'hFFFF_FFFF_FFFF_F010, LEAF_SRW, ACC_LOAD, PRIV_S,
                0);
    page_test57("Sv57 bottom of the upper half", 64'hFF00_0000_0000_0020, LEAF_SRW, ACC_LOAD,
                PRIV_S, 0);
    page_test57("Sv57 address beyond Sv48", 64'h0000_8000_0000_1028, LEAF_SRW, ACC_LOAD, PRIV_S, 0);
  endfunction

  // Map va through a fresh guest page and a fresh host page, then add one access
  function automatic void guest_test57(ref_ctx_t ctx, string name, longint unsigned va,
                                       longint unsigned vs_bits, longint unsigned g_bits,
                                       int unsigned access, int unsigned priv);
    longint unsigned gpa = guest_page(64'h1000);
    void'(vs_map57(vsroot57, va & ~64'hfff, gpa, 0, vs_bits));
    void'(map57(1, groot57, gpa, data_page(64'h1000), 0, g_bits));
    add_guest_test(ctx, name, va, access, priv);
  endfunction

  // Sv57 over Sv57x4 and Sv57x4 alone
  function automatic void sv57x4_cases();
    ref_ctx_t ctx;
    ref_ctx_t g_only;
    ref_ctx_t variant;
    longint unsigned region = 64'h0021_0000_0000_0000;
    longint unsigned vs_supers = 64'h0022_0000_0000_0000;
    longint unsigned g_levels = 64'h0025_0000_0000_0000;
    longint unsigned gpa;
    longint unsigned pa;
    longint unsigned va;
    longint unsigned entry;
    longint unsigned vsroot_own;
    isa_test_t test;
    groot57 = pt_alloc(64'h4000, 64'h4000);
    vsroot57 = guest_table57();
    ctx = ctx57(0);
    g_only = ctx57(1);

    // Stubs through both stages, and for the G stage alone
    void'(vs_map57(vsroot57, STUB_VA_S, STUB_GPA, 0, PTE_V | PTE_R | PTE_X | PTE_A));
    void'(vs_map57(vsroot57, STUB_VA_U, STUB_GPA, 0, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A));
    void'(map57(1, groot57, STUB_GPA, STUB_PA, 0, PTE_GSTAGE));
    void'(map57(1, groot57, STUB_VA_S, STUB_PA, 0, PTE_GSTAGE));
    void'(map57(1, groot57, STUB_VA_U, STUB_PA, 0, PTE_GSTAGE));

    // Permissions of both stages at 4 KiB
    guest_test57(ctx, "Sv57 over Sv57x4 VS load", region + 64'h0_0008, LEAF_SRW, PTE_GSTAGE,
                 ACC_LOAD, PRIV_S);
    guest_test57(ctx, "Sv57 over Sv57x4 VU store", region + 64'h1_0010, LEAF_SRW | PTE_U,
                 PTE_GSTAGE, ACC_STORE, PRIV_U);
    guest_test57(ctx, "Sv57 over Sv57x4 VS fetch", region + 64'h2_0018, PTE_V | PTE_X | PTE_A,
                 PTE_GSTAGE, ACC_FETCH, PRIV_S);
    guest_test57(ctx, "Sv57 over Sv57x4 G leaf without U", region + 64'h3_0020, LEAF_SRW, LEAF_SRW,
                 ACC_LOAD, PRIV_S);
    guest_test57(ctx, "Sv57 over Sv57x4 G A and D clear AMO, ADUE=1", region + 64'h4_0028, LEAF_SRW,
                 PTE_V | PTE_R | PTE_W | PTE_U, ACC_AMO, PRIV_S);
    add_guest_test(ctx, "Sv57 over Sv57x4 non-canonical", 64'h0100_0000_0000_0000, ACC_LOAD,
                   PRIV_S);

    // VS-stage leaves at every level over G-stage 4 KiB pages
    gpa = guest_page(64'h1_0000);
    for (int i = 0; i < 16; i++)
    void'(vs_map57(
        vsroot57, vs_supers + 64'h60_0000 + 64'h1000 * i, gpa | 64'h8000, 0, LEAF_SRW | PTE_N
    ));
    void'(map57(1, groot57, gpa + 64'h5000, data_page(64'h1000), 0, PTE_GSTAGE));
    add_guest_test(ctx, "VS 64K NAPOT over G 4K", vs_supers + 64'h60_5E38, ACC_LOAD, PRIV_S);
    gpa = guest_page(64'h20_0000);
    void'(vs_map57(vsroot57, vs_supers + 64'h20_0000, gpa, 1, LEAF_SRW));
    void'(map57(1, groot57, gpa + 64'h3000, data_page(64'h1000), 0, PTE_GSTAGE));
    add_guest_test(ctx, "VS 2M over G 4K", vs_supers + 64'h20_3450, ACC_LOAD, PRIV_S);
    void'(vs_map57(vsroot57, vs_supers + 64'h40_0000, gpa + 64'h1000, 1, LEAF_SRW));
    add_guest_test(ctx, "VS misaligned 2M", vs_supers + 64'h40_0130, ACC_LOAD, PRIV_S);
    void'(vs_map57(vsroot57, vs_supers + 64'h8000_0000, 64'h100_4000_0000, 2, LEAF_SRW));
    void'(map57(1, groot57, 64'h100_4000_5000, data_page(64'h1000), 0, PTE_GSTAGE));
    add_guest_test(ctx, "VS 1G over G 4K", vs_supers + 64'h8000_5140, ACC_STORE, PRIV_S);
    void'(vs_map57(vsroot57, vs_supers + 64'hC000_0000, 64'h100_4020_0000, 2, LEAF_SRW));
    add_guest_test(ctx, "VS misaligned 1G", vs_supers + 64'hC000_0148, ACC_LOAD, PRIV_S);
    void'(vs_map57(vsroot57, vs_supers + 64'h80_0000_0000, 64'h180_0000_0000, 3, LEAF_SRW));
    void'(map57(1, groot57, 64'h180_0000_7000, data_page(64'h1000), 0, PTE_GSTAGE));
    add_guest_test(ctx, "VS 512G over G 4K", vs_supers + 64'h80_0000_7150, ACC_LOAD, PRIV_S);
    void'(vs_map57(vsroot57, vs_supers + 64'h100_0000_0000, 64'h180_4000_0000, 3, LEAF_SRW));
    add_guest_test(ctx, "VS misaligned 512G", vs_supers + 64'h100_0000_0158, ACC_LOAD, PRIV_S);
    void'(vs_map57(vsroot57, 64'h0023_0000_0000_0000, 64'h0003_0000_0000_0000, 4, LEAF_SRW));
    void'(map57(1, groot57, 64'h0003_0000_0000_9000, data_page(64'h1000), 0, PTE_GSTAGE));
    add_guest_test(ctx, "VS 256T over G 4K", 64'h0023_0000_0000_9160, ACC_LOAD, PRIV_S);
    void'(vs_map57(vsroot57, 64'h0024_0000_0000_0000, 64'h0003_0080_0000_0000, 4, LEAF_SRW));
    add_guest_test(ctx, "VS misaligned 256T", 64'h0024_0000_0000_0168, ACC_LOAD, PRIV_S);

    // G-stage leaves at every level under VS-stage 4 KiB pages
    gpa = 64'h200_0001_0000;
    napot57(1, groot57, gpa, data_page(64'h1_0000), PTE_GSTAGE);
    void'(vs_map57(vsroot57, g_levels + 64'h1_0000, gpa + 64'h4000, 0, LEAF_SRW));
    add_guest_test(ctx, "VS 4K over G 64K NAPOT", g_levels + 64'h1_0E38, ACC_LOAD, PRIV_S);
    gpa = 64'h200_0020_0000;
    void'(map57(1, groot57, gpa, data_page(64'h20_0000), 1, PTE_GSTAGE));
    void'(vs_map57(vsroot57, g_levels + 64'h2_0000, gpa + 64'h7000, 0, LEAF_SRW));
    add_guest_test(ctx, "VS 4K over G 2M", g_levels + 64'h2_0128, ACC_LOAD, PRIV_S);
    gpa = 64'h200_0060_0000;
    void'(map57(1, groot57, gpa, data_page(64'h20_0000) + 64'h1000, 1, PTE_GSTAGE));
    void'(vs_map57(vsroot57, g_levels + 64'h3_0000, gpa, 0, LEAF_SRW));
    add_guest_test(ctx, "misaligned G 2M", g_levels + 64'h3_0130, ACC_LOAD, PRIV_S);
    gpa = 64'h200_4000_0000;
    void'(map57(1, groot57, gpa, 64'h8000_0000, 2, PTE_GSTAGE));
    void'(vs_map57(
        vsroot57, g_levels + 64'h4_0000, gpa + data_page(64'h1000) - 64'h8000_0000, 0, LEAF_SRW
    ));
    add_guest_test(ctx, "VS 4K over G 1G", g_levels + 64'h4_0138, ACC_STORE, PRIV_S);
    gpa = 64'h200_8000_0000;
    void'(map57(1, groot57, gpa, 64'h8020_0000, 2, PTE_GSTAGE));
    void'(vs_map57(vsroot57, g_levels + 64'h5_0000, gpa, 0, LEAF_SRW));
    add_guest_test(ctx, "misaligned G 1G", g_levels + 64'h5_0140, ACC_LOAD, PRIV_S);
    gpa = 64'h280_0000_0000;
    void'(map57(1, groot57, gpa, 64'h0, 3, PTE_GSTAGE));
    void'(vs_map57(vsroot57, g_levels + 64'h6_0000, gpa + data_page(64'h1000), 0, LEAF_SRW));
    add_guest_test(ctx, "VS 4K over G 512G", g_levels + 64'h6_0148, ACC_LOAD, PRIV_S);
    gpa = 64'h300_0000_0000;
    void'(map57(1, groot57, gpa, 64'h4000_0000, 3, PTE_GSTAGE));
    void'(vs_map57(vsroot57, g_levels + 64'h7_0000, gpa, 0, LEAF_SRW));
    add_guest_test(ctx, "misaligned G 512G", g_levels + 64'h7_0150, ACC_LOAD, PRIV_S);
    gpa = 64'h0004_0000_0000_0000;
    void'(map57(1, groot57, gpa, 64'h0, 4, PTE_GSTAGE));
    void'(vs_map57(vsroot57, g_levels + 64'h8_0000, gpa + data_page(64'h1000), 0, LEAF_SRW));
    add_guest_test(ctx, "VS 4K over G 256T", g_levels + 64'h8_0158, ACC_LOAD, PRIV_S);
    gpa = 64'h0005_0000_0000_0000;
    void'(map57(1, groot57, gpa, 64'h80_0000_0000, 4, PTE_GSTAGE));
    void'(vs_map57(vsroot57, g_levels + 64'h9_0000, gpa, 0, LEAF_SRW));
    add_guest_test(ctx, "misaligned G 256T", g_levels + 64'h9_0160, ACC_LOAD, PRIV_S);
    void'(vs_map57(vsroot57, 64'h0026_0000_0000_0000, 64'h0004_0000_0000_0000, 4, LEAF_SRW));
    add_guest_test(ctx, "VS 256T over G 256T", 64'h0026_0000_0000_0000 + data_page(64'h1000
                   ) + 64'h168, ACC_LOAD, PRIV_S);

    // Invalid VS-stage PTE at each level
    for (int level = 4; level >= 0; level--) begin
      va = 64'h0027_0000_0000_0000 + (64'(4 - level) << 48) + 64'h5678_9000;
      if (level < 4) void'(vs_walk57(vsroot57, va, level));
      add_guest_test(ctx, $sformatf("Sv57 over Sv57x4 invalid VS PTE at level %0d", level), va,
                     ACC_LOAD, PRIV_S);
    end

    // Invalid G-stage PTE at each level of the access's translation
    for (int level = 4; level >= 0; level--) begin
      gpa = (64'(16 + 4 - level) << 48) + 64'h9_8765_4000;
      if (level < 4) void'(walk57(1, groot57, gpa, level));
      void'(vs_map57(vsroot57, g_levels + 64'h10_0000 + (64'(4 - level) << 16), gpa, 0, LEAF_SRW));
      add_guest_test(ctx, $sformatf("Sv57 over Sv57x4 invalid G PTE at level %0d", level),
                     g_levels + 64'h10_0170 + (64'(4 - level) << 16), ACC_STORE, PRIV_S);
    end

    // G-stage fault on the VS-stage PTE read at each level below the root, each table its own
    for (int level = 3; level >= 0; level--) begin
      va = 64'h002C_0000_0000_0000 + (64'(3 - level) << 48) + 64'h2468_A000;
      entry = vs_walk57(vsroot57, va, level);
      mem_write(walk57(1, groot57, entry, 0), 0, 0);
      add_guest_test(ctx, $sformatf("Sv57 over Sv57x4 G fault on the VS level-%0d read", level),
                     va + 64'h10, ACC_LOAD, PRIV_S);
    end

    // G-stage fault on the VS root read. The stubs need the root, so the access runs in M-mode
    // under MPRV with a root of its own.
    vsroot_own = guest_table57();
    mem_write(walk57(1, groot57, vsroot_own, 0), 0, 0);
    variant = ctx;
    variant.vsatp = atp57(vsroot_own, 3);
    test.ctx = variant;
    test.virt = 1;
    test.va = 64'h0030_0000_0000_0018;
    test.access = ACC_LOAD;
    test.priv = PRIV_S;
    test.mprv = 1;
    test.name = "Sv57 over Sv57x4 G fault on the VS root read, under MPRV";
    tests.push_back(test);
    test.va = 64'h0031_0000_0000_0020;
    test.access = ACC_STORE;
    test.name = "Sv57 over Sv57x4 G fault on the VS root read, store under MPRV";
    tests.push_back(test);

    // VS-stage A update as an implicit store to a G-stage read-only page
    gpa   = guest_page(64'h1000);
    entry = vs_map57(vsroot57, 64'h0032_0000_0000_0000, gpa, 0, PTE_V | PTE_R | PTE_W);
    void'(map57(1, groot57, gpa, data_page(64'h1000), 0, PTE_GSTAGE));
    pa = walk57(1, groot57, entry, 0);
    mem_write(pa, mem_read(pa) & ~PTE_W, 0);
    add_guest_test(ctx, "Sv57 over Sv57x4 VS A update, G page read-only", 64'h0032_0000_0000_0178,
                   ACC_LOAD, PRIV_S);

    // G stage alone
    gpa = guest_page(64'h1000);
    void'(map57(1, groot57, gpa, data_page(64'h1000), 0, PTE_GSTAGE));
    add_guest_test(g_only, "Sv57x4 G stage alone", gpa + 64'h7F0, ACC_LOAD, PRIV_U);
    void'(map57(1, groot57, 64'h07FF_0000_0000_0000, 64'h0, 4, PTE_GSTAGE));
    add_guest_test(g_only, "Sv57x4 G stage alone, 256T at root index 0x7FF",
                   64'h07FF_0000_0000_0000 + data_page(64'h1000) + 64'h180, ACC_LOAD, PRIV_U);
    add_guest_test(g_only, "Sv57x4 G stage alone, GPA bit 59", 64'h0800_0000_0000_1008, ACC_LOAD,
                   PRIV_U);
    add_guest_test(g_only, "Sv57x4 G stage alone, GPA bits 63:59", 64'hF800_0000_0000_2010,
                   ACC_STORE, PRIV_U);
    add_guest_test(g_only, "Sv57x4 G stage alone, GPA bit 63", 64'h8000_0000_0000_3018, ACC_FETCH,
                   PRIV_U);
  endfunction

  // Random Sv57 leaves and accesses, each under a root index of its own
  function automatic void random57_cases(int count);
    for (int i = 0; i < count; i++) begin
      longint unsigned slot = 64'(8'h40 + i) << 48;
      int shape = int'(draw(20));
      int level = shape < 6 ? 0 : shape < 10 ? 1 : shape < 13 ? 2 : shape < 16 ? 3 : shape < 19 ? 4 :
          0;
      bit napot = shape >= 19;
      longint unsigned span = napot ? 64'h1_0000 : 64'h1000 << (9 * level);
      longint unsigned bits = random_leaf_bits(0);
      longint unsigned pa;
      longint unsigned offset;
      longint unsigned va;
      longint unsigned pointer;

      // Target of the leaf: a data page, or PA 0 or 0x8000_0000 with the offset in memory
      if (level >= 3) pa = 64'h0;
      else if (level == 2) pa = 64'h8000_0000;
      else pa = data_page(span);
      if (level >= 2) offset = data_page(64'h1000) - pa + 8 * draw(512);
      else offset = (draw(span) & ~64'h7);
      if (draw(12) == 0) pa += 64'h1000 * (1 + draw(3));
      va = slot + (64'h0000_1234_0000_0000 & ~(span - 1)) + offset;
      if (napot) napot57(0, root57, va, pa, bits);
      else void'(map57(0, root57, va, pa, level, bits));

      // Spoil the pointer above the leaf now and then
      if (draw(12) == 0 && level < 4) begin
        int pick = int'(draw(6));
        pointer = walk57(0, root57, va, level + 1);
        mem_write(pointer, mem_read(pointer
                  ) | (pick == 0 ? PTE_A : pick == 1 ? PTE_D : pick == 2 ? PTE_U :
                       pick == 3 ? PTE_N : pick == 4 ? PTE_PBMT_NC : (64'h1 << 60)),
                  0);
      end

      begin
        isa_test_t test;
        test.ctx = '{default: 0};
        test.ctx.satp = atp57(root57, 0);
        test.ctx.sum = draw(2) == 0;
        test.ctx.mxr = draw(2) == 0;
        test.ctx.madue = draw(2) == 0;
        test.ctx.mpbmte = draw(2) == 0;
        test.virt = 0;
        test.va = va;
        test.access = int'(draw(4));
        test.priv = draw(2) == 0 ? PRIV_U : PRIV_S;
        test.mprv = 0;
        test.name =
            $sformatf("random Sv57 %0d level %0d%s bits %h", i, level, napot ? " NAPOT" : "", bits);
        tests.push_back(test);
      end
    end
  endfunction

  // Random Sv57 over Sv57x4 cases, each under a VS root index and a G root index of its own
  function automatic void random57x4_cases(int count);
    for (int i = 0; i < count; i++) begin
      bit g_only = draw(10) == 0;
      ref_ctx_t ctx = ctx57(g_only);
      longint unsigned slot = 64'(8'h60 + i) << 48;
      longint unsigned gpa_base = 64'(16'h100 + i) << 48;
      int g_shape = int'(draw(12));
      int g_level = g_shape < 5 ? 0 : g_shape < 7 ? 1 : g_shape < 9 ? 2 : g_shape < 10 ? 3 :
          g_shape < 11 ? 4 : 0;
      bit g_napot = g_shape >= 11;
      longint unsigned g_span = g_napot ? 64'h1_0000 : 64'h1000 << (9 * g_level);
      int vs_shape = int'(draw(12));
      int vs_level = vs_shape < 5 ? 0 : vs_shape < 7 ? 1 : vs_shape < 9 ? 2 : vs_shape < 10 ? 3 :
          vs_shape < 11 ? 4 : 0;
      bit vs_napot = vs_shape >= 11;
      longint unsigned vs_span = vs_napot ? 64'h1_0000 : 64'h1000 << (9 * vs_level);
      longint unsigned vs_bits = random_leaf_bits(0);
      longint unsigned g_bits = random_leaf_bits(1);
      longint unsigned g_block = gpa_base + (64'h0000_5678_0000_0000 & ~(g_span - 1));
      longint unsigned pa;
      longint unsigned target;
      longint unsigned vs_block;
      longint unsigned va;
      longint unsigned leaf_gpa = 0;

      // G-stage leaf and the guest-physical address of the access
      if (g_level >= 3) pa = 64'h0;
      else if (g_level == 2) pa = 64'h8000_0000;
      else pa = data_page(g_span);
      if (g_level >= 2) target = g_block + data_page(64'h1000) - pa + 8 * draw(512);
      else target = g_block + (draw(g_span) & ~64'h7);
      if (draw(12) == 0) pa += 64'h1000 * (1 + draw(3));
      if (g_napot) napot57(1, groot57, g_block, pa, g_bits);
      else void'(map57(1, groot57, g_block, pa, g_level, g_bits));

      // VS-stage leaf over the block that holds the target
      vs_block = target & ~(vs_span - 1);
      va = slot + (64'h0000_9ABC_0000_0000 & ~(vs_span - 1)) + (target & (vs_span - 1));
      if (g_only) begin
        va = target;
      end else if (vs_napot) begin
        for (int j = 0; j < 16; j++)
        leaf_gpa = vs_map57(vsroot57, (va & ~64'hffff) + 64'h1000 * j, vs_block | 64'h8000, 0,
                            vs_bits | PTE_N);
      end else begin
        leaf_gpa = vs_map57(
            vsroot57,
            va,
            vs_block + (draw(
                12
            ) == 0 && vs_level > 0 ? 64'h1000 : 64'h0),
            vs_level,
            vs_bits
        );
      end

      // Spoil the G-stage leaf of the VS leaf's table page now and then
      if (leaf_gpa != 0 && draw(5) == 0) spoil_g_leaf(walk57(1, groot57, leaf_gpa, 0));

      random_status(ctx);
      add_guest_test(ctx, $sformatf(
                     "random Sv57x4 %0d%s VS level %0d%s bits %h G level %0d%s bits %h",
                     i,
                     g_only ? " G only" : "",
                     vs_level,
                     vs_napot ? " NAPOT" : "",
                     vs_bits,
                     g_level,
                     g_napot ? " NAPOT" : "",
                     g_bits
                     ), va, int'(draw(4)), draw(2) == 0 ? PRIV_U : PRIV_S);
    end
  endfunction

  // MXR at both stages

  // Formats of the MXR cases
  localparam int FORMAT_SV39X4 = 0;
  localparam int FORMAT_SV48X4 = 1;
  localparam int FORMAT_SV57X4 = 2;

  // Leaf bits of an execute-only G-stage page
  localparam longint unsigned G_EXECUTE_ONLY = PTE_V | PTE_X | PTE_U | PTE_A | PTE_D;

  function automatic ref_ctx_t mxr_ctx(int format, bit mxr, bit vmxr);
    ref_ctx_t ctx = format == FORMAT_SV57X4 ? ctx57(0) : guest_ctx(format == FORMAT_SV39X4, 0);
    ctx.mxr  = mxr;
    ctx.vmxr = vmxr;
    return ctx;
  endfunction

  // GPA of the VS-stage PTE for va at a level, in tables that map va already
  function automatic longint unsigned mxr_vs_entry(int format, longint unsigned va, int level);
    bit sv39 = format == FORMAT_SV39X4;
    if (format == FORMAT_SV57X4) return vs_walk57(vsroot57, va, level);
    return pt_find_guest(
        vs_mode(sv39), sv39 ? vsroot39 : vsroot48, g_mode(sv39), sv39 ? groot39 : groot48, va, level
    );
  endfunction

  // Map va through a fresh guest page and a fresh host page with the given leaf bits
  function automatic void mxr_map(int format, longint unsigned va, longint unsigned vs_bits,
                                  longint unsigned g_bits);
    longint unsigned gpa = guest_page(64'h1000);
    bit sv39 = format == FORMAT_SV39X4;
    if (format == FORMAT_SV57X4) begin
      void'(vs_map57(vsroot57, va & ~64'hfff, gpa, 0, vs_bits));
      void'(map57(1, groot57, gpa, data_page(64'h1000), 0, g_bits));
    end else begin
      void'(vs_map(sv39, va & ~64'hfff, gpa, 0, vs_bits));
      void'(g_map(sv39, gpa, data_page(64'h1000), 0, g_bits));
    end
  endfunction

  // Make the G-stage leaf of a guest page execute-only
  function automatic void mxr_g_execute_only(int format, longint unsigned gpa);
    longint unsigned g_leaf;
    if (format == FORMAT_SV57X4) g_leaf = walk57(1, groot57, gpa, 0);
    else g_leaf = g_leaf_of(format == FORMAT_SV39X4, gpa);
    if (g_leaf == 0) $fatal(1, "gen_isa_cases: no G-stage leaf for GPA %h", gpa);
    mem_write(g_leaf, (mem_read(g_leaf) & PTE_PPN_MASK) | G_EXECUTE_ONLY, 0);
  endfunction

  // Loads under each pair of sstatus.MXR and vsstatus.MXR, each in a region whose VS-stage
  // tables below the root are its own, so that no other case walks the table made execute-only
  function automatic void mxr_cases(int format);
    string tag = format == FORMAT_SV39X4 ? "Sv39 over Sv39x4" :
        format == FORMAT_SV48X4 ? "Sv48 over Sv48x4" : "Sv57 over Sv57x4";
    longint unsigned region_step = format == FORMAT_SV57X4 ? 64'h1_0000_0000_0000 : 64'h4000_0000;
    longint unsigned region = format == FORMAT_SV39X4 ? 64'h20_0000_0000 :
        format == FORMAT_SV48X4 ? 64'h60_0000_0000 : 64'h00A0_0000_0000_0000;
    longint unsigned va;
    string status;

    for (int pair = 0; pair < 4; pair++) begin
      bit mxr = pair[1];
      bit vmxr = pair[0];
      ref_ctx_t ctx = mxr_ctx(format, mxr, vmxr);
      status = $sformatf("sstatus.MXR=%0d vsstatus.MXR=%0d", mxr, vmxr);

      // Implicit load of the VS leaf from a table page that the G stage maps execute-only
      va = region + 64'h12_3008;
      mxr_map(format, va, LEAF_SRW, PTE_GSTAGE);
      mxr_g_execute_only(format, mxr_vs_entry(format, va, 0) & ~64'hfff);
      add_guest_test(ctx, {tag, " load, VS leaf table G X-only, ", status}, va, ACC_LOAD, PRIV_S);
      region += region_step;

      // Implicit load of a VS pointer from a level-1 table page mapped execute-only
      va = region + 64'h45_6010;
      mxr_map(format, va, LEAF_SRW, PTE_GSTAGE);
      mxr_g_execute_only(format, mxr_vs_entry(format, va, 1) & ~64'hfff);
      add_guest_test(ctx, {tag, " load, VS level-1 table G X-only, ", status}, va, ACC_LOAD,
                     PRIV_S);
      region += region_step;

      // Explicit loads of pages execute-only at the G stage, the VS stage or both
      va = region + 64'h78_9018;
      mxr_map(format, va, LEAF_SRW, G_EXECUTE_ONLY);
      add_guest_test(ctx, {tag, " load of G X-only page, ", status}, va, ACC_LOAD, PRIV_S);
      region += region_step;
      va = region + 64'h9A_B020;
      mxr_map(format, va, PTE_V | PTE_X | PTE_A | PTE_D, PTE_GSTAGE);
      add_guest_test(ctx, {tag, " load of VS X-only page, ", status}, va, ACC_LOAD, PRIV_S);
      region += region_step;
      va = region + 64'hBC_D028;
      mxr_map(format, va, PTE_V | PTE_X | PTE_A | PTE_D, G_EXECUTE_ONLY);
      add_guest_test(ctx, {tag, " load of page X-only at both stages, ", status}, va, ACC_LOAD,
                     PRIV_S);
      region += region_step;
    end

    // Check a store through an execute-only table page, which reads the PTE as an implicit load
    va = region + 64'hDE_F030;
    mxr_map(format, va, LEAF_SRW, PTE_GSTAGE);
    mxr_g_execute_only(format, mxr_vs_entry(format, va, 0) & ~64'hfff);
    add_guest_test(mxr_ctx(format, 1, 1), {
                   tag, " store, VS leaf table G X-only, sstatus.MXR=1 vsstatus.MXR=1"}, va,
                   ACC_STORE, PRIV_S);
  endfunction

  // Cause a trap reports for a fault kind and access
  function automatic int unsigned cause_of(int unsigned fault, int unsigned access);
    if (fault == FAULT_PAGE) return access == ACC_FETCH ? 12 : access == ACC_LOAD ? 13 : 15;
    if (fault == FAULT_GUEST) return access == ACC_FETCH ? 20 : access == ACC_LOAD ? 21 : 23;
    return access == ACC_FETCH ? 1 : access == ACC_LOAD ? 5 : 7;
  endfunction

  // Write the image words and the signatures, the case table and the model's answers
  task automatic write_files(string image_name, string expect_name);
    longint unsigned words[longint unsigned];
    ref_trace trace = new();
    image_fd  = $fopen(image_name, "w");
    expect_fd = $fopen(expect_name, "w");
    if (image_fd == 0 || expect_fd == 0) $fatal(1, "gen_isa_cases: cannot open output files");

    // Page-table words
    foreach (mem_words[index]) words[index<<3] = mem_words[index];

    $fwrite(image_fd, "// Cross-check cases, written by gen_isa_cases\n");
    $fwrite(expect_fd, "# Expected results, written by gen_isa_cases (dv/isa/run.sh --update)\n");
    $fwrite(expect_fd, "# index cause data va gpa/4 implicit name (cause 0: no trap)\n");

    // Cases, with the model's answer and the data the access reaches
    $fwrite(image_fd, "static const struct isa_case isa_cases[] = {\n");
    foreach (tests[i]) begin
      ref_req_t req;
      ref_ctx_t ctx = tests[i].ctx;
      ref_rsp_t rsp;
      longint unsigned pa;
      longint unsigned data = 0;
      longint unsigned token = 64'h5700_0000_0000_0000 | 64'(i);
      int unsigned cause = 0;
      req.va = tests[i].va;
      req.access = tests[i].access;
      req.priv = tests[i].priv;
      req.virt = tests[i].virt;
      rsp = ref_translate(req, ctx, build, REF_NOW, trace);
      pa = (rsp.ppn << 12) | (tests[i].va & 64'hfff);
      if (rsp.fault != FAULT_NONE) begin
        cause = cause_of(rsp.fault, tests[i].access);
        pa = 0;
      end else if (tests[i].access == ACC_FETCH) begin
        // Place "lui t1, PA[31:12]" and "ecall" at the target
        longint unsigned upper = (pa >> 12) & 64'hfffff;
        words[pa] = (64'h0000_0073 << 32) | (upper << 12) | (64'd6 << 7) | 64'h37;
        data = {{32{upper[19]}}, upper[19:0], 12'h0};
      end else if (tests[i].access == ACC_STORE) begin
        data = token;
      end else begin
        words[pa] = 64'h5A00_0000_0000_0000 | pa;
        data = words[pa];
      end
      $fwrite(image_fd, "  {0x%016hull, 0x%016hull, 0x%016hull, 0x%016hull, %0d, %0d, %0d, ",
              ctx.satp, ctx.vsatp, ctx.hgatp, tests[i].va, tests[i].access, tests[i].priv,
              tests[i].virt);
      $fwrite(image_fd, "%0d, %0d, %0d, %0d, %0d, %0d, %0d, %0d, %0d, 0x%016hull, 0x%016hull},\n",
              ctx.sum, ctx.mxr, ctx.vsum, ctx.vmxr, ctx.madue, ctx.mpbmte, ctx.hadue, ctx.hpbmte,
              tests[i].mprv, token, pa);
      $fwrite(expect_fd, "%0d %0d %016h %016h %016h %0d %s\n", i, cause, data, tests[i].va,
              rsp.gpa >> 2, rsp.implicit, tests[i].name);
    end
    $fwrite(image_fd, "};\n\n");

    // Memory image
    $fwrite(image_fd, "static const unsigned long long isa_image[][2] = {\n");
    foreach (words[addr]) $fwrite(image_fd, "  {0x%016hull, 0x%016hull},\n", addr, words[addr]);
    $fwrite(image_fd, "};\n");
    $fclose(image_fd);
    $fclose(expect_fd);
    $display("gen_isa_cases: %0d cases, %0d image words", tests.size(), words.num());
  endtask

  initial begin
    string image_name;
    string expect_name;
    if (!$value$plusargs("image=%s", image_name)) image_name = "isa_cases.h";
    if (!$value$plusargs("expect=%s", expect_name)) expect_name = "isa_expected.txt";
    build_cases();
    guest_cases(0);
    guest_cases(1);
    random_cases(100);
    random_guest_cases(80);
    sv57_cases();
    sv57x4_cases();
    random57_cases(40);
    random57x4_cases(40);
    mxr_cases(FORMAT_SV39X4);
    mxr_cases(FORMAT_SV48X4);
    mxr_cases(FORMAT_SV57X4);
    write_files(image_name, expect_name);
    $finish;
  end

endmodule
