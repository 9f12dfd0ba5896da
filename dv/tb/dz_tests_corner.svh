// Corner cases of the test plan, included in tb_top

// Fresh address-space identifiers, so no two cases share cached entries
int corner_id_next = 200;

function automatic int corner_id();
  corner_id_next++;
  return corner_id_next;
endfunction

// Compare a response with the reference model on memory as it stood at a given cycle
function automatic void expect_model_at(int id, longint unsigned at, string what);
  req_rec_t   r = reqs[id];
  ref_req_t   req;
  ref_ctx_t   ctx;
  ref_build_t build;
  ref_trace   trace = new;
  ref_rsp_t   want;
  req.va = r.va;
  req.access = r.access;
  req.priv = r.priv;
  req.virt = r.virt;
  ctx.satp = r.ctx.satp;
  ctx.vsatp = r.ctx.vsatp;
  ctx.hgatp = r.ctx.hgatp;
  ctx.sum = r.ctx.sum;
  ctx.mxr = r.ctx.mxr;
  ctx.vsum = r.ctx.vsum;
  ctx.vmxr = r.ctx.vmxr;
  ctx.madue = r.ctx.madue;
  ctx.mpbmte = r.ctx.mpbmte;
  ctx.hadue = r.ctx.hadue;
  ctx.hpbmte = r.ctx.hpbmte;
  build.hyp_en = HYP_EN != 0;
  build.svadu_en = SVADU_EN != 0;
  build.svnapot_en = SVNAPOT_EN != 0;
  want = ref_translate(req, ctx, build, at, trace);
  check(
      r.answered && r.fault == want.fault && r.ppn == want.ppn && r.size == want.size &&
              r.pbmt == want.pbmt && r.gpa == want.gpa && r.implicit == want.implicit,
      $sformatf(
      "%s: model at cycle %0d says %s, seen %s", what, at, rsp_string_ref(want), rsp_string(id)));
endfunction

// Guest-physical address of the VS-stage PTE that a walk of va reads at a level
function automatic longint unsigned vs_pte_gpa(guest_t g, longint unsigned va, int level);
  longint unsigned table_base = g.vsroot;
  for (int i = pt_levels(g.vsmode) - 1; i > level; i--) begin
    longint unsigned pte = pt_guest_read(
        g.gmode, g.groot, table_base + 8 * pt_index(g.vsmode, va, i)
    );
    table_base = pt_pte_pa(pte);
  end
  return table_base + 8 * pt_index(g.vsmode, va, level);
endfunction

function automatic string access_name(int access);
  case (access)
    ACC_FETCH: return "fetch";
    ACC_LOAD:  return "load";
    ACC_STORE: return "store";
    default:   return "AMO";
  endcase
endfunction

function automatic int access_side(int access);
  return access == ACC_FETCH ? SIDE_I : SIDE_D;
endfunction

// (a) A G-stage fault on each VS-stage PTE read, for every access type
task automatic test_corner_gfault();
  pt_mode_e vsmodes[2] = '{PT_SV48, PT_SV39};
  pt_mode_e gmodes[2] = '{PT_SV48X4, PT_SV39X4};
  int accesses[3] = '{ACC_FETCH, ACC_LOAD, ACC_STORE};
  string kinds[3] = '{"invalid G leaf", "G leaf without U", "G leaf without R"};
  int id;
  if (HYP_EN == 0) begin
    check_fault(0, SIDE_D, 64'h3400_0000, ACC_LOAD, PRIV_U, 1, `DZ_FAULT_ACCESS, 0, 0,
                "V=1 without the hypervisor");
    return;
  end
  for (int m = 0; m < 2; m++) begin
    for (int level = pt_levels(vsmodes[m]) - 1; level >= 0; level--) begin
      for (int a = 0; a < 3; a++) begin
        guest_t g = guest_new(vsmodes[m], gmodes[m], corner_id(), corner_id());
        longint unsigned va = 64'h0000_0000_3400_0000 + 64'h1000 * a;
        longint unsigned pte_gpa;
        longint unsigned g_leaf;
        int kind = (level + a) % 3;
        string what = $sformatf(
            "gfault %s over %s, VS level %0d, %s, %s",
            m == 0 ? "Sv48" : "Sv39",
            m == 0 ? "Sv48x4" : "Sv39x4",
            level,
            access_name(
                accesses[a]
            ),
            kinds[kind]
        );
        $display("[%0d] corner_gfault: %s", cycle, what);
        void'(guest_map(g, va, 64'h1_5000_0000, 0, PTE_LEAF_URWX, 64'h7_5000_0000, 0, PTE_GSTAGE));
        pte_gpa = vs_pte_gpa(g, va, level);
        g_leaf  = pt_find(g.gmode, g.groot, pte_gpa, 0);
        check(g_leaf != 0, {what, ": the PTE's guest page has a G-stage leaf"});

        // Break the G-stage leaf of the guest page that holds the PTE
        case (kind)
          0: mem_write(g_leaf, 0, cycle);
          1: mem_write(g_leaf, mem_read(g_leaf) & ~PTE_U, cycle);
          default: mem_write(g_leaf, mem_read(g_leaf) & ~(PTE_R | PTE_W), cycle);
        endcase
        set_ctx(0, guest_ctx(g));
        translate(0, access_side(accesses[a]), va + 64'h18, accesses[a], PRIV_U, 1, id);
        expect_fault(id, `DZ_FAULT_GUEST, pte_gpa, 1, what);
        expect_model(id, {what, " (model)"});

        // A fault is never cached, so the same access walks and faults again
        translate(0, access_side(accesses[a]), va + 64'h20, accesses[a], PRIV_U, 1, id);
        expect_fault(id, `DZ_FAULT_GUEST, pte_gpa, 1, {what, ", again"});
      end
    end
  end
endtask

// Misaligned leaf address for a level: the lowest or the highest PPN bit below the level
function automatic longint unsigned misaligned_pa(longint unsigned base, int level, int variant);
  return base + (variant == 0 ? 64'h1000 : level_span(level) >> 1);
endfunction

// (b) Misaligned superpages at every level of both stages
task automatic test_corner_misaligned();
  pt_mode_e modes[2] = '{PT_SV48, PT_SV39};
  pt_mode_e gmodes[2] = '{PT_SV48X4, PT_SV39X4};
  longint unsigned va_base[4] = '{
      0,
      64'h0000_0002_0000_0000,
      64'h0000_0010_0000_0000,
      64'h0000_0100_0000_0000
  };
  longint unsigned pa_base[4] = '{
      0,
      64'h0000_0003_0000_0000,
      64'h0000_0040_0000_0000,
      64'h0000_0800_0000_0000
  };
  longint unsigned gpa_base[4] = '{
      0,
      64'h0000_0001_8000_0000,
      64'h0000_0002_0000_0000,
      64'h0000_0100_0000_0000
  };
  int accesses[3] = '{ACC_LOAD, ACC_FETCH, ACC_STORE};
  int id;
  int fid;

  // Single stage at V=0
  for (int m = 0; m < 2; m++) begin
    longint unsigned root = pt_new_root(modes[m]);
    set_ctx(0, ctx_make(pt_atp(modes[m], root, corner_id()), 0, 0));
    for (int level = 1; level < pt_levels(modes[m]); level++) begin
      for (int variant = 0; variant < 2; variant++) begin
        longint unsigned va = va_base[level] + level_span(level) * variant;
        string what = $sformatf(
            "misaligned %s level %0d leaf, PPN bit %s",
            m == 0 ? "Sv48" : "Sv39",
            level,
            variant == 0 ? "lowest" : "highest"
        );
        $display("[%0d] corner_misaligned: %s", cycle, what);
        void'(pt_map(
            modes[m],
            root,
            va,
            misaligned_pa(
                pa_base[level], level, variant
            ),
            level,
            PTE_LEAF_RWX,
            cycle
        ));
        foreach (accesses[a]) begin
          translate(0, access_side(accesses[a]), va + 64'h3000 + 64'h8 * a, accesses[a], PRIV_S, 0,
                    id);
          expect_fault(id, `DZ_FAULT_PAGE, 0, 0, {what, " ", access_name(accesses[a])});
          expect_model(id, {what, " (model)"});
        end
      end
    end
  end
  if (HYP_EN == 0) return;

  for (int m = 0; m < 2; m++) begin
    int top = pt_levels(modes[m]) - 1;
    for (int level = 1; level <= top; level++) begin
      for (int variant = 0; variant < 2; variant++) begin
        guest_t g = guest_new(modes[m], gmodes[m], corner_id(), corner_id());
        longint unsigned va = va_base[level] + level_span(level) * variant;
        longint unsigned gpa = gpa_base[level] + level_span(level) * variant;
        longint unsigned small_va = 64'h0000_0000_3600_0000;
        longint unsigned root_gpa;
        string pair = $sformatf(
            "%s over %s level %0d, PPN bit %s",
            m == 0 ? "Sv48" : "Sv39",
            m == 0 ? "Sv48x4" : "Sv39x4",
            level,
            variant == 0 ? "lowest" : "highest"
        );
        $display("[%0d] corner_misaligned: two stages, %s", cycle, pair);
        set_ctx(0, guest_ctx(g));

        // VS-stage leaf misaligned in guest-physical space: page fault
        void'(pt_map_guest(
            g.vsmode,
            g.vsroot,
            g.gmode,
            g.groot,
            va,
            misaligned_pa(
                gpa_base[level], level, variant
            ),
            level,
            PTE_LEAF_URWX,
            cycle
        ));
        foreach (accesses[a]) begin
          translate(0, access_side(accesses[a]), va + 64'h5000 + 64'h8 * a, accesses[a], PRIV_U, 1,
                    id);
          expect_fault(id, `DZ_FAULT_PAGE, 0, 0, {
                       "VS-stage misaligned, ", pair, " ", access_name(accesses[a])});
          expect_model(id, {"VS-stage misaligned (model), ", pair});
        end

        // G-stage leaf misaligned under the final guest-physical address: guest page fault
        void'(pt_map(
            g.gmode,
            g.groot,
            gpa,
            misaligned_pa(
                pa_base[level], level, variant
            ),
            level,
            PTE_GSTAGE,
            cycle
        ));
        void'(pt_map_guest(
            g.vsmode, g.vsroot, g.gmode, g.groot, small_va, gpa + 64'h7000, 0, PTE_LEAF_URWX, cycle
        ));
        foreach (accesses[a]) begin
          translate(0, access_side(accesses[a]), small_va + 64'h40 + 64'h8 * a, accesses[a], PRIV_U,
                    1, id);
          expect_fault(id, `DZ_FAULT_GUEST, gpa + 64'h7040 + 64'h8 * a, 0, {
                       "G-stage misaligned, final address, ", pair, " ", access_name(accesses[a])});
          expect_model(id, {"G-stage misaligned, final address (model), ", pair});
        end

        // The same G-stage leaf with vsatp Bare
        set_ctx(0, ctx_make(0, 0, pt_atp(g.gmode, g.groot, g.vmid)));
        foreach (accesses[a]) begin
          translate(0, access_side(accesses[a]), gpa + 64'h9010 + 64'h8 * a, accesses[a], PRIV_S, 1,
                    id);
          expect_fault(id, `DZ_FAULT_GUEST, gpa + 64'h9010 + 64'h8 * a, 0, {
                       "G-stage misaligned, vsatp Bare, ", pair, " ", access_name(accesses[a])});
          expect_model(id, {"G-stage misaligned, vsatp Bare (model), ", pair});
        end

        // A misaligned G-stage leaf over the VS root table, fenced: implicit guest page fault
        root_gpa = g.vsroot + 8 * pt_index(g.vsmode, small_va, top);
        void'(pt_map(
            g.gmode,
            g.groot,
            g.vsroot & ~(level_span(
                level
            ) - 1),
            misaligned_pa(
                64'h0000_0060_0000_0000 & ~(level_span(level) - 1), level, variant
            ),
            level,
            PTE_GSTAGE,
            cycle
        ));
        do_fence(0, fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, g.vmid, 0), fid);
        set_ctx(0, guest_ctx(g));
        foreach (accesses[a]) begin
          translate(0, access_side(accesses[a]), small_va + 64'h80 + 64'h8 * a, accesses[a], PRIV_U,
                    1, id);
          expect_fault(id, `DZ_FAULT_GUEST, root_gpa, 1, {
                       "G-stage misaligned, VS root read, ", pair, " ", access_name(accesses[a])});
          expect_model(id, {"G-stage misaligned, VS root read (model), ", pair});
        end
      end
    end
  end
endtask

// One A/D race: the agent replaces the PTE as the walker's AtomicCompare is accepted
typedef struct {
  string what;
  int access;
  longint unsigned bits_before;
  longint unsigned pa_after;
  longint unsigned bits_after;
  bit retried;
  bit faults;
} ad_race_t;

task automatic ad_race_case(ad_race_t rc, bit virt, guest_t g, longint unsigned root,
                            longint unsigned va);
  longint unsigned pte_addr;
  longint unsigned leaf_gpa;
  longint unsigned pte_old;
  longint unsigned pte_new;
  longint unsigned update_bits;
  longint unsigned final_pte;
  longint unsigned retries_before;
  longint unsigned retries_after;
  axi_rec_t atomics[$];
  int reads_after = 0;
  int slice = slice_of(va);
  int id;
  $display("[%0d] corner_ad_race: %s", cycle, rc.what);

  // Map the page with the leaf under test and find the PTE's host address
  if (virt) begin
    leaf_gpa = pt_map_guest(
        g.vsmode,
        g.vsroot,
        g.gmode,
        g.groot,
        va,
        64'h1_6000_0000 + (va & 64'hf_f000),
        0,
        rc.bits_before,
        cycle
    );
    void'(pt_map(
        g.gmode,
        g.groot,
        64'h1_6000_0000 + (va & 64'hf_f000),
        64'h7_6000_0000 + (va & 64'hf_f000),
        0,
        PTE_GSTAGE,
        cycle
    ));
    void'(pt_map(
        g.gmode,
        g.groot,
        rc.pa_after,
        64'h7_7000_0000 + ((rc.pa_after >> 8) & 64'hff_f000),
        0,
        PTE_GSTAGE,
        cycle
    ));
    pte_addr = pt_gpa_to_pa(g.gmode, g.groot, leaf_gpa);
  end else begin
    pte_addr =
        pt_map(PT_SV48, root, va, 64'h3_4000_0000 + (va & 64'hf_f000), 0, rc.bits_before, cycle);
  end
  pte_old = mem_read(pte_addr);
  pte_new = pt_make_pte(rc.pa_after, rc.bits_after);
  update_bits = PTE_A | ((rc.access == ACC_STORE) ? PTE_D : 0);

  // Arm the agent and record the slice's AXI traffic
  axi_cfg[slice].atomic_delay = 5;
  axi_log[slice].delete();
  axi_log_on = 1'b1;
  apb_counter(`DZ_CNT_AD_RETRIES, retries_before);
  u_agent.edit_on_atomic(pte_addr, pte_new);
  translate(0, access_side(rc.access), va + 64'h28, rc.access, virt ? PRIV_U : PRIV_S, virt, id);
  wait_idle();
  axi_log_on = 1'b0;
  axi_cfg[slice].atomic_delay = 0;
  apb_counter(`DZ_CNT_AD_RETRIES, retries_after);

  // Gather the AtomicCompares to the PTE, and the reads of it after the first one
  foreach (axi_log[slice][i]) begin
    if (axi_log[slice][i].addr == pte_addr) begin
      if (axi_log[slice][i].atomic) atomics.push_back(axi_log[slice][i]);
      else if (atomics.size() > 0) reads_after++;
    end
  end
  check(u_agent.armed.size() == 0, {rc.what, ": the agent edited the PTE under the compare"});
  check(atomics.size() == (rc.retried ? 2 : 1), $sformatf(
        "%s: %0d AtomicCompares to PTE %h, expected %0d",
        rc.what,
        atomics.size(),
        pte_addr,
        rc.retried ? 2 : 1
        ));
  if (atomics.size() >= 1)
    check(
        atomics[0].compare == pte_old && atomics[0].swap == (pte_old | update_bits) &&
                atomics[0].data == pte_new,
        $sformatf(
        "%s: first compare %h swap %h returned %h, expected %h %h %h",
        rc.what,
        atomics[0].compare,
        atomics[0].swap,
        atomics[0].data,
        pte_old,
        pte_old | update_bits,
        pte_new
        ));
  if (atomics.size() >= 2)
    check(
        atomics[1].compare == pte_new && atomics[1].swap == (pte_new | update_bits) &&
                atomics[1].data == pte_new && atomics[1].start_cycle > atomics[0].start_cycle,
        $sformatf(
        "%s: retry compare %h swap %h returned %h, expected %h %h %h",
        rc.what,
        atomics[1].compare,
        atomics[1].swap,
        atomics[1].data,
        pte_new,
        pte_new | update_bits,
        pte_new
        ));
  $display("[%0d] corner_ad_race: %0d AtomicCompares, %0d reads of the PTE after the first", cycle,
           atomics.size(), reads_after);

  // The PTE holds the update only when the retry made it
  final_pte = mem_read(pte_addr);
  check(final_pte == (rc.retried ? (pte_new | update_bits) : pte_new), $sformatf(
        "%s: PTE is %h, expected %h",
        rc.what,
        final_pte,
        rc.retried ? (pte_new | update_bits) : pte_new
        ));
  if (rc.retried)
    check(retries_after - retries_before == 1, $sformatf(
          "%s: retry counter rose by %0d, expected 1", rc.what, retries_after - retries_before));

  // The answer follows the agent's PTE
  expect_model_at(id, reqs[id].rsp_cycle, {rc.what, " (model at the response)"});
  if (rc.faults) expect_fault(id, `DZ_FAULT_PAGE, 0, 0, rc.what);
  else if (!virt) expect_ok(id, rc.pa_after, `DZ_SIZE_4K, 0, rc.what);
  else expect_ok(id, 64'h7_7000_0000 + ((rc.pa_after >> 8) & 64'hff_f000), `DZ_SIZE_4K, 0, rc.what);
endtask

// (c) A/D compares that lose to the second agent, single-stage and VS-stage
task automatic test_corner_ad_race();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_7400_0000;
  guest_t g;
  ad_race_t cases[$];
  ad_race_t rc;
  longint unsigned g_leaf;
  longint unsigned leaf_gpa;
  int id;
  if (SVADU_EN == 0) begin
    $display("[%0d] corner_ad_race: no Svadu, A clear must fault", cycle);
    void'(pt_map(PT_SV48, root, va, 64'h3_4000_0000, 0, PTE_V | PTE_R | PTE_W, cycle));
    set_ctx(0, ctx_make(pt_atp(PT_SV48, root, corner_id()), 0, 0));
    check_fault(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, `DZ_FAULT_PAGE, 0, 0, "A clear without Svadu");
    return;
  end

  // Cases: A update retried, A set by the agent, D retried, D after A by the agent, W removed
  rc.what = "A update, agent moves the page and leaves A clear";
  rc.access = ACC_LOAD;
  rc.bits_before = PTE_V | PTE_R | PTE_W;
  rc.pa_after = 64'h1_6100_0000;
  rc.bits_after = PTE_V | PTE_R | PTE_W;
  rc.retried = 1;
  rc.faults = 0;
  cases.push_back(rc);
  rc.what = "A update, agent sets A and moves the page";
  rc.pa_after = 64'h1_6200_0000;
  rc.bits_after = PTE_V | PTE_R | PTE_W | PTE_A;
  rc.retried = 0;
  cases.push_back(rc);
  rc.what = "D update, agent moves the page and leaves D clear";
  rc.access = ACC_STORE;
  rc.bits_before = PTE_V | PTE_R | PTE_W | PTE_A;
  rc.pa_after = 64'h1_6300_0000;
  rc.bits_after = PTE_V | PTE_R | PTE_W | PTE_A;
  rc.retried = 1;
  cases.push_back(rc);
  rc.what = "A and D update, agent sets A only";
  rc.bits_before = PTE_V | PTE_R | PTE_W;
  rc.pa_after = 64'h1_6400_0000;
  rc.bits_after = PTE_V | PTE_R | PTE_W | PTE_A;
  rc.retried = 1;
  cases.push_back(rc);
  rc.what = "D update, agent removes W";
  rc.bits_before = PTE_V | PTE_R | PTE_W | PTE_A;
  rc.pa_after = 64'h1_6500_0000;
  rc.bits_after = PTE_V | PTE_R | PTE_A;
  rc.retried = 0;
  rc.faults = 1;
  cases.push_back(rc);

  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, corner_id()), 0, 0));
  foreach (cases[i]) begin
    rc = cases[i];
    rc.what = {"single stage: ", rc.what};
    ad_race_case(rc, 0, g, root, va + 64'h1000 * i);
  end
  if (HYP_EN == 0) return;

  // The same races on a VS-stage leaf, whose update is an implicit G-stage store
  g = guest_new(PT_SV48, PT_SV48X4, corner_id(), corner_id());
  set_ctx(0, guest_ctx(g));
  foreach (cases[i]) begin
    rc = cases[i];
    rc.what = {"VS stage: ", rc.what};
    rc.bits_before |= PTE_U;
    rc.bits_after |= PTE_U;
    ad_race_case(rc, 1, g, 0, va + 64'h1000 * (i + 8));
  end

  // The G-stage D update of the VS leaf's guest page loses, then the VS A update follows
  $display("[%0d] corner_ad_race: VS stage: G-stage D update of the PTE's page loses", cycle);
  va = va + 64'h0020_0000;
  leaf_gpa = guest_map(g, va, 64'h1_6600_0000, 0, PTE_V | PTE_R | PTE_W | PTE_U, 64'h7_6600_0000, 0,
                       PTE_GSTAGE);
  g_leaf = pt_find(g.gmode, g.groot, leaf_gpa, 0);
  mem_write(g_leaf, mem_read(g_leaf) & ~PTE_D, cycle);
  begin
    longint unsigned g_before = mem_read(g_leaf);
    longint unsigned g_after = g_before & ~PTE_X;
    longint unsigned vs_addr = pt_gpa_to_pa(g.gmode, g.groot, leaf_gpa);
    axi_rec_t g_atomics[$];
    axi_rec_t vs_atomics[$];
    int slice = slice_of(va);
    axi_cfg[slice].atomic_delay = 5;
    axi_log[slice].delete();
    axi_log_on = 1'b1;
    u_agent.edit_on_atomic(g_leaf, g_after);
    translate(0, SIDE_D, va + 64'h30, ACC_LOAD, PRIV_U, 1, id);
    wait_idle();
    axi_log_on = 1'b0;
    axi_cfg[slice].atomic_delay = 0;
    foreach (axi_log[slice][i]) begin
      if (axi_log[slice][i].atomic && axi_log[slice][i].addr == g_leaf)
        g_atomics.push_back(axi_log[slice][i]);
      if (axi_log[slice][i].atomic && axi_log[slice][i].addr == vs_addr)
        vs_atomics.push_back(axi_log[slice][i]);
    end
    check(
        g_atomics.size() == 2 && g_atomics[0].compare == g_before &&
              g_atomics[0].swap == (g_before | PTE_D) && g_atomics.size() == 2 &&
              g_atomics[1].compare == g_after && g_atomics[1].swap == (g_after | PTE_D),
        $sformatf(
        "G-stage D update retried once with the agent's PTE (%0d compares)", g_atomics.size()));
    check(
        vs_atomics.size() == 1 && g_atomics.size() > 0 &&
            vs_atomics[0].start_cycle > g_atomics[g_atomics.size()-1].start_cycle,
        $sformatf("VS-stage A update after the G-stage D update (%0d compares)", vs_atomics.size()
        ));
    check(mem_read(g_leaf) == (g_after | PTE_D), $sformatf(
          "G leaf is %h, expected %h", mem_read(g_leaf), g_after | PTE_D));
    check((mem_read(vs_addr) & PTE_A) != 0, "VS leaf has A set");
    expect_model_at(id, reqs[id].rsp_cycle, "G-stage D race (model at the response)");
    expect_ok(id, 64'h7_6600_0000, `DZ_SIZE_4K, 0, "G-stage D race");
  end
endtask

// Requests around a context update: which context each one must use
task automatic ctx_round(string what, int core, ctx_t old_ctx, ctx_t new_ctx, bit virt,
                         longint unsigned va[6], longint unsigned old_pa[6],
                         longint unsigned new_pa[6]);
  int before_ids[$];
  int with_ids[$];
  int after_ids[$];
  int page_of[int];
  int id;
  int priv = virt ? PRIV_U : PRIV_S;
  longint unsigned ctx_cycle;
  $display("[%0d] corner_ctx_inflight: %s", cycle, what);
  set_ctx(core, old_ctx);
  drain_queue(core);

  // Three misses on each side under the old context
  for (int k = 0; k < 3; k++) begin
    issue(core, SIDE_I, va[k] + 64'h10, ACC_FETCH, priv, virt, id);
    before_ids.push_back(id);
    page_of[id] = k;
    issue(core, SIDE_D, va[k+3] + 64'h10, ACC_LOAD, priv, virt, id);
    before_ids.push_back(id);
    page_of[id] = k + 3;
  end
  drain_queue(core);

  // The update, one request per side in its cycle, then requests to the same pages
  ctx_with_req[core] = 1'b1;
  ctx_push(core, new_ctx);
  issue(core, SIDE_I, va[0] + 64'h20, ACC_FETCH, priv, virt, id);
  with_ids.push_back(id);
  page_of[id] = 0;
  issue(core, SIDE_D, va[3] + 64'h20, ACC_STORE, priv, virt, id);
  with_ids.push_back(id);
  page_of[id] = 3;
  for (int k = 0; k < 3; k++) begin
    issue(core, SIDE_I, va[k] + 64'h30, ACC_FETCH, priv, virt, id);
    after_ids.push_back(id);
    page_of[id] = k;
    issue(core, SIDE_D, va[k+3] + 64'h30, ACC_LOAD, priv, virt, id);
    after_ids.push_back(id);
    page_of[id] = k + 3;
  end
  drain_queue(core);
  ctx_with_req[core] = 1'b0;
  wait_idle();
  ctx_cycle = ctx_accept_log[core][ctx_accept_log[core].size()-1];

  // Check the stimulus: misses in flight across the update, and two requests in its cycle
  foreach (before_ids[i])
    check(reqs[before_ids[i]].rsp_cycle > ctx_cycle, $sformatf(
          "%s: request %0d was in flight at the update (answered %0d, update %0d)",
          what,
          before_ids[i],
          reqs[before_ids[i]].rsp_cycle,
          ctx_cycle
          ));
  foreach (with_ids[i])
    check(reqs[with_ids[i]].accept_cycle == ctx_cycle, $sformatf(
          "%s: request %0d accepted in the update's cycle %0d (accepted %0d)",
          what,
          with_ids[i],
          ctx_cycle,
          reqs[with_ids[i]].accept_cycle
          ));

  // Accepted up to the update's cycle: old context; after it: new context
  foreach (page_of[id_k]) begin
    bit use_old = reqs[id_k].accept_cycle <= ctx_cycle;
    longint unsigned pa = use_old ? old_pa[page_of[id_k]] : new_pa[page_of[id_k]];
    expect_ok(id_k, pa, `DZ_SIZE_4K, 0, $sformatf(
              "%s: request %0d accepted at %0d, update at %0d, %s context",
              what,
              id_k,
              reqs[id_k].accept_cycle,
              ctx_cycle,
              use_old ? "old" : "new"
              ));
    expect_model(id_k, {what, " (model)"});
  end

  // Both contexts again, now from the TLBs
  for (int pass = 0; pass < 2; pass++) begin
    ctx_t ctx = pass == 0 ? old_ctx : new_ctx;
    set_ctx(core, ctx);
    for (int k = 0; k < 6; k++) begin
      translate(core, k < 3 ? SIDE_I : SIDE_D, va[k] + 64'h40, k < 3 ? ACC_FETCH : ACC_LOAD, priv,
                virt, id);
      expect_ok(id, pass == 0 ? old_pa[k] : new_pa[k], `DZ_SIZE_4K, 0, $sformatf(
                "%s: page %0d under the %s context afterwards", what, k, pass == 0 ? "old" : "new"
                ));
    end
  end
endtask

// Map the VS tables of a guest's pages in a second G-stage root, at the same host pages
function automatic void clone_g_tables(guest_t g, longint unsigned groot2, longint unsigned va);
  longint unsigned table_base = g.vsroot;
  for (int i = pt_levels(g.vsmode) - 1; i >= 0; i--) begin
    longint unsigned page = table_base & ~64'hfff;
    longint unsigned pte;
    if (pt_gpa_to_pa(g.gmode, groot2, page) == ~64'h0)
      void'(pt_map(
          g.gmode, groot2, page, pt_gpa_to_pa(g.gmode, g.groot, page), 0, PTE_GSTAGE, cycle
      ));
    pte = pt_guest_read(g.gmode, g.groot, table_base + 8 * pt_index(g.vsmode, va, i));
    table_base = pt_pte_pa(pte);
  end
endfunction

// (d) satp, vsatp and hgatp change with misses in flight on both sides
task automatic test_corner_ctx_inflight();
  longint unsigned va[6];
  longint unsigned old_pa[6];
  longint unsigned new_pa[6];
  longint unsigned root_a = pt_new_root(PT_SV48);
  longint unsigned root_b = pt_new_root(PT_SV39);
  for (int k = 0; k < 6; k++) va[k] = 64'h0000_0000_1900_0000 + 64'h1000 * k;
  slow_memory(60);
  set_ctx(0, ctx_make(0, 0, 0));

  // satp: Sv48 ASID a to Sv39 ASID b
  for (int k = 0; k < 6; k++) begin
    old_pa[k] = 64'h4_4000_0000 + 64'h1000 * k;
    new_pa[k] = 64'h4_4100_0000 + 64'h1000 * k;
    void'(pt_map(PT_SV48, root_a, va[k], old_pa[k], 0, PTE_LEAF_RWX, cycle));
    void'(pt_map(PT_SV39, root_b, va[k], new_pa[k], 0, PTE_LEAF_RWX, cycle));
  end
  ctx_round("satp change", 0, ctx_make(pt_atp(PT_SV48, root_a, corner_id()), 0, 0), ctx_make(
            pt_atp(PT_SV39, root_b, corner_id()), 0, 0), 0, va, old_pa, new_pa);
  if (HYP_EN == 0) begin
    bfm_defaults();
    return;
  end

  // vsatp: two VS roots in one guest, new ASID
  begin
    guest_t g = guest_new(PT_SV48, PT_SV48X4, corner_id(), corner_id());
    guest_t g2 = g;
    ctx_t   old_ctx;
    ctx_t   new_ctx;
    g2.vsroot = pt_new_guest_root(g.gmode, g.groot, cycle);
    g2.asid   = corner_id();
    for (int k = 0; k < 6; k++) va[k] = 64'h0000_0000_1910_0000 + 64'h1000 * k;
    for (int k = 0; k < 6; k++) begin
      old_pa[k] = 64'h4_4200_0000 + 64'h1000 * k;
      new_pa[k] = 64'h4_4300_0000 + 64'h1000 * k;
      void'(guest_map(
          g, va[k], 64'h1_7000_0000 + 64'h1000 * k, 0, PTE_LEAF_URWX, old_pa[k], 0, PTE_GSTAGE
      ));
      void'(guest_map(
          g2, va[k], 64'h1_7100_0000 + 64'h1000 * k, 0, PTE_LEAF_URWX, new_pa[k], 0, PTE_GSTAGE
      ));
    end
    old_ctx = guest_ctx(g);
    new_ctx = guest_ctx(g2);
    ctx_round("vsatp change", 0, old_ctx, new_ctx, 1, va, old_pa, new_pa);

    // hgatp: a second G-stage root with a new VMID maps the same VS tables, other data pages
    begin
      longint unsigned groot2 = pt_new_root(g.gmode);
      for (int k = 0; k < 6; k++) begin
        va[k] = 64'h0000_0000_1920_0000 + 64'h1000 * k;
        old_pa[k] = 64'h4_4500_0000 + 64'h1000 * k;
        void'(guest_map(
            g, va[k], 64'h1_7200_0000 + 64'h1000 * k, 0, PTE_LEAF_URWX, old_pa[k], 0, PTE_GSTAGE
        ));
        clone_g_tables(g, groot2, va[k]);
        new_pa[k] = 64'h4_4400_0000 + 64'h1000 * k;
        void'(pt_map(
            g.gmode, groot2, 64'h1_7200_0000 + 64'h1000 * k, new_pa[k], 0, PTE_GSTAGE, cycle
        ));
      end
      new_ctx = old_ctx;
      new_ctx.hgatp = pt_atp(g.gmode, groot2, corner_id());
      ctx_round("hgatp change", 0, old_ctx, new_ctx, 1, va, old_pa, new_pa);
    end
  end
  bfm_defaults();
endtask
