// Directed translation tests, included in tb_top

// Sv39 and Sv48 at V=0, every page size, both sides, then the same again as L1 hits
task automatic test_basic();
  pt_mode_e modes[2] = '{PT_SV39, PT_SV48};
  for (int m = 0; m < 2; m++) begin
    longint unsigned root = pt_new_root(modes[m]);
    longint unsigned va[$];
    longint unsigned pa[$];
    int level[$];
    longint unsigned bits[$];
    int top_level = modes[m] == PT_SV48 ? 3 : 2;
    $display("[%0d] basic: %s", cycle, modes[m] == PT_SV48 ? "Sv48" : "Sv39");
    set_ctx(0, ctx_make(pt_atp(modes[m], root, 3 + m), 0, 0));

    // Mappings: 4K supervisor, 4K user, 2M, 1G, and for Sv48 512G and a negative address
    va = '{
        64'h0000_0000_1000_3000,
        64'h0000_0000_1000_4000,
        64'h0000_0000_2020_0000,
        64'h0000_0008_0000_0000
    };
    pa = '{
        64'h0000_0001_2345_6000,
        64'h0000_0001_2345_8000,
        64'h0000_0002_0040_0000,
        64'h0000_0040_0000_0000
    };
    level = '{0, 0, 1, 2};
    bits = '{PTE_LEAF_RWX, PTE_LEAF_URWX, PTE_LEAF_RWX, PTE_LEAF_RWX | PTE_G};
    if (top_level == 3) begin
      va.push_back(64'h0000_0800_0000_0000);
      pa.push_back(64'h0000_0100_0000_0000);
      level.push_back(3);
      bits.push_back(PTE_LEAF_RWX);
      va.push_back(64'hffff_8000_0000_5000);
      pa.push_back(64'h0000_0001_0000_7000);
      level.push_back(0);
      bits.push_back(PTE_LEAF_RWX);
    end
    foreach (va[i]) void'(pt_map(modes[m], root, va[i], pa[i], level[i], bits[i], cycle));

    // Walk, then hit
    for (int pass = 0; pass < 2; pass++) begin
      foreach (va[i]) begin
        longint unsigned offset = (level[i] == 0) ? 64'h0 : 64'h1234_5000 & (level_span(
            level[i]
        ) - 1);
        int priv = (bits[i] & PTE_U) ? PRIV_U : PRIV_S;
        string what = $sformatf("mode %0d pass %0d mapping %0d", m, pass, i);
        check_map(0, SIDE_D, va[i] + offset + 64'h18, ACC_LOAD, priv, 0, pa[i] + offset, level_size(
                  level[i]), 0, {what, " load"});
        check_map(0, SIDE_D, va[i] + offset + 64'h20, ACC_STORE, priv, 0, pa[i] + offset,
                  level_size(level[i]), 0, {what, " store"});
        check_map(0, SIDE_I, va[i] + offset, ACC_FETCH, priv, 0, pa[i] + offset, level_size(level[i]
                  ), 0, {what, " fetch"});
      end
    end
  end
endtask

// Every combination of Bare, M-mode and paged stages
task automatic test_bare_modes();
  longint unsigned root = pt_new_root(PT_SV48);
  guest_t g = guest_new(PT_SV48, PT_SV48X4, 7, 9);
  longint unsigned host_vs_root = pt_new_root(PT_SV48);
  int id;
  void'(pt_map(PT_SV48, root, 64'h5000_0000, 64'h3_0000_0000, 0, PTE_LEAF_RWX, cycle));

  // M-mode and Bare satp answer with the identity
  $display("[%0d] bare_modes: V=0", cycle);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  translate(0, SIDE_D, 64'h0000_1234_5678_9abc, ACC_LOAD, PRIV_M, 0, id);
  expect_identity(id, "M-mode with satp Sv48");
  translate(0, SIDE_D, 64'h0000_1234_5678_9abc, ACC_LOAD, PRIV_M, 1, id);
  if (HYP_EN != 0) expect_identity(id, "M-mode ignores V");
  else expect_fault(id, `DZ_FAULT_ACCESS, 0, 0, "V=1 without the hypervisor");
  check_fault(0, SIDE_D, 64'h0100_0000_0000_0000, ACC_LOAD, PRIV_M, 0, `DZ_FAULT_ACCESS, 0, 0,
              "M-mode above the physical range");
  check_map(0, SIDE_D, 64'h5000_0010, ACC_LOAD, PRIV_S, 0, 64'h3_0000_0000, `DZ_SIZE_4K, 0,
            "S-mode with satp Sv48");
  set_ctx(0, ctx_make(0, 0, 0));
  translate(0, SIDE_D, 64'h5000_0010, ACC_LOAD, PRIV_S, 0, id);
  expect_identity(id, "S-mode with satp Bare");
  translate(0, SIDE_I, 64'h0000_00ff_ffff_f000, ACC_FETCH, PRIV_U, 0, id);
  expect_identity(id, "U-mode fetch with satp Bare");

  // Unsupported and non-canonical
  set_ctx(0, ctx_make((64'd11 << 60) | (root >> 12), 0, 0));
  check_fault(0, SIDE_D, 64'h5000_0010, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_ACCESS, 0, 0,
              "satp mode 11 is not supported");
  set_ctx(0, ctx_make(pt_atp(PT_SV39, root, 1), 0, 0));
  check_fault(0, SIDE_D, 64'h0000_0080_0000_0000, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "Sv39 non-canonical");
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  check_fault(0, SIDE_D, 64'h0001_0000_0000_0000, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "Sv48 non-canonical");
  if (HYP_EN == 0) return;

  // V=1: both Bare is the identity
  $display("[%0d] bare_modes: V=1", cycle);
  set_ctx(0, ctx_make(0, 0, 0));
  translate(0, SIDE_D, 64'h0000_0012_3456_7000, ACC_LOAD, PRIV_S, 1, id);
  expect_identity(id, "V=1 vsatp and hgatp Bare");

  // G-stage only
  void'(pt_map(PT_SV48X4, g.groot, 64'h1_0000_0000, 64'h5_0000_1000, 0, PTE_GSTAGE, cycle));
  set_ctx(0, ctx_make(0, 0, pt_atp(PT_SV48X4, g.groot, g.vmid)));
  check_map(0, SIDE_D, 64'h1_0000_0abc, ACC_LOAD, PRIV_S, 1, 64'h5_0000_1000, `DZ_SIZE_4K, 0,
            "V=1 vsatp Bare, hgatp Sv48x4");
  check_fault(0, SIDE_D, 64'h1_0000_1abc, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_GUEST, 64'h1_0000_1abc, 0,
              "V=1 G-stage only, unmapped GPA");
  check_fault(0, SIDE_D, 64'h0004_0000_0000_0000, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_GUEST,
              64'h0004_0000_0000_0000, 0, "V=1 G-stage only, GPA beyond Sv48x4");
  set_ctx(0, ctx_make(0, 0, pt_atp(PT_SV39X4, g.groot, g.vmid)));
  check_fault(0, SIDE_D, 64'h0000_0200_0000_0000, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_GUEST,
              64'h0000_0200_0000_0000, 0, "V=1 G-stage only, GPA beyond Sv39x4");
  set_ctx(0, ctx_make(0, 0, (64'd11 << 60) | (g.groot >> 12)));
  check_fault(0, SIDE_D, 64'h1_0000_0abc, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_ACCESS, 0, 0,
              "V=1 vsatp Bare, hgatp mode 11");

  // VS stage only, guest-physical is host-physical
  void'(pt_map(PT_SV48, host_vs_root, 64'h7000_0000, 64'h6_0000_3000, 0, PTE_LEAF_RWX, cycle));
  set_ctx(0, ctx_make(0, pt_atp(PT_SV48, host_vs_root, 4), 0));
  check_map(0, SIDE_D, 64'h7000_0008, ACC_LOAD, PRIV_S, 1, 64'h6_0000_3000, `DZ_SIZE_4K, 0,
            "V=1 vsatp Sv48, hgatp Bare");
  set_ctx(0, ctx_make(0, (64'd11 << 60) | (host_vs_root >> 12), 0));
  check_fault(0, SIDE_D, 64'h7000_0008, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_ACCESS, 0, 0,
              "V=1 vsatp mode 11");

  // Both stages
  void'(guest_map(
      g, 64'h7000_0000, 64'h1_0010_0000, 0, PTE_LEAF_RWX, 64'h6_1000_0000, 0, PTE_GSTAGE
  ));
  set_ctx(0, guest_ctx(g));
  check_map(0, SIDE_D, 64'h7000_0040, ACC_LOAD, PRIV_S, 1, 64'h6_1000_0000, `DZ_SIZE_4K, 0,
            "V=1 vsatp Sv48, hgatp Sv48x4");
  set_ctx(0, ctx_make(0, pt_atp(PT_SV48, g.vsroot, g.asid), (64'd11 << 60) | (g.groot >> 12)));
  check_fault(0, SIDE_D, 64'h7000_0040, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_ACCESS, 0, 0,
              "V=1 vsatp Sv48, hgatp mode 11");
endtask

// Nested translation with every pairing of leaf sizes
task automatic test_two_stage();
  pt_mode_e vsmodes[2] = '{PT_SV39, PT_SV48};
  pt_mode_e gmodes [2] = '{PT_SV39X4, PT_SV48X4};
  if (HYP_EN == 0) begin
    check_fault(0, SIDE_D, 64'h1000, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_ACCESS, 0, 0,
                "V=1 without the hypervisor");
    return;
  end
  for (int m = 0; m < 4; m++) begin
    guest_t g = guest_new(vsmodes[m%2], gmodes[m/2], 10 + m, 20 + m);
    int vs_levels[3] = '{0, 1, 0};
    int g_levels[3] = '{0, 0, 1};
    $display("[%0d] two_stage: VS mode %0d, G mode %0d", cycle, m % 2, m / 2);
    set_ctx(0, guest_ctx(g));
    for (int k = 0; k < 3; k++) begin
      longint unsigned va = 64'h0000_0000_2000_0000 + 64'h0100_0000 * k;
      longint unsigned gpa = 64'h0000_0001_0000_0000 + 64'h0100_0000 * k;
      longint unsigned pa = 64'h0000_0007_0000_0000 + 64'h0100_0000 * k + 64'h0020_0000 * m;
      longint unsigned offset = 64'h0001_5000;
      int size = vs_levels[k] < g_levels[k] ? vs_levels[k] : g_levels[k];
      longint unsigned pa_expected;
      void'(guest_map(g, va, gpa, vs_levels[k], PTE_LEAF_URWX, pa, g_levels[k], PTE_GSTAGE));

      // A VS leaf smaller than its G leaf needs G mappings of the offset too
      if (vs_levels[k] == 0) offset = 64'h0;
      if (g_levels[k] == 0 && vs_levels[k] == 1)
        void'(pt_map(g.gmode, g.groot, gpa + offset, pa + offset, 0, PTE_GSTAGE, cycle));
      pa_expected = pa + offset;
      check_map(0, SIDE_D, va + offset + 64'h10, ACC_LOAD, PRIV_U, 1, pa_expected, level_size(size),
                0, $sformatf("nested %0d leaf pair %0d load", m, k));
      check_map(0, SIDE_I, va + offset + 64'h10, ACC_FETCH, PRIV_U, 1, pa_expected, level_size(size
                ), 0, $sformatf("nested %0d leaf pair %0d fetch", m, k));
      check_map(0, SIDE_D, va + offset + 64'h10, ACC_STORE, PRIV_U, 1, pa_expected, level_size(size
                ), 0, $sformatf("nested %0d leaf pair %0d hit", m, k));
    end
  end
endtask

// Every fault cause at V=0
task automatic test_faults();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned base = 64'h0000_0000_4000_0000;
  longint unsigned page[$];
  longint unsigned pte[$];
  int kinds[$];
  int access[$];
  int priv[$];
  string what[$];
  ctx_t ctx = ctx_make(pt_atp(PT_SV48, root, 2), 0, 0);
  int id;
  longint unsigned addr;
  longint unsigned table_pte;
  $display("[%0d] faults: V=0 PTE cases", cycle);
  set_ctx(0, ctx);

  // One 4K page per case, with the case's leaf
  pte = '{
      0,
      PTE_V | PTE_W | PTE_A | PTE_D,
      PTE_LEAF_RWX | (64'h1 << 54),
      PTE_V | PTE_R | PTE_A,
      PTE_V | PTE_R | PTE_W | PTE_A | PTE_D,
      PTE_LEAF_URWX,
      PTE_LEAF_RWX,
      PTE_LEAF_URWX,
      PTE_V | PTE_X | PTE_A,
      PTE_LEAF_RWX | (64'h3 << 61),
      PTE_LEAF_RWX | PTE_N,
      PTE_V
  };
  kinds = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  access = '{
      ACC_LOAD,
      ACC_LOAD,
      ACC_LOAD,
      ACC_STORE,
      ACC_FETCH,
      ACC_LOAD,
      ACC_LOAD,
      ACC_FETCH,
      ACC_LOAD,
      ACC_LOAD,
      ACC_LOAD,
      ACC_LOAD
  };
  priv = '{
      PRIV_S,
      PRIV_S,
      PRIV_S,
      PRIV_S,
      PRIV_S,
      PRIV_S,
      PRIV_U,
      PRIV_S,
      PRIV_S,
      PRIV_S,
      PRIV_S,
      PRIV_S
  };
  what = '{
      "invalid leaf",
      "W without R",
      "reserved bits",
      "store to read-only",
      "fetch without X",
      "S load of a U page without SUM",
      "U load of an S page",
      "S fetch of a U page",
      "load of execute-only without MXR",
      "PBMT 3",
      "N with PPN[3:0] not 1000",
      "non-leaf at level 0"
  };
  foreach (pte[i]) begin
    addr = pt_walk_make(PT_SV48, root, base + 64'h1000 * i, 0, cycle);
    mem_write(addr, pt_make_pte(64'h9_0000_0000 + 64'h1000 * i, pte[i]), cycle);
  end
  foreach (pte[i])
    check_fault(0, SIDE_D, base + 64'h1000 * i + 64'h40, access[i], priv[i], 0, kinds[i], 0, 0,
                what[i]);

  // SUM and MXR allow what they allow
  ctx.sum = 1'b1;
  ctx.mxr = 1'b1;
  set_ctx(0, ctx);
  check_map(0, SIDE_D, base + 64'h5000, ACC_LOAD, PRIV_S, 0, 64'h9_0000_5000, `DZ_SIZE_4K, 0,
            "S load of a U page with SUM");
  check_fault(0, SIDE_I, base + 64'h7000, ACC_FETCH, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "S fetch of a U page with SUM");
  check_map(0, SIDE_D, base + 64'h8000, ACC_LOAD, PRIV_S, 0, 64'h9_0000_8000, `DZ_SIZE_4K, 0,
            "load of execute-only with MXR");
  ctx.sum = 1'b0;
  ctx.mxr = 1'b0;
  set_ctx(0, ctx);

  // Non-leaf PTE faults and a misaligned superpage
  $display("[%0d] faults: non-leaf and misaligned", cycle);
  addr = base + 64'h0020_0000;
  void'(pt_map(PT_SV48, root, addr, 64'h9_1000_0000, 0, PTE_LEAF_RWX, cycle));
  table_pte = pt_find(PT_SV48, root, addr, 1);
  mem_write(table_pte, mem_read(table_pte) | PTE_A, cycle);
  check_fault(0, SIDE_D, addr, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0, "non-leaf with A");
  addr = base + 64'h0040_0000;
  void'(pt_map(PT_SV48, root, addr, 64'h9_2000_0000, 0, PTE_LEAF_RWX, cycle));
  table_pte = pt_find(PT_SV48, root, addr, 1);
  mem_write(table_pte, mem_read(table_pte) | (64'h1 << 61), cycle);
  check_fault(0, SIDE_D, addr, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0, "non-leaf with PBMT");
  void'(pt_map(PT_SV48, root, base + 64'h0060_0000, 64'h9_3000_1000, 1, PTE_LEAF_RWX, cycle));
  check_fault(0, SIDE_D, base + 64'h0060_0000, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "misaligned 2M superpage");
  void'(pt_map(
      PT_SV48, root, 64'h0000_0080_0000_0000, 64'h9_4000_0000 + 64'h20_0000, 2, PTE_LEAF_RWX, cycle
  ));
  check_fault(0, SIDE_D, 64'h0000_0080_0000_0000, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "misaligned 1G superpage");
  void'(pt_map(
      PT_SV48, root, base + 64'h0080_0000, 64'h9_5000_0000, 1, PTE_LEAF_RWX | PTE_N, cycle
  ));
  check_fault(0, SIDE_D, base + 64'h0080_0000, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "N on a 2M leaf");

  // A and D with updates disabled, and PBMT with PBMTE clear
  $display("[%0d] faults: A/D and PBMT disabled", cycle);
  void'(pt_map(
      PT_SV48, root, base + 64'h00a0_0000, 64'h9_6000_0000, 0, PTE_V | PTE_R | PTE_W, cycle
  ));
  void'(pt_map(
      PT_SV48, root, base + 64'h00a0_1000, 64'h9_6000_1000, 0, PTE_V | PTE_R | PTE_W | PTE_A, cycle
  ));
  void'(pt_map(
      PT_SV48, root, base + 64'h00a0_2000, 64'h9_6000_2000, 0, PTE_LEAF_RWX | PTE_PBMT_NC, cycle
  ));
  ctx.madue  = 1'b0;
  ctx.mpbmte = 1'b0;
  set_ctx(0, ctx);
  check_fault(0, SIDE_D, base + 64'h00a0_0000, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "A clear, ADUE clear");
  check_fault(0, SIDE_D, base + 64'h00a0_1000, ACC_STORE, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "store with D clear, ADUE clear");
  check_map(0, SIDE_D, base + 64'h00a0_1000, ACC_LOAD, PRIV_S, 0, 64'h9_6000_1000, `DZ_SIZE_4K, 0,
            "load with D clear, ADUE clear");
  check_fault(0, SIDE_D, base + 64'h00a0_2000, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "PBMT NC with PBMTE clear");
  ctx.madue  = 1'b1;
  ctx.mpbmte = 1'b1;
  set_ctx(0, ctx);

  // AXI errors on a PTE read
  $display("[%0d] faults: AXI errors", cycle);
  for (int e = 2; e <= 3; e++) begin
    addr = base + 64'h00c0_0000 + 64'h1000 * e;
    table_pte = pt_map(PT_SV48, root, addr, 64'h9_7000_0000, 0, PTE_LEAF_RWX, cycle);
    mem_set_error(table_pte, e);
    check_fault(0, SIDE_D, addr, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_ACCESS, 0, 0,
                e == 2 ? "SLVERR on the leaf read" : "DECERR on the leaf read");
    mem_set_error(table_pte, 0);
    check_map(0, SIDE_D, addr, ACC_LOAD, PRIV_S, 0, 64'h9_7000_0000, `DZ_SIZE_4K, 0,
              "after the error is removed, nothing was cached");
  end

  // Use a root entry that no walk has read, so no walk cache holds it
  addr = 64'h0000_7000_0000_0000;
  void'(pt_map(PT_SV48, root, addr, 64'h9_7000_1000, 0, PTE_LEAF_RWX, cycle));
  table_pte = pt_find(PT_SV48, root, addr, 3);
  mem_set_error(table_pte, 3);
  check_fault(0, SIDE_D, addr, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_ACCESS, 0, 0,
              "DECERR on the root read");
  mem_set_error(table_pte, 0);
  if (HYP_EN != 0) test_guest_faults();
endtask

// Faults of the two-stage walk
task automatic test_guest_faults();
  guest_t g = guest_new(PT_SV48, PT_SV48X4, 5, 6);
  longint unsigned va = 64'h0000_0000_3000_0000;
  longint unsigned gpa = 64'h0000_0001_2000_0000;
  longint unsigned leaf_gpa;
  longint unsigned g_pte;
  ctx_t ctx = guest_ctx(g);
  $display("[%0d] faults: V=1", cycle);
  set_ctx(0, ctx);

  // Unmapped G leaf for the final GPA, with the offset in the reported address
  void'(pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa, 0, PTE_LEAF_URWX, cycle));
  check_fault(0, SIDE_D, va + 64'h123, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_GUEST, gpa + 64'h123, 0,
              "G stage misses the final GPA");

  // G leaf without U, then without W for a store
  void'(pt_map(g.gmode, g.groot, gpa, 64'h8_0000_0000, 0, PTE_GSTAGE & ~PTE_U, cycle));
  check_fault(0, SIDE_D, va + 64'h8, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_GUEST, gpa + 64'h8, 0,
              "G leaf without U");
  void'(pt_map(g.gmode, g.groot, gpa, 64'h8_0000_0000, 0, PTE_GSTAGE & ~PTE_W, cycle));
  check_fault(0, SIDE_D, va + 64'h10, ACC_STORE, PRIV_U, 1, `DZ_FAULT_GUEST, gpa + 64'h10, 0,
              "store to a G leaf without W");
  check_map(0, SIDE_D, va + 64'h10, ACC_LOAD, PRIV_U, 1, 64'h8_0000_0000, `DZ_SIZE_4K, 0,
            "load of a G leaf without W");

  // VS leaf faults stay page faults
  void'(pt_map_guest(
      g.vsmode, g.vsroot, g.gmode, g.groot, va + 64'h1000, gpa, 0, PTE_LEAF_RWX, cycle
  ));
  check_fault(0, SIDE_D, va + 64'h1000, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_PAGE, 0, 0,
              "U load of a VS supervisor page");

  // G-stage fault on a VS non-leaf read reports the PTE's GPA as implicit
  va = 64'h0000_0000_3100_0000;
  leaf_gpa = pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa, 0, PTE_LEAF_URWX, cycle);
  g_pte = pt_find(g.gmode, g.groot, leaf_gpa, 0);
  mem_write(g_pte, 0, cycle);
  check_fault(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_GUEST, leaf_gpa, 1,
              "G-stage fault on the VS leaf table read");
  check_fault(0, SIDE_I, va, ACC_FETCH, PRIV_U, 1, `DZ_FAULT_GUEST, leaf_gpa, 1,
              "G-stage fault on the VS leaf table read, fetch");

  // VS A/D update needs G-stage write permission
  va = 64'h0000_0000_3200_0000;
  leaf_gpa = pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa, 0,
                          PTE_V | PTE_R | PTE_W | PTE_U, cycle);
  g_pte = pt_find(g.gmode, g.groot, leaf_gpa, 0);
  mem_write(g_pte, mem_read(g_pte) & ~PTE_W, cycle);
  if (SVADU_EN != 0)
    check_fault(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_GUEST, leaf_gpa, 1,
                "VS A update on a G page without W");
  else
    check_fault(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_PAGE, 0, 0,
                "VS leaf with A clear and no Svadu");

  // GPA out of Sv39x4 range from a VS leaf
  g = guest_new(PT_SV48, PT_SV39X4, 5, 7);
  set_ctx(0, guest_ctx(g));
  va = 64'h0000_0000_3300_0000;
  void'(pt_map_guest(
      g.vsmode, g.vsroot, g.gmode, g.groot, va, 64'h0000_0200_0000_0000, 0, PTE_LEAF_URWX, cycle
  ));
  check_fault(0, SIDE_D, va + 64'h44, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_GUEST, 64'h0000_0200_0000_0044,
              0, "GPA beyond Sv39x4 from a VS leaf");
endtask

// Svnapot 64 KiB pages
task automatic test_napot();
  longint unsigned root = pt_new_root(PT_SV39);
  longint unsigned va = 64'h0000_0000_5001_0000;
  longint unsigned pa = 64'h0000_0003_0045_0000;
  int id;
  $display("[%0d] napot", cycle);
  set_ctx(0, ctx_make(pt_atp(PT_SV39, root, 1), 0, 0));
  void'(pt_map_napot(PT_SV39, root, va, pa, PTE_LEAF_RWX, cycle));
  for (int k = 0; k < 3; k++) begin
    longint unsigned offset = 64'h1000 * (k * 7);
    translate(0, SIDE_D, va + offset + 64'h8, ACC_LOAD, PRIV_S, 0, id);
    if (SVNAPOT_EN != 0) expect_ok(id, pa + offset, `DZ_SIZE_64K, 0, "NAPOT 64K page");
    else expect_fault(id, `DZ_FAULT_PAGE, 0, 0, "N set without Svnapot");
  end
endtask

// Svpbmt types at one and two stages
task automatic test_pbmt();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_6000_0000;
  $display("[%0d] pbmt", cycle);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  void'(pt_map(PT_SV48, root, va, 64'h3_1000_0000, 0, PTE_LEAF_RWX | PTE_PBMT_NC, cycle));
  void'(pt_map(
      PT_SV48, root, va + 64'h1000, 64'h3_1000_1000, 0, PTE_LEAF_RWX | PTE_PBMT_IO, cycle
  ));
  void'(pt_map(
      PT_SV48, root, va + 64'h20_0000, 64'h3_1020_0000, 1, PTE_LEAF_RWX | PTE_PBMT_IO, cycle
  ));
  check_map(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, 64'h3_1000_0000, `DZ_SIZE_4K, 1, "PBMT NC");
  check_map(0, SIDE_D, va + 64'h1000, ACC_LOAD, PRIV_S, 0, 64'h3_1000_1000, `DZ_SIZE_4K, 2,
            "PBMT IO");
  check_map(0, SIDE_D, va + 64'h20_3000, ACC_LOAD, PRIV_S, 0, 64'h3_1020_3000, `DZ_SIZE_2M, 2,
            "PBMT IO on 2M");
  if (HYP_EN != 0) begin
    guest_t g = guest_new(PT_SV48, PT_SV48X4, 1, 3);
    ctx_t   ctx = guest_ctx(g);
    set_ctx(0, ctx);
    void'(guest_map(
        g, va, 64'h1_4000_0000, 0, PTE_LEAF_URWX | PTE_PBMT_NC, 64'h3_2000_0000, 0, PTE_GSTAGE
    ));
    void'(guest_map(
        g,
        va + 64'h1000,
        64'h1_4000_1000,
        0,
        PTE_LEAF_URWX | PTE_PBMT_NC,
        64'h3_2000_1000,
        0,
        PTE_GSTAGE | PTE_PBMT_IO
    ));
    void'(guest_map(
        g,
        va + 64'h2000,
        64'h1_4000_2000,
        0,
        PTE_LEAF_URWX,
        64'h3_2000_2000,
        0,
        PTE_GSTAGE | PTE_PBMT_NC
    ));
    check_map(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, 64'h3_2000_0000, `DZ_SIZE_4K, 1,
              "VS NC over G PMA");
    check_map(0, SIDE_D, va + 64'h1000, ACC_LOAD, PRIV_U, 1, 64'h3_2000_1000, `DZ_SIZE_4K, 1,
              "VS NC overrides G IO");
    check_map(0, SIDE_D, va + 64'h2000, ACC_LOAD, PRIV_U, 1, 64'h3_2000_2000, `DZ_SIZE_4K, 1,
              "G NC under VS PMA");

    // A PBMTE change needs a fence before cached entries follow it, so use fresh pages
    void'(guest_map(
        g,
        va + 64'h3000,
        64'h1_4000_3000,
        0,
        PTE_LEAF_URWX | PTE_PBMT_NC,
        64'h3_2000_3000,
        0,
        PTE_GSTAGE
    ));
    void'(guest_map(
        g,
        va + 64'h4000,
        64'h1_4000_4000,
        0,
        PTE_LEAF_URWX,
        64'h3_2000_4000,
        0,
        PTE_GSTAGE | PTE_PBMT_NC
    ));
    ctx.hpbmte = 1'b0;
    set_ctx(0, ctx);
    check_fault(0, SIDE_D, va + 64'h3000, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_PAGE, 0, 0,
                "VS PBMT with henvcfg.PBMTE clear");
    ctx.hpbmte = 1'b1;
    ctx.mpbmte = 1'b0;
    set_ctx(0, ctx);
    check_fault(0, SIDE_D, va + 64'h4000, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_GUEST, 64'h1_4000_4000, 0,
                "G PBMT with menvcfg.PBMTE clear");
  end
endtask

// Hardware A/D updates, and an AtomicCompare that loses to the other agent
task automatic test_ad();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_7000_0000;
  longint unsigned pte_addr;
  longint unsigned pte;
  int id;
  $display("[%0d] ad: updates", cycle);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  pte_addr = pt_map(PT_SV48, root, va, 64'h3_3000_0000, 0, PTE_V | PTE_R | PTE_W, cycle);
  translate(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
  if (SVADU_EN == 0) begin
    expect_fault(id, `DZ_FAULT_PAGE, 0, 0, "A clear without Svadu");
    check(mem_edit_count(pte_addr) == 1, "no AtomicCompare without Svadu");
    return;
  end
  expect_ok(id, 64'h3_3000_0000, `DZ_SIZE_4K, 0, "load with A clear");
  pte = mem_read(pte_addr);
  check((pte & PTE_A) != 0 && (pte & PTE_D) == 0, $sformatf("load sets A only, PTE now %h", pte));
  translate(0, SIDE_D, va + 8, ACC_STORE, PRIV_S, 0, id);
  expect_ok(id, 64'h3_3000_0000, `DZ_SIZE_4K, 0, "store with D clear");
  pte = mem_read(pte_addr);
  check((pte & PTE_A) != 0 && (pte & PTE_D) != 0, $sformatf("store sets D, PTE now %h", pte));
  check_map(0, SIDE_D, va + 16, ACC_STORE, PRIV_S, 0, 64'h3_3000_0000, `DZ_SIZE_4K, 0,
            "store after D set");

  // The agent sets A itself while the compare is in flight: the retry finds A set
  $display("[%0d] ad: compare loses, new PTE allows", cycle);
  pte_addr = pt_map(PT_SV48, root, va + 64'h1000, 64'h3_3000_1000, 0, PTE_V | PTE_R | PTE_W, cycle);
  axi_cfg[slice_of(va+64'h1000)].atomic_delay = 5;
  u_agent.edit_on_atomic(pte_addr, pt_make_pte(64'h3_3000_5000, PTE_V | PTE_R | PTE_W | PTE_A));
  translate(0, SIDE_D, va + 64'h1000, ACC_LOAD, PRIV_S, 0, id);
  check(u_agent.armed_fired == 1, "the agent edited the PTE under the AtomicCompare");
  expect_ok(id, 64'h3_3000_5000, `DZ_SIZE_4K, 0, "result follows the agent's PTE");

  // The agent clears W under a store's D update: the retry faults
  $display("[%0d] ad: compare loses, new PTE faults", cycle);
  pte_addr = pt_map(PT_SV48, root, va + 64'h2000, 64'h3_3000_2000, 0, PTE_V | PTE_R | PTE_W | PTE_A,
                    cycle);
  u_agent.edit_on_atomic(pte_addr, pt_make_pte(64'h3_3000_2000, PTE_V | PTE_R | PTE_A));
  translate(0, SIDE_D, va + 64'h2000, ACC_STORE, PRIV_S, 0, id);
  check(u_agent.armed_fired == 2, "the agent edited the second PTE under the AtomicCompare");
  expect_fault(id, `DZ_FAULT_PAGE, 0, 0, "store after the agent cleared W");
  pte = mem_read(pte_addr);
  check((pte & PTE_D) == 0, $sformatf("D not set after the lost compare, PTE %h", pte));

  // AXI errors on the AtomicCompare
  $display("[%0d] ad: AXI error on the compare", cycle);
  axi_cfg[slice_of(va+64'h1000)].atomic_delay = 0;
  pte_addr = pt_map(PT_SV48, root, va + 64'h3000, 64'h3_3000_3000, 0, PTE_V | PTE_R | PTE_W, cycle);
  translate(0, SIDE_D, va + 64'h3000, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, 64'h3_3000_3000, `DZ_SIZE_4K, 0, "load sets A before the error case");
  mem_set_error(pte_addr, 2);
  mem_write(pte_addr, mem_read(pte_addr) & ~PTE_A, cycle);
  translate(0, SIDE_D, va + 64'h3008, ACC_STORE, PRIV_S, 0, id);
  expect_fault(id, `DZ_FAULT_ACCESS, 0, 0, "SLVERR on the PTE read or compare");
  mem_set_error(pte_addr, 0);
endtask

// Context switches with requests in flight
task automatic test_ctx_switch();
  longint unsigned root_a = pt_new_root(PT_SV48);
  longint unsigned root_b = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_1800_0000;
  int ids_a[$];
  int ids_b[$];
  int id;
  $display("[%0d] ctx_switch", cycle);
  for (int k = 0; k < 8; k++) begin
    void'(pt_map(
        PT_SV48, root_a, va + 64'h1000 * k, 64'h4_0000_0000 + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    ));
    void'(pt_map(
        PT_SV48, root_b, va + 64'h1000 * k, 64'h4_1000_0000 + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    ));
  end
  for (int s = 0; s < NUM_SLICES; s++) axi_cfg[s].r_latency_min = 30;
  for (int s = 0; s < NUM_SLICES; s++) axi_cfg[s].r_latency_max = 60;

  // Requests under A, switch to B with them in flight, requests under B
  ctx_push(0, ctx_make(pt_atp(PT_SV48, root_a, 1), 0, 0));
  for (int k = 0; k < 8; k++) begin
    issue(0, k % 2, va + 64'h1000 * k, k % 2 ? ACC_LOAD : ACC_FETCH, PRIV_S, 0, id);
    ids_a.push_back(id);
  end
  ctx_push(0, ctx_make(pt_atp(PT_SV48, root_b, 2), 0, 0));
  for (int k = 0; k < 8; k++) begin
    issue(0, k % 2, va + 64'h1000 * k, k % 2 ? ACC_LOAD : ACC_FETCH, PRIV_S, 0, id);
    ids_b.push_back(id);
  end
  ctx_push(0, ctx_make(pt_atp(PT_SV48, root_a, 1), 0, 0));
  foreach (ids_a[k]) wait_req(ids_a[k]);
  foreach (ids_b[k]) wait_req(ids_b[k]);
  foreach (ids_a[k])
    expect_ok(ids_a[k], 64'h4_0000_0000 + 64'h1000 * k, `DZ_SIZE_4K, 0, "request under A");
  foreach (ids_b[k])
    expect_ok(ids_b[k], 64'h4_1000_0000 + 64'h1000 * k, `DZ_SIZE_4K, 0, "request under B");
  bfm_defaults();
endtask

// Registers
task automatic test_apb();
  logic [31:0] build;
  logic [31:0] sizes;
  longint unsigned count_before;
  longint unsigned count_after;
  bit error;
  int id;
  $display("[%0d] apb", cycle);
  build = 32'(NUM_CORES) | (32'(NUM_SLICES) << 4) | (32'(HYP_EN) << 8) | (32'(SVADU_EN) << 9) |
        (32'(SVNAPOT_EN) << 10) | (32'(PARITY_EN) << 11);

  // Supported modes: Sv39, Sv48 and Sv57 always, their x4 forms with two-stage translation
  build |= (32'h7 << 12) | ((HYP_EN != 0 ? 32'h7 : 32'h0) << 16);
  sizes = 32'(DTLB_ENTRIES) | (32'(ITLB_ENTRIES) << 8) | (32'(SP_ENTRIES) << 16) |
        (32'(MSHR_ENTRIES) << 24);

  // Compare with the values of the interface specification, section Configuration registers
  apb_expect(12'h000, 32'h445A_544C, '1, 0, "ID");
  apb_expect(12'h004, 32'h0001_0000, '1, 0, "VERSION");
  apb_expect(`DZ_REG_BUILD, build, '1, 0, "BUILD");
  apb_expect(`DZ_REG_SIZES, sizes, '1, 0, "SIZES");
  apb_expect(`DZ_REG_CTRL, 32'h1, 32'h3, 0, "CTRL reset");
  apb_expect(`DZ_REG_STATUS, 32'h0, 32'hf1, 0, "STATUS idle");
  for (int c = 0; c < NUM_CORES; c++)
    apb_expect(12'(`DZ_REG_DOMAIN_BASE + 4 * c), 32'(c), 32'h7, 0, "DOMAIN reset");
  if (NUM_CORES < 8)
    apb_expect(12'(`DZ_REG_DOMAIN_BASE + 4 * NUM_CORES), 0, '1, 1, "DOMAIN beyond NUM_CORES");
  apb_expect(`DZ_REG_PARITY_COUNT, 0, '1, 0, "PARITY_COUNT");
  apb_expect(12'h0fc, 0, '1, 1, "unmapped read");

  // Writes: DOMAIN, strobes, read-only and unmapped
  u_apb.write(12'(`DZ_REG_DOMAIN_BASE), 32'h5, 4'hf, error);
  check(!error, "DOMAIN write accepted");
  apb_expect(12'(`DZ_REG_DOMAIN_BASE), 32'h5, 32'h7, 0, "DOMAIN written");
  u_apb.write(12'(`DZ_REG_DOMAIN_BASE), 32'h2, 4'h0, error);
  apb_expect(12'(`DZ_REG_DOMAIN_BASE), 32'h5, 32'h7, 0, "DOMAIN write without strobes");
  u_apb.write(12'(`DZ_REG_DOMAIN_BASE), 32'h0, 4'hf, error);
  u_apb.write(`DZ_REG_ID, 32'h0, 4'hf, error);
  check(error, "write to ID gives PSLVERR");
  apb_expect(`DZ_REG_ID, 32'h445A_544C, '1, 0, "ID after write");
  u_apb.write(12'h0f8, 32'h0, 4'hf, error);
  check(error, "write to an unmapped address gives PSLVERR");

  // Counters count lookups, hits and walks
  apb_counter(`DZ_CNT_LOOKUPS, count_before);
  begin
    longint unsigned root = pt_new_root(PT_SV48);
    void'(pt_map(PT_SV48, root, 64'h1000_0000, 64'h2_0000_0000, 0, PTE_LEAF_RWX, cycle));
    set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
    translate(0, SIDE_D, 64'h1000_0000, ACC_LOAD, PRIV_S, 0, id);
    translate(0, SIDE_D, 64'h1000_0008, ACC_LOAD, PRIV_S, 0, id);
  end
  apb_counter(`DZ_CNT_LOOKUPS, count_after);
  check(count_after - count_before == 2, $sformatf(
        "lookup counter rose by %0d, expected 2", count_after - count_before));
  apb_counter(`DZ_CNT_WALKS, count_after);
  check(count_after >= 1, $sformatf("walk counter %0d", count_after));
  u_apb.write(`DZ_REG_CTRL, 32'h3, 4'hf, error);
  apb_counter(`DZ_CNT_LOOKUPS, count_after);
  check(count_after == 0, $sformatf("lookup counter after COUNT_CLEAR is %0d", count_after));
  u_apb.write(`DZ_REG_CTRL, 32'h0, 4'hf, error);
  translate(0, SIDE_D, 64'h1000_0010, ACC_LOAD, PRIV_S, 0, id);
  apb_counter(`DZ_CNT_LOOKUPS, count_after);
  check(count_after == 0, $sformatf("lookup counter with COUNT_EN clear is %0d", count_after));
  u_apb.write(`DZ_REG_CTRL, 32'h1, 4'hf, error);
endtask

// Reset in mid-traffic, then a request in the first cycle after reset
task automatic test_reset();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_2800_0000;
  int id;
  int first;
  longint unsigned release_cycle;
  for (int k = 0; k < 32; k++)
    void'(pt_map(
        PT_SV48, root, va + 64'h1000 * k, 64'h4_2000_0000 + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    ));
  for (int round = 0; round < 3; round++) begin
    $display("[%0d] reset: round %0d", cycle, round);
    for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
    for (int c = 0; c < NUM_CORES; c++)
    for (int k = 0; k < 6; k++)
    issue(c, k % 2, va + 64'h1000 * ((k + c * 3) % 32), ACC_LOAD, PRIV_S, 0, id);
    tick(5 + 7 * round);

    // Reset with work in flight; queue a request for the first cycle count_after it
    tick();
    rst_cmd = 1'b1;
    tick(3);
    bfm_flush();
    first = req_push(0, SIDE_D, 64'h0000_00ff_0000_0000, ACC_LOAD, PRIV_M, 0);
    rst_cmd = 1'b0;
    release_cycle = cycle;
    tick(2);
    check(reqs[first].accepted && reqs[first].accept_cycle == release_cycle + 1, $sformatf(
          "request taken in the first cycle after reset (accepted %0d at %0d, now %0d)",
          reqs[first].accepted,
          reqs[first].accept_cycle,
          cycle
          ));
    wait_req(first);
    expect_identity(first, "M-mode request right after reset");
    wait_idle();
    set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
    check_map(0, SIDE_D, va + 64'h3000, ACC_LOAD, PRIV_S, 0, 64'h4_2000_3000, `DZ_SIZE_4K, 0,
              "translation after reset");
  end
endtask

// Misses of one core's two sides meeting on one page, with faulting primaries
task automatic test_merge();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_5800_0000;
  longint unsigned pte_addr;
  int id_d;
  int id_i;
  slow_memory(30);
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));

  // Store to a read-only page beside a fetch: the store faults, the fetch translates
  $display("[%0d] merge: permission fault of one requester", cycle);
  void'(pt_map(PT_SV48, root, va, 64'h6_0000_0000, 0, PTE_V | PTE_R | PTE_X | PTE_A, cycle));
  issue(0, SIDE_D, va + 64'h8, ACC_STORE, PRIV_S, 0, id_d);
  issue(0, SIDE_I, va + 64'h10, ACC_FETCH, PRIV_S, 0, id_i);
  wait_req(id_d);
  wait_req(id_i);
  expect_fault(id_d, `DZ_FAULT_PAGE, 0, 0, "merge: store to a read-only page");
  expect_ok(id_i, 64'h6_0000_0000, `DZ_SIZE_4K, 0, "merge: fetch of the same page");

  // Invalid leaf and AXI error seen by both sides
  $display("[%0d] merge: invalid leaf and AXI error", cycle);
  void'(pt_map(PT_SV48, root, va + 64'h1000, 64'h6_0000_1000, 0, PTE_X, cycle));
  issue(0, SIDE_D, va + 64'h1008, ACC_LOAD, PRIV_S, 0, id_d);
  issue(0, SIDE_I, va + 64'h1010, ACC_FETCH, PRIV_S, 0, id_i);
  wait_req(id_d);
  wait_req(id_i);
  expect_fault(id_d, `DZ_FAULT_PAGE, 0, 0, "merge: invalid leaf, load");
  expect_fault(id_i, `DZ_FAULT_PAGE, 0, 0, "merge: invalid leaf, fetch");
  pte_addr = pt_map(PT_SV48, root, va + 64'h2000, 64'h6_0000_2000, 0, PTE_LEAF_RWX, cycle);
  mem_set_error(pte_addr, 2);
  issue(0, SIDE_D, va + 64'h2008, ACC_LOAD, PRIV_S, 0, id_d);
  issue(0, SIDE_I, va + 64'h2010, ACC_FETCH, PRIV_S, 0, id_i);
  wait_req(id_d);
  wait_req(id_i);
  expect_fault(id_d, `DZ_FAULT_ACCESS, 0, 0, "merge: AXI error, load");
  expect_fault(id_i, `DZ_FAULT_ACCESS, 0, 0, "merge: AXI error, fetch");
  mem_set_error(pte_addr, 0);
  check_map(0, SIDE_D, va + 64'h2008, ACC_LOAD, PRIV_S, 0, 64'h6_0000_2000, `DZ_SIZE_4K, 0,
            "merge: after the error, nothing was cached");

  // Two addresses in one fresh 2M page at once, then many lookups of it
  $display("[%0d] merge: back-to-back superpage misses", cycle);
  void'(pt_map(PT_SV48, root, va + 64'h20_0000, 64'h6_0020_0000, 1, PTE_LEAF_RWX, cycle));
  issue(0, SIDE_D, va + 64'h20_0000, ACC_LOAD, PRIV_S, 0, id_d);
  issue(0, SIDE_D, va + 64'h21_3000, ACC_LOAD, PRIV_S, 0, id_i);
  wait_req(id_d);
  wait_req(id_i);
  expect_ok(id_d, 64'h6_0020_0000, `DZ_SIZE_2M, 0, "merge: superpage first address");
  expect_ok(id_i, 64'h6_0021_3000, `DZ_SIZE_2M, 0, "merge: superpage second address");
  for (int k = 0; k < 8; k++)
    check_map(0, k % 2, va + 64'h20_0000 + 64'h4_1000 * k, k % 2 ? ACC_LOAD : ACC_FETCH, PRIV_S, 0,
              64'h6_0020_0000 + 64'h4_1000 * k, `DZ_SIZE_2M, 0, "merge: superpage lookups");
  bfm_defaults();
endtask

// SUM and MXR apply to entries already cached, without a fence
task automatic test_sum_mxr();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_5900_0000;
  ctx_t ctx = ctx_make(pt_atp(PT_SV48, root, 1), 0, 0);
  void'(pt_map(PT_SV48, root, va, 64'h6_1000_0000, 0, PTE_LEAF_URWX, cycle));
  void'(pt_map(PT_SV48, root, va + 64'h1000, 64'h6_1000_1000, 0, PTE_V | PTE_X | PTE_A, cycle));
  ctx.sum = 1'b1;
  ctx.mxr = 1'b1;
  set_ctx(0, ctx);
  check_map(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, 64'h6_1000_0000, `DZ_SIZE_4K, 0,
            "S load of a U page with SUM");
  check_map(0, SIDE_D, va + 64'h1000, ACC_LOAD, PRIV_S, 0, 64'h6_1000_1000, `DZ_SIZE_4K, 0,
            "load of execute-only with MXR");
  ctx.sum = 1'b0;
  ctx.mxr = 1'b0;
  set_ctx(0, ctx);
  check_fault(0, SIDE_D, va + 64'h8, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "S load of a cached U page after SUM is cleared");
  check_fault(0, SIDE_D, va + 64'h1008, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0,
              "load of a cached execute-only page after MXR is cleared");
  ctx.sum = 1'b1;
  set_ctx(0, ctx);
  check_map(0, SIDE_D, va + 64'h10, ACC_LOAD, PRIV_S, 0, 64'h6_1000_0000, `DZ_SIZE_4K, 0,
            "S load of the U page with SUM again");
endtask
