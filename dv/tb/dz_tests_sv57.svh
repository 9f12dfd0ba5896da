// Sv57 and Sv57x4 tests, included in tb_top

// Page-table reads of every memory model from a cycle on
function automatic int reads_since(longint unsigned first);
  int reads = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i]) if (!axi_log[s][i].atomic && axi_log[s][i].start_cycle >= first) reads++;
  return reads;
endfunction

// Translate one request and count the page-table reads it caused
task automatic translate_counted(int core, int side, longint unsigned va, int access, int priv,
                                 bit virt, output int id, output int reads);
  longint unsigned first = cycle;
  translate(core, side, va, access, priv, virt, id);
  reads = reads_since(first);
endtask

// Walk, L1 hit and L2 hit of one mapping, each compared with the mapping and the model
task automatic walk_then_hits(longint unsigned va, longint unsigned pa, int size, ctx_t ctx,
                              int walk_reads, string what);
  int id;
  int reads;

  // Walk from the D side
  translate_counted(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id, reads);
  expect_ok(id, pa, size, 0, {what, ", walk"});
  expect_model(id, {what, ", walk (model)"});
  $display("[%0d] sv57_walk: %s walked in %0d cycles with %0d reads", cycle, what, latency(id),
           reads);
  if (walk_reads > 0)
    check(reads == walk_reads, $sformatf(
          "%s: walk made %0d page-table reads, expected %0d", what, reads, walk_reads));

  // Hit the D-side L1 in the next cycle
  translate_counted(0, SIDE_D, va + 64'h8, ACC_STORE, PRIV_S, 0, id, reads);
  expect_ok(id, pa, size, 0, {what, ", L1 hit"});
  check(latency(id) == 1 && reads == 0, $sformatf(
        "%s: L1 hit answered after %0d cycles with %0d reads, expected 1 and 0",
        what,
        latency(
            id
        ),
        reads
        ));

  // Hit the L2 from the I side, whose L1 has not seen the page
  translate_counted(0, SIDE_I, va + 64'h10, ACC_FETCH, PRIV_S, 0, id, reads);
  expect_ok(id, pa, size, 0, {what, ", L2 hit from the I side"});
  expect_model(id, {what, ", L2 hit from the I side (model)"});
  check(present_latency(id) <= 8 && reads == 0, $sformatf(
        "%s: L2 hit from the I side answered %0d cycles after presentation with %0d reads, expected at most 8 and 0",
        what,
        present_latency(
            id
        ),
        reads
        ));

  // Hit the L2 from another core of the same ASID domain
  if (NUM_CORES > 1) begin
    set_ctx(1, ctx);
    translate_counted(1, SIDE_D, va + 64'h18, ACC_LOAD, PRIV_S, 0, id, reads);
    expect_ok(id, pa, size, 0, {what, ", L2 hit from core 1"});
    check(present_latency(id) <= 8 && reads == 0, $sformatf(
          "%s: L2 hit from core 1 answered %0d cycles after presentation with %0d reads, expected at most 8 and 0",
          what,
          present_latency(
              id
          ),
          reads
          ));
  end
endtask

// Sv57 walks of every page size, 256T included, then their L1 and L2 hits
task automatic test_sv57_walk();
  longint unsigned root = pt_new_root(PT_SV57);
  ctx_t ctx = ctx_make(pt_atp(PT_SV57, root, corner_id()), 0, 0);
  longint unsigned va[$];
  longint unsigned pa[$];
  int level[$];
  int reads[$];
  axi_log_on = 1'b1;
  share_domain(1'b1);
  set_ctx(0, ctx);

  // A 4K page from empty caches reads all five levels, a 256T leaf only the root
  va = '{
      64'h0000_0000_1000_3000,
      64'h0001_0000_0000_0000,
      64'h0000_0000_2020_0000,
      64'h0000_0008_0000_0000,
      64'h0000_0800_0000_0000,
      64'h00ff_ffff_ffff_f000,
      64'hff00_0000_0000_5000,
      64'hffff_ffff_ffff_f000
  };
  pa = '{
      64'h0000_0001_2345_6000,
      64'h0002_0000_0000_0000,
      64'h0000_0002_0040_0000,
      64'h0000_0040_0000_0000,
      64'h0000_1000_0000_0000,
      64'h0000_0003_0000_1000,
      64'h0000_0003_0000_2000,
      64'h0000_0003_0000_3000
  };
  level = '{0, 4, 1, 2, 3, 0, 0, 0};
  reads = '{5, 1, 0, 0, 0, 0, 0, 0};
  foreach (va[i]) void'(pt_map(PT_SV57, root, va[i], pa[i], level[i], PTE_LEAF_RWX, cycle));
  foreach (va[i]) begin
    longint unsigned offset = 64'h1234_5678_9000 & (level_span(level[i]) - 1);
    $display("[%0d] sv57_walk: mapping %0d, va %h, level %0d", cycle, i, va[i], level[i]);
    walk_then_hits(va[i] + offset, pa[i] + offset, level_size(level[i]), ctx, reads[i], $sformatf(
                   "Sv57 mapping %0d at level %0d", i, level[i]));
  end
  axi_log_on = 1'b0;
endtask

// Full nested walk of 35 reads, and the walker's overhead per read
task automatic test_sv57x4_full_walk();
  longint unsigned root = pt_new_root(PT_SV57);
  longint unsigned va = 64'h0012_3456_789a_b000;
  int id;
  slow_memory(20);
  axi_log_on = 1'b1;

  // Single stage: five reads
  void'(pt_map(PT_SV57, root, va, 64'h2_0000_0000, 0, PTE_LEAF_RWX, cycle));
  set_ctx(0, ctx_make(pt_atp(PT_SV57, root, corner_id()), 0, 0));
  for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
  translate(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, 64'h2_0000_0000, `DZ_SIZE_4K, 0, "Sv57 walk");
  expect_model(id, "Sv57 walk (model)");
  $display("[%0d] sv57x4_full_walk: Sv57 walk of 5 reads took %0d cycles from acceptance", cycle,
           latency(id));
  walk_overhead("sv57_single_stage", 5);
  if (HYP_EN != 0) begin
    guest_t g;
    longint unsigned table_gpa[6];

    // Put each VS table and the page in its own 256 TiB of guest memory, so that no G-stage
    // walk shares a table with another and the walk makes all 35 reads
    g.vsmode = PT_SV57;
    g.gmode  = PT_SV57X4;
    g.asid   = corner_id();
    g.vmid   = corner_id();
    g.groot  = pt_new_root(PT_SV57X4);
    for (int l = 0; l < 6; l++) begin
      table_gpa[l] = (64'h1 << 48) * (l + 1) + 64'h1000 * l;
      pt_back_guest_page(g.gmode, g.groot, table_gpa[l], cycle);
    end
    g.vsroot = table_gpa[0];
    for (int l = 0; l < 5; l++)
    pt_guest_write(g.gmode, g.groot, table_gpa[l] + 8 * pt_index(PT_SV57, va, 4 - l), pt_make_pte(
                   table_gpa[l+1], l == 4 ? PTE_LEAF_URWX : PTE_V), cycle);
    set_ctx(0, guest_ctx(g));
    for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
    translate(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, pt_gpa_to_pa(g.gmode, g.groot, table_gpa[5]), `DZ_SIZE_4K, 0,
              "Sv57 over Sv57x4 walk");
    expect_model(id, "Sv57 over Sv57x4 walk (model)");
    $display("[%0d] sv57x4_full_walk: nested walk took %0d cycles from acceptance", cycle, latency(
             id));
    walk_overhead("sv57x4_nested", 35);
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// A G-stage fault on each of the five VS-stage PTE reads of an Sv57x4 walk
task automatic test_sv57x4_gfault_levels();
  int accesses[4] = '{ACC_FETCH, ACC_LOAD, ACC_STORE, ACC_AMO};
  string kinds[3] = '{"invalid G leaf", "G leaf without U", "G leaf without R"};
  int id;
  if (HYP_EN == 0) begin
    check_fault(0, SIDE_D, 64'h3400_0000, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_ACCESS, 0, 0,
                "V=1 without the hypervisor");
    return;
  end
  for (int level = 4; level >= 0; level--) begin
    for (int k = 0; k < 3; k++) begin
      guest_t g;
      longint unsigned va = 64'h0034_5000_0000_0000 + 64'h1000 * k;
      longint unsigned pte_gpa;
      longint unsigned g_leaf;
      int access = accesses[(level+k)%4];
      string what = $sformatf(
          "Sv57 over Sv57x4, VS level %0d, %s, %s", level, access_name(access), kinds[k]
      );

      // Keep the VS tables high in guest memory, so the reported address has bits above 50
      pt_alloc_init(pt_next_pa, 64'h00ab_0000_0000_0000 + 64'h10_0000 * (3 * level + k));
      g = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
      $display("[%0d] sv57x4_gfault_levels: %s", cycle, what);
      void'(guest_map(g, va, 64'h1_5000_0000, 0, PTE_LEAF_URWX, 64'h7_5000_0000, 0, PTE_GSTAGE));
      pte_gpa = vs_pte_gpa(g, va, level);
      g_leaf  = pt_find(g.gmode, g.groot, pte_gpa, 0);
      check(g_leaf != 0, {what, ": the PTE's guest page has a G-stage leaf"});

      // Break the G-stage leaf of the guest page that holds the PTE
      case (k)
        0: mem_write(g_leaf, 0, cycle);
        1: mem_write(g_leaf, mem_read(g_leaf) & ~PTE_U, cycle);
        default: mem_write(g_leaf, mem_read(g_leaf) & ~(PTE_R | PTE_W), cycle);
      endcase
      set_ctx(0, guest_ctx(g));
      translate(0, access_side(access), va + 64'h18, access, PRIV_U, 1, id);
      expect_fault(id, `DZ_FAULT_GUEST, pte_gpa, 1, what);
      expect_model(id, {what, " (model)"});

      // Faults are never cached, so the same access faults again
      translate(0, access_side(access), va + 64'h20, access, PRIV_U, 1, id);
      expect_fault(id, `DZ_FAULT_GUEST, pte_gpa, 1, {what, ", again"});
    end
  end
endtask

// Guest page faults whose guest-physical address has bits above the G-stage range
task automatic test_gpa_above_range();
  pt_mode_e gmodes[3] = '{PT_SV39X4, PT_SV48X4, PT_SV57X4};
  longint unsigned above[3][3] = '{
      '{64'h0000_0200_0000_3000, 64'h0800_0000_0000_3008, 64'h8000_0000_0000_3010},
      '{64'h0004_0000_0000_3000, 64'h0800_0000_0000_3008, 64'hffff_ffff_ffff_f010},
      '{64'h0800_0000_0000_3000, 64'h8000_0000_0000_3018, 64'hffff_ffff_ffff_f010}
  };
  int id;
  int reads;
  if (HYP_EN == 0) begin
    check_fault(0, SIDE_D, 64'h0800_0000_0000_3000, ACC_LOAD, PRIV_S, 1, `DZ_FAULT_ACCESS, 0, 0,
                "V=1 without the hypervisor");
    return;
  end
  axi_log_on = 1'b1;

  // G stage only: answered at hit latency with the whole VA, the in-range low bits mapped
  foreach (gmodes[m]) begin
    longint unsigned groot = pt_new_root(gmodes[m]);
    longint unsigned range = 64'h1 << pt_input_bits(gmodes[m]);
    set_ctx(0, ctx_make(0, 0, pt_atp(gmodes[m], groot, corner_id())));
    foreach (above[m][i]) begin
      string what = $sformatf("G stage only, mode %0d, VA %h above the range", m, above[m][i]);
      $display("[%0d] gpa_above_range: %s", cycle, what);
      void'(pt_map(
          gmodes[m],
          groot,
          above[m][i] & (range - 1) & ~64'hfff,
          64'h6_0000_0000 + 64'h1000 * i,
          0,
          PTE_GSTAGE,
          cycle
      ));
      translate_counted(0, SIDE_D, above[m][i], ACC_LOAD, PRIV_S, 1, id, reads);
      expect_fault(id, `DZ_FAULT_GUEST, above[m][i], 0, what);
      expect_model(id, {what, " (model)"});
      check(
          latency(id) == 1 && reads == 0, $sformatf(
          "%s: answered after %0d cycles with %0d reads, expected 1 and 0", what, latency(id), reads
          ));
    end
  end

  // VS-stage PTEs pointing above the Sv48x4 range: a leaf, and a non-leaf naming a table there
  begin
    guest_t g = guest_new(PT_SV48, PT_SV48X4, corner_id(), corner_id());
    longint unsigned gpas[2] = '{64'h0004_0000_1234_5000, 64'h00ff_ffff_ffff_f000};
    longint unsigned table_gpa = 64'h0010_0000_0000_0000;
    longint unsigned va = 64'h0000_0000_3a00_0000;
    longint unsigned pte_gpa;
    set_ctx(0, guest_ctx(g));
    foreach (gpas[i]) begin
      string what = $sformatf("Sv48 over Sv48x4, VS leaf to GPA %h", gpas[i]);
      $display("[%0d] gpa_above_range: %s", cycle, what);
      void'(pt_map_guest(
          g.vsmode, g.vsroot, g.gmode, g.groot, va + 64'h1000 * i, gpas[i], 0, PTE_LEAF_URWX, cycle
      ));

      // Map the truncated address too, so a design that drops the high bits translates
      void'(pt_map(
          g.gmode, g.groot, gpas[i] & ((64'h1 << 50) - 1), 64'h6_1000_1000, 0, PTE_GSTAGE, cycle
      ));
      translate(0, SIDE_D, va + 64'h1000 * i + 64'h44, ACC_LOAD, PRIV_U, 1, id);
      expect_fault(id, `DZ_FAULT_GUEST, gpas[i] + 64'h44, 0, what);
      expect_model(id, {what, " (model)"});
    end
    // Replace a level-2 PTE that no walk has read, so no walk cache holds it
    va = 64'h0000_0000_bb00_0000;
    void'(guest_map(g, va, 64'h1_3b00_0000, 0, PTE_LEAF_URWX, 64'h6_2000_0000, 0, PTE_GSTAGE));
    pt_guest_write(g.gmode, g.groot, vs_pte_gpa(g, va, 2), pt_make_pte(table_gpa, PTE_V), cycle);
    pte_gpa = table_gpa + 8 * pt_index(g.vsmode, va, 1);
    translate(0, SIDE_I, va, ACC_FETCH, PRIV_U, 1, id);
    expect_fault(id, `DZ_FAULT_GUEST, pte_gpa, 1, "Sv48 over Sv48x4, VS table above the range");
    expect_model(id, "Sv48 over Sv48x4, VS table above the range (model)");
  end

  // At Sv57x4 a 44-bit PPN reaches 56 bits, inside the 59-bit range, so the highest reachable
  // addresses are checked instead: unmapped, they fault from a walk with the whole address
  begin
    guest_t g = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
    longint unsigned gpa = 64'h00ff_ffff_ffff_f000;
    longint unsigned table_gpa = 64'h00ff_ffff_ffff_e000;
    longint unsigned va = 64'h0000_0000_3c00_0000;
    longint unsigned pte_gpa;
    $display("[%0d] gpa_above_range: Sv57x4, the highest guest-physical addresses a PTE reaches",
             cycle);
    set_ctx(0, guest_ctx(g));
    void'(guest_map(g, va, gpa, 0, PTE_LEAF_URWX, 64'h6_3000_0000, 0, PTE_GSTAGE));
    check_map(0, SIDE_D, va + 64'h48, ACC_LOAD, PRIV_U, 1, 64'h6_3000_0000, `DZ_SIZE_4K, 0,
              "Sv57 over Sv57x4, VS leaf to the top reachable GPA, mapped");
    void'(pt_map_guest(
        g.vsmode,
        g.vsroot,
        g.gmode,
        g.groot,
        va + 64'h1000,
        gpa - 64'h1000_0000,
        0,
        PTE_LEAF_URWX,
        cycle
    ));
    void'(pt_map(
        g.gmode,
        g.groot,
        (gpa - 64'h1000_0000) & ((64'h1 << 50) - 1),
        64'h6_3000_1000,
        0,
        PTE_GSTAGE,
        cycle
    ));
    translate(0, SIDE_D, va + 64'h1000 + 64'h50, ACC_LOAD, PRIV_U, 1, id);
    expect_fault(id, `DZ_FAULT_GUEST, gpa - 64'h1000_0000 + 64'h50, 0,
                 "Sv57 over Sv57x4, VS leaf to an unmapped GPA above 50 bits");
    expect_model(id, "Sv57 over Sv57x4, VS leaf to an unmapped GPA above 50 bits (model)");
    va = 64'h0000_1000_0000_0000;
    void'(guest_map(g, va, 64'h1_3d00_0000, 0, PTE_LEAF_URWX, 64'h6_3000_2000, 0, PTE_GSTAGE));
    pt_guest_write(g.gmode, g.groot, vs_pte_gpa(g, va, 3), pt_make_pte(table_gpa, PTE_V), cycle);
    pte_gpa = table_gpa + 8 * pt_index(g.vsmode, va, 2);
    translate(0, SIDE_D, va, ACC_STORE, PRIV_U, 1, id);
    expect_fault(id, `DZ_FAULT_GUEST, pte_gpa, 1,
                 "Sv57 over Sv57x4, VS table at an unmapped GPA above 50 bits");
    expect_model(id, "Sv57 over Sv57x4, VS table at an unmapped GPA above 50 bits (model)");
  end
  axi_log_on = 1'b0;
endtask

// A G-stage-only entry and a VS-stage entry of the same page number in one VMID
task automatic test_sv57x4_bare_key();
  guest_t g;
  longint unsigned pages[2] = '{64'h0000_0000_8000_2000, 64'h0012_3456_7800_0000};
  ctx_t ctx_bare;
  ctx_t ctx_vs;
  int id;
  if (HYP_EN == 0) return;
  g = guest_new(PT_SV57, PT_SV57X4, 0, corner_id());
  ctx_bare = ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid));
  ctx_vs = guest_ctx(g);
  share_domain(1'b1);
  foreach (pages[k]) begin
    longint unsigned pa_g = 64'h5_c100_0000 + 64'h1000 * k;
    longint unsigned pa_vs = 64'h5_c200_0000 + 64'h1000 * k;
    ctx_t first = k == 0 ? ctx_bare : ctx_vs;
    ctx_t second = k == 0 ? ctx_vs : ctx_bare;
    longint unsigned pa_first = k == 0 ? pa_g : pa_vs;
    longint unsigned pa_second = k == 0 ? pa_vs : pa_g;
    string name_first = k == 0 ? "G stage only" : "VS stage";
    string name_second = k == 0 ? "VS stage" : "G stage only";
    $display("[%0d] sv57x4_bare_key: page %h, %s entry first", cycle, pages[k], name_first);
    void'(pt_map(g.gmode, g.groot, pages[k], pa_g, 0, PTE_GSTAGE, cycle));
    void'(guest_map(
        g, pages[k], 64'h1_2200_0000 + 64'h1000 * k, 0, PTE_LEAF_URWX, pa_vs, 0, PTE_GSTAGE
    ));

    // Fill the D-side L1 and the L2 with the first entry
    set_ctx(0, first);
    for (int n = 0; n < 2; n++) begin
      translate(0, SIDE_D, pages[k] + 64'h10 * n, ACC_LOAD, PRIV_U, 1, id);
      expect_ok(id, pa_first, `DZ_SIZE_4K, 0, {name_first, " entry"});
      expect_model(id, {name_first, " entry (model)"});
    end

    // The other key misses the L2 from the I side and the L1 from the D side
    set_ctx(0, second);
    translate(0, SIDE_I, pages[k] + 64'h20, ACC_FETCH, PRIV_U, 1, id);
    expect_ok(id, pa_second, `DZ_SIZE_4K, 0, {name_second, " from the I side, not the L2 entry"});
    expect_model(id, {name_second, " from the I side (model)"});
    translate(0, SIDE_D, pages[k] + 64'h28, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, pa_second, `DZ_SIZE_4K, 0, {name_second, " from the D side, not the L1 entry"});

    // Back to the first key, with both entries cached
    set_ctx(0, first);
    translate(0, SIDE_I, pages[k] + 64'h30, ACC_FETCH, PRIV_U, 1, id);
    expect_ok(id, pa_first, `DZ_SIZE_4K, 0, {name_first, " from the I side again"});
    translate(0, SIDE_D, pages[k] + 64'h38, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, pa_first, `DZ_SIZE_4K, 0, {name_first, " from the D side again"});

    // Another core of the same domain finds each key's own entry in the L2
    if (NUM_CORES > 1) begin
      set_ctx(1, second);
      translate(1, SIDE_D, pages[k] + 64'h40, ACC_LOAD, PRIV_U, 1, id);
      expect_ok(id, pa_second, `DZ_SIZE_4K, 0, {name_second, " from core 1"});
      set_ctx(1, first);
      translate(1, SIDE_I, pages[k] + 64'h48, ACC_FETCH, PRIV_U, 1, id);
      expect_ok(id, pa_first, `DZ_SIZE_4K, 0, {name_first, " from core 1"});
    end
  end
endtask

// Misaligned 256T leaves at both stages, beside aligned ones
task automatic test_sv57_misaligned_256t();
  longint unsigned root = pt_new_root(PT_SV57);
  longint unsigned va = 64'h0002_0000_0000_0000;
  longint unsigned pa = 64'h0003_0000_0000_0000;
  longint unsigned offset = 64'h0000_1234_5678_9000;
  longint unsigned bad[2] = '{64'h1000, 64'h0000_8000_0000_0000};
  int accesses[3] = '{ACC_LOAD, ACC_FETCH, ACC_STORE};
  int id;

  // Single stage: aligned, then PPN bit 0 and PPN bit 35 set
  set_ctx(0, ctx_make(pt_atp(PT_SV57, root, corner_id()), 0, 0));
  void'(pt_map(PT_SV57, root, va, pa, 4, PTE_LEAF_RWX, cycle));
  check_map(0, SIDE_D, va + offset, ACC_LOAD, PRIV_S, 0, pa + offset, `DZ_SIZE_256T, 0,
            "Sv57 aligned 256T leaf");
  foreach (bad[b]) begin
    longint unsigned bad_va = va + (64'h1 << 48) * (b + 1);
    void'(pt_map(PT_SV57, root, bad_va, pa + bad[b], 4, PTE_LEAF_RWX, cycle));
    foreach (accesses[a]) begin
      string what = $sformatf(
          "Sv57 256T leaf misaligned by %h, %s", bad[b], access_name(accesses[a])
      );
      $display("[%0d] sv57_misaligned_256t: %s", cycle, what);
      translate(0, access_side(accesses[a]), bad_va + offset + 64'h8 * a, accesses[a], PRIV_S, 0,
                id);
      expect_fault(id, `DZ_FAULT_PAGE, 0, 0, what);
      expect_model(id, {what, " (model)"});
    end
  end
  if (HYP_EN == 0) return;

  // VS stage: a misaligned VS leaf is a page fault
  begin
    guest_t g = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
    longint unsigned gpa = 64'h0005_0000_0000_0000;
    set_ctx(0, guest_ctx(g));
    void'(guest_map(g, va, gpa, 4, PTE_LEAF_URWX, 64'h7_6000_0000, 0, PTE_GSTAGE));
    void'(pt_map(g.gmode, g.groot, gpa + offset, 64'h7_6000_1000, 0, PTE_GSTAGE, cycle));
    translate(0, SIDE_D, va + offset + 64'h8, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, 64'h7_6000_1000, `DZ_SIZE_4K, 0, "VS 256T leaf over a G 4K leaf");
    expect_model(id, "VS 256T leaf over a G 4K leaf (model)");
    foreach (bad[b]) begin
      longint unsigned bad_va = va + (64'h1 << 48) * (b + 1);
      string what = $sformatf("VS 256T leaf misaligned by %h", bad[b]);
      void'(pt_map_guest(
          g.vsmode, g.vsroot, g.gmode, g.groot, bad_va, gpa + bad[b], 4, PTE_LEAF_URWX, cycle
      ));
      void'(pt_map(g.gmode, g.groot, gpa + bad[b] + offset, 64'h7_6000_2000, 0, PTE_GSTAGE, cycle));
      $display("[%0d] sv57_misaligned_256t: %s", cycle, what);
      translate(0, SIDE_D, bad_va + offset + 64'h10, ACC_LOAD, PRIV_U, 1, id);
      expect_fault(id, `DZ_FAULT_PAGE, 0, 0, what);
      expect_model(id, {what, " (model)"});
    end
  end

  // G stage: a misaligned G leaf is a guest page fault with the guest-physical address
  begin
    guest_t g = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
    longint unsigned gpa = 64'h0006_0000_0000_0000;
    longint unsigned small_va = 64'h0000_0000_3e00_0000;
    set_ctx(0, guest_ctx(g));
    void'(guest_map(
        g, small_va, gpa + offset, 0, PTE_LEAF_URWX, 64'h0004_0000_0000_0000, 4, PTE_GSTAGE
    ));
    translate(0, SIDE_D, small_va + 64'h18, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, 64'h0004_0000_0000_0000 + offset, `DZ_SIZE_4K, 0,
              "VS 4K leaf over an aligned G 256T leaf");
    expect_model(id, "VS 4K leaf over an aligned G 256T leaf (model)");
    foreach (bad[b]) begin
      longint unsigned bad_gpa = gpa + (64'h1 << 48) * (b + 1);
      longint unsigned bad_va = small_va + 64'h1000 * (b + 1);
      string what = $sformatf("G 256T leaf misaligned by %h", bad[b]);
      void'(guest_map(
          g,
          bad_va,
          bad_gpa + offset,
          0,
          PTE_LEAF_URWX,
          64'h0004_0000_0000_0000 + bad[b],
          4,
          PTE_GSTAGE
      ));
      $display("[%0d] sv57_misaligned_256t: %s", cycle, what);
      translate(0, SIDE_D, bad_va + 64'h20, ACC_LOAD, PRIV_U, 1, id);
      expect_fault(id, `DZ_FAULT_GUEST, bad_gpa + offset + 64'h20, 0, what);
      expect_model(id, {what, " (model)"});

      // Likewise at V=1 with vsatp Bare
      set_ctx(0, ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid)));
      translate(0, SIDE_D, bad_gpa + offset + 64'h28, ACC_LOAD, PRIV_S, 1, id);
      expect_fault(id, `DZ_FAULT_GUEST, bad_gpa + offset + 64'h28, 0, {what, ", G stage only"});
      expect_model(id, {what, ", G stage only (model)"});
      set_ctx(0, guest_ctx(g));
    end
    set_ctx(0, ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid)));
    check_map(0, SIDE_D, gpa + offset + 64'h30, ACC_LOAD, PRIV_S, 1,
              64'h0004_0000_0000_0000 + offset, `DZ_SIZE_256T, 0,
              "G stage only, aligned 256T leaf");
  end
endtask

// Non-canonical Sv57 addresses, and guest-physical addresses beyond Sv57x4, answered at once
task automatic test_sv57_noncanonical();
  longint unsigned root = pt_new_root(PT_SV57);
  longint unsigned bad[5] = '{
      64'h0200_0000_0000_1000,
      64'h8000_0000_0000_1008,
      64'h0100_0000_0000_1010,
      64'hfe00_0000_0000_1018,
      64'h7f00_0000_0000_1020
  };
  longint unsigned good[2] = '{64'h00ff_0000_0000_1000, 64'hff00_0000_0000_1000};
  int id;
  int reads;
  axi_log_on = 1'b1;
  set_ctx(0, ctx_make(pt_atp(PT_SV57, root, corner_id()), 0, 0));

  // Canonical addresses above the Sv48 range walk
  foreach (good[i]) begin
    void'(pt_map(PT_SV57, root, good[i], 64'h3_1000_0000 + 64'h1000 * i, 0, PTE_LEAF_RWX, cycle));
    check_map(0, SIDE_D, good[i] + 64'h8, ACC_LOAD, PRIV_S, 0, 64'h3_1000_0000 + 64'h1000 * i,
              `DZ_SIZE_4K, 0, $sformatf("Sv57 canonical %h", good[i]));
  end

  // Bit 56 differs from one of bits 63:57: a page fault at hit latency without a read
  foreach (bad[i]) begin
    string what = $sformatf("Sv57 non-canonical %h", bad[i]);
    $display("[%0d] sv57_noncanonical: %s", cycle, what);
    void'(pt_map(PT_SV57, root, bad[i], 64'h3_2000_0000, 0, PTE_LEAF_RWX, cycle));
    for (int side = 0; side < 2; side++) begin
      translate_counted(0, side, bad[i], side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0, id,
                        reads);
      expect_fault(id, `DZ_FAULT_PAGE, 0, 0, what);
      expect_model(id, {what, " (model)"});
      check(
          latency(id) == 1 && reads == 0, $sformatf(
          "%s: answered after %0d cycles with %0d reads, expected 1 and 0", what, latency(id), reads
          ));
    end
  end
  if (HYP_EN == 0) begin
    axi_log_on = 1'b0;
    return;
  end

  // V=1 with vsatp Sv57
  begin
    guest_t g = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
    set_ctx(0, guest_ctx(g));
    foreach (bad[i]) begin
      string what = $sformatf("V=1 vsatp Sv57 non-canonical %h", bad[i]);
      translate_counted(0, SIDE_D, bad[i], ACC_STORE, PRIV_U, 1, id, reads);
      expect_fault(id, `DZ_FAULT_PAGE, 0, 0, what);
      expect_model(id, {what, " (model)"});
      check(
          latency(id) == 1 && reads == 0, $sformatf(
          "%s: answered after %0d cycles with %0d reads, expected 1 and 0", what, latency(id), reads
          ));
    end

    // G stage only: bit 59 set is beyond the range, bit 58 set is inside it and walks
    set_ctx(0, ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid)));
    void'(pt_map(g.gmode, g.groot, 64'h0400_0000_0000_5000, 64'h3_3000_0000, 0, PTE_GSTAGE, cycle));
    void'(pt_map(g.gmode, g.groot, 64'h0000_0000_0000_5000, 64'h3_3000_1000, 0, PTE_GSTAGE, cycle));
    check_map(0, SIDE_D, 64'h0400_0000_0000_5008, ACC_LOAD, PRIV_S, 1, 64'h3_3000_0000, `DZ_SIZE_4K,
              0, "G stage only, GPA with bit 58 set");
    for (int n = 0; n < 2; n++) begin
      longint unsigned gva = n == 0 ? 64'h0800_0000_0000_5010 : 64'hf800_0000_0000_5018;
      string what = $sformatf("G stage only, GPA %h beyond Sv57x4", gva);
      $display("[%0d] sv57_noncanonical: %s", cycle, what);
      translate_counted(0, SIDE_D, gva, ACC_LOAD, PRIV_S, 1, id, reads);
      expect_fault(id, `DZ_FAULT_GUEST, gva, 0, what);
      expect_model(id, {what, " (model)"});
      check(
          latency(id) == 1 && reads == 0, $sformatf(
          "%s: answered after %0d cycles with %0d reads, expected 1 and 0", what, latency(id), reads
          ));
    end
  end
  axi_log_on = 1'b0;
endtask

// Context switches between Sv48 and Sv57, and between Sv48x4 and Sv57x4, with misses in flight
task automatic test_sv57_ctx_switch();
  longint unsigned va[6];
  longint unsigned pa_48[6];
  longint unsigned pa_57[6];
  longint unsigned root_48 = pt_new_root(PT_SV48);
  longint unsigned root_57 = pt_new_root(PT_SV57);
  slow_memory(60);
  set_ctx(0, ctx_make(0, 0, 0));
  for (int round = 0; round < 2; round++) begin
    for (int k = 0; k < 6; k++) begin
      va[k] = 64'h0000_0000_1a00_0000 + 64'h10_0000 * round + 64'h1000 * k;
      pa_48[k] = 64'h4_6000_0000 + 64'h10_0000 * round + 64'h1000 * k;
      pa_57[k] = 64'h4_6100_0000 + 64'h10_0000 * round + 64'h1000 * k;
      void'(pt_map(PT_SV48, root_48, va[k], pa_48[k], 0, PTE_LEAF_RWX, cycle));
      void'(pt_map(PT_SV57, root_57, va[k], pa_57[k], 0, PTE_LEAF_RWX, cycle));
    end
    if (round == 0)
      ctx_round("satp Sv48 to Sv57", 0, ctx_make(pt_atp(PT_SV48, root_48, corner_id()), 0, 0),
                ctx_make(pt_atp(PT_SV57, root_57, corner_id()), 0, 0), 0, va, pa_48, pa_57);
    else
      ctx_round("satp Sv57 to Sv48", 0, ctx_make(pt_atp(PT_SV57, root_57, corner_id()), 0, 0),
                ctx_make(pt_atp(PT_SV48, root_48, corner_id()), 0, 0), 0, va, pa_57, pa_48);
  end
  if (HYP_EN != 0) begin
    guest_t g48 = guest_new(PT_SV48, PT_SV48X4, corner_id(), corner_id());
    guest_t g57 = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 6; k++) begin
        va[k] = 64'h0000_0000_1b00_0000 + 64'h10_0000 * round + 64'h1000 * k;
        pa_48[k] = 64'h4_6200_0000 + 64'h10_0000 * round + 64'h1000 * k;
        pa_57[k] = 64'h4_6300_0000 + 64'h10_0000 * round + 64'h1000 * k;
        void'(guest_map(
            g48,
            va[k],
            64'h1_7400_0000 + 64'h10_0000 * round + 64'h1000 * k,
            0,
            PTE_LEAF_URWX,
            pa_48[k],
            0,
            PTE_GSTAGE
        ));
        void'(guest_map(
            g57,
            va[k],
            64'h0010_0001_7500_0000 + 64'h10_0000 * round + 64'h1000 * k,
            0,
            PTE_LEAF_URWX,
            pa_57[k],
            0,
            PTE_GSTAGE
        ));
      end

      // Fresh identifiers each round, so neither round finds the other's entries
      g48.asid = corner_id();
      g48.vmid = corner_id();
      g57.asid = corner_id();
      g57.vmid = corner_id();
      if (round == 0)
        ctx_round("Sv48 over Sv48x4 to Sv57 over Sv57x4", 0, guest_ctx(g48), guest_ctx(g57), 1, va,
                  pa_48, pa_57);
      else
        ctx_round("Sv57 over Sv57x4 to Sv48 over Sv48x4", 0, guest_ctx(g57), guest_ctx(g48), 1, va,
                  pa_57, pa_48);
    end
  end
  bfm_defaults();
endtask

// One fence case: a walk of a covered page in flight, a remap, the fence, then what is removed
// and what stays
task automatic sv57_fence_case(
    string what, ctx_t ctx, longint unsigned pte_addrs[$], longint unsigned new_ptes[$],
    longint unsigned flight_va, longint unsigned fresh_va, longint unsigned fresh_pa, fence_t fence,
    int offset, longint unsigned covered_va[$], longint unsigned covered_pa[$], int covered_size[$],
    longint unsigned stay_va[$], longint unsigned stay_pa[$], int stay_size[$]);
  int flight;
  int fresh;
  int fid;
  int id;
  int reads;
  int flight_core = NUM_CORES > 1 ? 1 : 0;
  $display("[%0d] sv57_fences: %s, fence %0d cycles into the walk", cycle, what, offset);
  set_ctx(0, ctx);
  set_ctx(flight_core, ctx);

  // Walks in flight: a covered one, from core 1 when there is one, since its ASID domain shares
  // nothing with core 0, and an unrelated one
  issue(flight_core, SIDE_I, flight_va, ACC_FETCH, PRIV_S, 0, flight);
  issue(0, SIDE_D, fresh_va, ACC_LOAD, PRIV_S, 0, fresh);

  // Remap only once both are accepted, since a request accepted after the remap and before done
  // may still get the old page
  while (!reqs[flight].accepted || !reqs[fresh].accepted) tick();
  tick(offset);

  // Remap, then fence
  foreach (pte_addrs[i]) mem_write(pte_addrs[i], new_ptes[i], cycle);
  do_fence(0, fence, fid);
  if (offset == 0)
    check(!reqs[flight].answered || reqs[flight].rsp_cycle > fences[fid].accept_cycle, $sformatf(
          "%s: the covered request was in flight when the fence was accepted (answered %0d, accepted %0d)",
          what,
          reqs[flight].rsp_cycle,
          fences[fid].accept_cycle
          ));
  wait_req(flight);
  wait_req(fresh);
  expect_ok(fresh, fresh_pa, `DZ_SIZE_4K, 0, {what, ": the unrelated walk completes"});

  // Nothing covered is returned stale after done
  foreach (covered_va[i]) begin
    for (int side = 0; side < 2; side++) begin
      translate(0, side, covered_va[i] + 64'h8 * side, side == SIDE_I ? ACC_FETCH : ACC_LOAD,
                PRIV_S, 0, id);
      expect_ok(
          id, covered_pa[i], covered_size[i], 0, $sformatf(
          "%s: covered page %h after done, %s side", what, covered_va[i], side == SIDE_I ? "I" : "D"
          ));
      expect_model(id, $sformatf("%s: covered page %h after done (model)", what, covered_va[i]));
    end
  end

  // The L1 entries outside the fence stay: hits in the next cycle without a read
  foreach (stay_va[i]) begin
    translate_counted(0, SIDE_D, stay_va[i], ACC_LOAD, PRIV_S, 0, id, reads);
    expect_ok(id, stay_pa[i], stay_size[i], 0, $sformatf(
              "%s: page %h outside the fence", what, stay_va[i]));
    check(latency(id) == 1 && reads == 0, $sformatf(
          "%s: page %h outside the fence stays in the L1 (answered after %0d cycles, %0d reads)",
          what,
          stay_va[i],
          latency(
              id
          ),
          reads
          ));
  end
endtask

// Single-page and range fences inside a 256T page, at its last 4 KiB page and at the top of the
// 57-bit space, with walks in flight
task automatic test_sv57_fences();
  longint unsigned big = 64'h0001_0000_0000_0000;
  longint unsigned big_last = big + (64'h1 << 48) - 64'h1000;
  longint unsigned next = big + (64'h1 << 48);
  longint unsigned top = 64'hffff_ffff_ffff_f000;
  longint unsigned below_top = 64'hffff_ffff_ffff_e000;
  longint unsigned top_half = 64'h00ff_ffff_ffff_f000;
  longint unsigned other = 64'h0000_0000_1008_0000;
  longint unsigned outside_block = 64'hffff_ffff_fffe_f000;
  longint unsigned next_outside = next + 64'h1_0000;
  int offsets[3] = '{0, 6, 40};
  slow_memory(12);
  for (int s = 0; s < NUM_SLICES; s++) axi_cfg[s].read_early = 1'b1;
  axi_log_on = 1'b1;
  for (int c = 0; c < 6; c++) begin
    foreach (offsets[o]) begin
      longint unsigned root = pt_new_root(PT_SV57);
      int asid = corner_id();
      ctx_t ctx = ctx_make(pt_atp(PT_SV57, root, asid), 0, 0);
      longint unsigned base = 64'h0000_0004_0000_0000 * (o + 1) + 64'h1_0000_0000 * c;
      longint unsigned warm_va[$];
      longint unsigned warm_pa[$];
      int warm_size[$];
      longint unsigned pte_addrs[$];
      longint unsigned new_ptes[$];
      longint unsigned covered_va[$];
      longint unsigned covered_pa[$];
      int covered_size[$];
      longint unsigned stay_va[$];
      longint unsigned stay_pa[$];
      int stay_size[$];
      longint unsigned big_pte;
      longint unsigned next_pte;
      longint unsigned top_pte;
      longint unsigned below_pte;
      longint unsigned zero_pte;
      longint unsigned flight_va;
      fence_t fence;
      string what;
      int id;

      // The pages: a 256T leaf, the 4K pages beside it and at the top of the space
      big_pte  = pt_map(PT_SV57, root, big, 64'h0010_0000_0000_0000, 4, PTE_LEAF_RWX, cycle);
      next_pte = pt_map(PT_SV57, root, next, base + 64'h1000, 0, PTE_LEAF_RWX, cycle);
      void'(pt_map(PT_SV57, root, next_outside, base + 64'h2000, 0, PTE_LEAF_RWX, cycle));
      top_pte   = pt_map(PT_SV57, root, top, base + 64'h3000, 0, PTE_LEAF_RWX, cycle);
      below_pte = pt_map(PT_SV57, root, below_top, base + 64'h4000, 0, PTE_LEAF_RWX, cycle);
      void'(pt_map(PT_SV57, root, top_half, base + 64'h5000, 0, PTE_LEAF_RWX, cycle));
      void'(pt_map(PT_SV57, root, other, base + 64'h6000, 0, PTE_LEAF_RWX, cycle));
      void'(pt_map(PT_SV57, root, outside_block, base + 64'h7000, 0, PTE_LEAF_RWX, cycle));
      void'(pt_map(
          PT_SV57, root, 64'h0000_0000_1009_0000, base + 64'h8000, 0, PTE_LEAF_RWX, cycle
      ));
      zero_pte = pt_map(PT_SV57, root, 64'h0, base + 64'hc000, 0, PTE_LEAF_RWX, cycle);
      warm_va = '{
          big_last,
          next,
          next_outside,
          top,
          below_top,
          top_half,
          other,
          outside_block,
          64'h0
      };
      warm_pa = '{
          64'h0010_0000_0000_0000 + (big_last - big),
          base + 64'h1000,
          base + 64'h2000,
          base + 64'h3000,
          base + 64'h4000,
          base + 64'h5000,
          base + 64'h6000,
          base + 64'h7000,
          base + 64'hc000
      };
      warm_size = '{
          `DZ_SIZE_256T,
          `DZ_SIZE_4K,
          `DZ_SIZE_4K,
          `DZ_SIZE_4K,
          `DZ_SIZE_4K,
          `DZ_SIZE_4K,
          `DZ_SIZE_4K,
          `DZ_SIZE_4K,
          `DZ_SIZE_4K
      };

      // Start from empty L1s, so the entries warmed below are not victims of this case's fills
      set_ctx(0, ctx);
      do_fence(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), id);

      // Warm the D-side L1 and the L2 with every page except the one walked in flight
      case (c)
        0, 1, 2: flight_va = big + 64'h0000_5555_0000_0000;
        default: flight_va = top;
      endcase
      foreach (warm_va[i]) begin
        if (c >= 3 && warm_va[i] == top) continue;
        translate(0, SIDE_D, warm_va[i], ACC_LOAD, PRIV_S, 0, id);
        expect_ok(id, warm_pa[i], warm_size[i], 0, "warm page");
      end

      // The fence, what it covers and what stays
      case (c)
        0: begin
          what = "single page inside the 256T page";
          fence = fence_make(`DZ_FENCE_SFENCE, big + 64'h0000_1234_5678_9000, 0, 1, asid, 0, 0, 0);
          pte_addrs = '{big_pte};
          new_ptes = '{pt_make_pte(64'h0020_0000_0000_0000, PTE_LEAF_RWX)};
          covered_va = '{big + 64'h0000_1234_5678_9000, big_last};
          covered_pa = '{
              64'h0020_0000_0000_0000 + 64'h0000_1234_5678_9000,
              64'h0020_0000_0000_0000 + (big_last - big)
          };
          covered_size = '{`DZ_SIZE_256T, `DZ_SIZE_256T};
          stay_va = '{next, top, top_half, other};
        end
        1: begin
          what = "single page at the last 4 KiB page of the 256T page";
          fence = fence_make(`DZ_FENCE_SFENCE, big_last, 0, 1, asid, 0, 0, 0);
          pte_addrs = '{big_pte};
          new_ptes = '{pt_make_pte(64'h0020_0000_0000_0000, PTE_LEAF_RWX)};
          covered_va = '{big_last, big + 64'h40_0000};
          covered_pa = '{
              64'h0020_0000_0000_0000 + (big_last - big),
              64'h0020_0000_0000_0000 + 64'h40_0000
          };
          covered_size = '{`DZ_SIZE_256T, `DZ_SIZE_256T};
          stay_va = '{next, next_outside, top_half, other};
        end
        2: begin
          what = "four pages across the end of the 256T page";
          fence = fence_make(`DZ_FENCE_SFENCE, big_last - 64'h1000, 0, 4, asid, 0, 0, 0);
          pte_addrs = '{big_pte, next_pte};
          new_ptes = '{
              pt_make_pte(64'h0020_0000_0000_0000, PTE_LEAF_RWX),
              pt_make_pte(base + 64'h9000, PTE_LEAF_RWX)
          };
          covered_va = '{big_last, next};
          covered_pa = '{64'h0020_0000_0000_0000 + (big_last - big), base + 64'h9000};
          covered_size = '{`DZ_SIZE_256T, `DZ_SIZE_4K};
          stay_va = '{next_outside, top, top_half, other};
        end
        3: begin
          what = "single page at the top of the 57-bit space";
          fence = fence_make(`DZ_FENCE_SFENCE, top, 0, 1, asid, 0, 0, 0);
          pte_addrs = '{top_pte};
          new_ptes = '{pt_make_pte(base + 64'ha000, PTE_LEAF_RWX)};
          covered_va = '{top};
          covered_pa = '{base + 64'ha000};
          covered_size = '{`DZ_SIZE_4K};
          stay_va = '{below_top, top_half, outside_block, other};
        end
        4: begin
          what = "two pages at the top of the 57-bit space";
          fence = fence_make(`DZ_FENCE_SFENCE, below_top, 0, 2, asid, 0, 0, 0);
          pte_addrs = '{top_pte, below_pte};
          new_ptes = '{
              pt_make_pte(base + 64'ha000, PTE_LEAF_RWX),
              pt_make_pte(base + 64'hb000, PTE_LEAF_RWX)
          };
          covered_va = '{top, below_top};
          covered_pa = '{base + 64'ha000, base + 64'hb000};
          covered_size = '{`DZ_SIZE_4K, `DZ_SIZE_4K};
          stay_va = '{top_half, outside_block, other, big_last};
        end
        default: begin
          what = "two pages from the top page, which wrap to page 0";
          fence = fence_make(`DZ_FENCE_SFENCE, top, 0, 2, asid, 0, 0, 0);
          pte_addrs = '{top_pte, zero_pte};
          new_ptes = '{
              pt_make_pte(base + 64'ha000, PTE_LEAF_RWX),
              pt_make_pte(base + 64'hd000, PTE_LEAF_RWX)
          };
          covered_va = '{top, 64'h0};
          covered_pa = '{base + 64'ha000, base + 64'hd000};
          covered_size = '{`DZ_SIZE_4K, `DZ_SIZE_4K};
          stay_va = '{top_half, outside_block, other, big_last};
        end
      endcase
      foreach (stay_va[i]) begin
        foreach (warm_va[w]) begin
          if (warm_va[w] == stay_va[i]) begin
            stay_pa.push_back(warm_pa[w]);
            stay_size.push_back(warm_size[w]);
          end
        end
      end
      sv57_fence_case(what, ctx, pte_addrs, new_ptes, flight_va, 64'h0000_0000_1009_0000,
                      base + 64'h8000, fence, offsets[o], covered_va, covered_pa, covered_size,
                      stay_va, stay_pa, stay_size);
    end
  end
  if (HYP_EN != 0) sv57_guest_fences();
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// HFENCE.VVMA of another page of a VS 256T leaf, and HFENCE.GVMA of the top Sv57x4 page
task automatic sv57_guest_fences();
  guest_t g = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
  longint unsigned va = 64'h0003_0000_0000_0000;
  longint unsigned gpa_old = 64'h0004_0000_0000_0000;
  longint unsigned gpa_new = 64'h0005_0000_0000_0000;
  longint unsigned offset = 64'h0000_0012_3456_7000;
  longint unsigned top_gpa = 64'h07ff_ffff_ffff_f000;
  longint unsigned leaf_gpa;
  longint unsigned top_pte;
  int fid;
  int id;

  // VS 256T leaf over G 4K pages, remapped to other guest-physical memory
  $display("[%0d] sv57_fences: HFENCE.VVMA of another page of a VS 256T leaf", cycle);
  leaf_gpa =
      pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa_old, 4, PTE_LEAF_URWX, cycle);
  void'(pt_map(g.gmode, g.groot, gpa_old + offset, 64'h3_7000_0000, 0, PTE_GSTAGE, cycle));
  void'(pt_map(g.gmode, g.groot, gpa_new + offset, 64'h3_7000_1000, 0, PTE_GSTAGE, cycle));
  set_ctx(0, guest_ctx(g));
  for (int side = 0; side < 2; side++)
    check_map(0, side, va + offset + 64'h8, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_U, 1,
              64'h3_7000_0000, `DZ_SIZE_4K, 0, "VS 256T leaf before the remap");
  pt_guest_write(g.gmode, g.groot, leaf_gpa, pt_make_pte(gpa_new, PTE_LEAF_URWX), cycle);
  do_fence(0, fence_make(`DZ_FENCE_HVVMA, va + 64'h0000_8000_0000_0000, 0, 1, g.asid, 0, g.vmid, 0),
           fid);
  for (int side = 0; side < 2; side++) begin
    translate(0, side, va + offset + 64'h10, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, 64'h3_7000_1000, `DZ_SIZE_4K, 0, "VS 256T leaf after the remap and HFENCE.VVMA");
    expect_model(id, "VS 256T leaf after the remap and HFENCE.VVMA (model)");
  end

  // G-stage-only page at the top of the 59-bit guest-physical space
  $display("[%0d] sv57_fences: HFENCE.GVMA of the top Sv57x4 page", cycle);
  top_pte = pt_map(g.gmode, g.groot, top_gpa, 64'h3_7000_2000, 0, PTE_GSTAGE, cycle);
  set_ctx(0, ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid)));
  for (int side = 0; side < 2; side++)
    check_map(0, side, top_gpa + 64'h18, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 1,
              64'h3_7000_2000, `DZ_SIZE_4K, 0, "top guest-physical page before the remap");
  mem_write(top_pte, pt_make_pte(64'h3_7000_3000, PTE_GSTAGE), cycle);
  do_fence(0, fence_make(`DZ_FENCE_HGVMA, top_gpa, 0, 1, 0, 0, g.vmid, 0), fid);
  for (int side = 0; side < 2; side++) begin
    translate(0, side, top_gpa + 64'h20, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 1, id);
    expect_ok(id, 64'h3_7000_3000, `DZ_SIZE_4K, 0,
              "top guest-physical page after the remap and HFENCE.GVMA");
    expect_model(id, "top guest-physical page after the remap and HFENCE.GVMA (model)");
  end
endtask

// Level-4 walk-cache hits: a second walk under the same level-4 prefix reads fewer PTEs
task automatic test_sv57_walk_cache();
  longint unsigned root = pt_new_root(PT_SV57);
  longint unsigned va = 64'h0056_7800_0000_3000;
  longint unsigned step_va[3] = '{64'h1 << 39, 64'h1 << 30, 64'h1 << 21};
  int counts[4];
  int id;
  int reads;
  axi_log_on = 1'b1;

  // Single stage: the second, third and fourth walks share ever longer prefixes with the first
  set_ctx(0, ctx_make(pt_atp(PT_SV57, root, corner_id()), 0, 0));
  void'(pt_map(PT_SV57, root, va, 64'h3_4000_0000, 0, PTE_LEAF_RWX, cycle));
  foreach (step_va[i])
    void'(pt_map(
        PT_SV57, root, va + step_va[i], 64'h3_4000_1000 + 64'h1000 * i, 0, PTE_LEAF_RWX, cycle
    ));
  translate_counted(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id, counts[0]);
  expect_ok(id, 64'h3_4000_0000, `DZ_SIZE_4K, 0, "Sv57 first walk");
  check(counts[0] == 5, $sformatf("Sv57 first walk made %0d reads, expected 5", counts[0]));
  foreach (step_va[i]) begin
    translate_counted(0, SIDE_D, va + step_va[i], ACC_LOAD, PRIV_S, 0, id, counts[i+1]);
    expect_ok(id, 64'h3_4000_1000 + 64'h1000 * i, `DZ_SIZE_4K, 0, $sformatf(
              "Sv57 walk %0d under a shared prefix", i + 1));
    expect_model(id, $sformatf("Sv57 walk %0d under a shared prefix (model)", i + 1));
  end
  $display(
      "[%0d] sv57_walk_cache: Sv57 walks read %0d, then %0d under the same level-4 prefix, %0d under the same levels 4 and 3, %0d under levels 4 to 2",
      cycle, counts[0], counts[1], counts[2], counts[3]);
  for (int i = 1; i < 4; i++)
    check(counts[i] < counts[0], $sformatf(
          "Sv57 walk %0d under a shared level-4 prefix read %0d PTEs, fewer than %0d",
          i,
          counts[i],
          counts[0]
          ));
  if (HYP_EN == 0) begin
    axi_log_on = 1'b0;
    return;
  end

  // G stage only: the same for guest-physical prefixes under Sv57x4
  begin
    longint unsigned groot = pt_new_root(PT_SV57X4);
    longint unsigned gpa = 64'h0456_7800_0000_3000;
    set_ctx(0, ctx_make(0, 0, pt_atp(PT_SV57X4, groot, corner_id())));
    void'(pt_map(PT_SV57X4, groot, gpa, 64'h3_5000_0000, 0, PTE_GSTAGE, cycle));
    void'(pt_map(PT_SV57X4, groot, gpa + step_va[0], 64'h3_5000_1000, 0, PTE_GSTAGE, cycle));
    translate_counted(0, SIDE_D, gpa, ACC_LOAD, PRIV_S, 1, id, counts[0]);
    expect_ok(id, 64'h3_5000_0000, `DZ_SIZE_4K, 0, "Sv57x4 first walk");
    check(counts[0] == 5, $sformatf("Sv57x4 first walk made %0d reads, expected 5", counts[0]));
    translate_counted(0, SIDE_D, gpa + step_va[0], ACC_LOAD, PRIV_S, 1, id, counts[1]);
    expect_ok(id, 64'h3_5000_1000, `DZ_SIZE_4K, 0, "Sv57x4 walk under the same level-4 prefix");
    expect_model(id, "Sv57x4 walk under the same level-4 prefix (model)");
    $display("[%0d] sv57_walk_cache: Sv57x4 walks read %0d, then %0d under the same level-4 prefix",
             cycle, counts[0], counts[1]);
    check(counts[1] < counts[0], $sformatf(
          "Sv57x4 walk under the same level-4 prefix read %0d PTEs, fewer than %0d",
          counts[1],
          counts[0]
          ));
  end

  // Nested: a second Sv57 over Sv57x4 walk under the same VS level-4 prefix
  begin
    guest_t g = guest_new(PT_SV57, PT_SV57X4, corner_id(), corner_id());
    longint unsigned gva = 64'h0067_8900_0000_5000;
    set_ctx(0, guest_ctx(g));
    void'(guest_map(g, gva, 64'h1_6000_0000, 0, PTE_LEAF_URWX, 64'h3_6000_0000, 0, PTE_GSTAGE));
    void'(guest_map(
        g, gva + step_va[0], 64'h1_6000_1000, 0, PTE_LEAF_URWX, 64'h3_6000_1000, 0, PTE_GSTAGE
    ));
    translate_counted(0, SIDE_D, gva, ACC_LOAD, PRIV_U, 1, id, counts[0]);
    expect_ok(id, 64'h3_6000_0000, `DZ_SIZE_4K, 0, "Sv57 over Sv57x4 first walk");
    translate_counted(0, SIDE_D, gva + step_va[0], ACC_LOAD, PRIV_U, 1, id, counts[1]);
    expect_ok(id, 64'h3_6000_1000, `DZ_SIZE_4K, 0,
              "Sv57 over Sv57x4 walk under the same level-4 prefix");
    expect_model(id, "Sv57 over Sv57x4 walk under the same level-4 prefix (model)");
    $display(
        "[%0d] sv57_walk_cache: Sv57 over Sv57x4 walks read %0d, then %0d under the same level-4 prefix",
        cycle, counts[0], counts[1]);
    check(counts[1] < counts[0], $sformatf(
          "Sv57 over Sv57x4 walk under the same level-4 prefix read %0d PTEs, fewer than %0d",
          counts[1],
          counts[0]
          ));
  end
  axi_log_on = 1'b0;
endtask
