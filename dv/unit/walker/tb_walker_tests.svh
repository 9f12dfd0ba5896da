// Walker directed and random tests, included in tb_walker

localparam longint unsigned LEAF_RW = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D;
localparam longint unsigned LEAF_RWX = PTE_LEAF_RWX;
localparam longint unsigned LEAF_URWX = PTE_LEAF_URWX;
localparam longint unsigned RESERVED_BIT = 64'h1 << 54;
localparam longint unsigned PBMT_RESERVED = 64'h3 << `DZ_PTE_PBMT_LO;

// Directed permission case, nested mapping and random address space
typedef struct {
  string name;
  longint unsigned bits;
  int access;
  int priv;
  bit sum;
  bit mxr;
  int fault;
  int fill;
} case_t;
typedef struct {
  longint unsigned va;
  longint unsigned gpa;
  longint unsigned pa;
  int vs_level;
  int g_level;
  int size;
} map_t;
typedef struct {
  ref_ctx_t ctx;
  bit virt;
  pt_mode_e mode;
  pt_mode_e gmode;
  longint unsigned root;
  longint unsigned groot;
  longint unsigned vas[$];
  longint unsigned leaves[$];
  longint unsigned bits[$];
  bit guest_leaf[$];
} space_t;

int next_mshr = 0;
int step_reads = 0;

// Take MSHR numbers round robin
function automatic int take_mshr();
  next_mshr = (next_mshr + 1) % WALKS;
  return next_mshr;
endfunction

// Run a walk and count the PTE reads it made
task automatic run_counted(walk_t w, output done_t d, output int reads);
  int reads_at_start = reads_seen;
  run(w, take_mshr(), d);
  reads = reads_seen - reads_at_start;
endtask

task automatic run_expect(walk_t w, int fault, int fill);
  done_t d;
  w.exp_fault = fault;
  w.exp_fill  = fill;
  run(w, take_mshr(), d);
endtask

// Single stage: Sv39 and Sv48 leaves of every size
task automatic test_single(pt_mode_e mode);
  bit sv48 = (mode == PT_SV48);
  longint unsigned root = pt_new_root(mode);
  int asid = sv48 ? 12 : 11;
  ref_ctx_t c = make_ctx(pt_atp(mode, root, asid), 0, 0);
  longint unsigned va[4];
  longint unsigned pa[4];
  longint unsigned bits[4];
  int sizes[4] = '{SIZE_4K, SIZE_2M, SIZE_1G, SIZE_512G};
  int levels = sv48 ? 4 : 3;
  $display("tb_walker: single stage %s", sv48 ? "Sv48" : "Sv39");
  va[0]   = 64'h0000_0012_3456_7000;
  va[1]   = 64'h0000_0023_4560_0000;
  va[2]   = 64'h0000_0040_0000_0000;
  va[3]   = 64'h0000_7f80_0000_0000;
  pa[0]   = 64'h0000_0001_2345_6000;
  pa[1]   = 64'h0000_0002_0040_0000;
  pa[2]   = 64'h0000_0040_0000_0000;
  pa[3]   = 64'h0000_8000_0000_0000;
  bits[0] = LEAF_RW;
  bits[1] = PTE_V | PTE_R | PTE_X | PTE_A | PTE_G;
  bits[2] = LEAF_URWX;
  bits[3] = LEAF_RWX | PTE_PBMT_NC;
  if (!sv48) va[2] = 64'h0000_0040_0000_0000 - 64'h4000_0000;
  measure = 1;
  measure_kind = "single-stage";
  for (int level = 0; level < levels; level++) begin
    longint unsigned v = sv48 ? sext48(va[level]) : sext39(va[level]);
    void'(pt_map(mode, root, v, pa[level], level, bits[level], cycle));
  end
  for (int level = 0; level < levels; level++) begin
    longint unsigned v = sv48 ? sext48(va[level]) : sext39(va[level]);
    for (int access = 0; access < 4; access ++) begin
      walk_t w = make_walk(
          $sformatf(
              "single L%0d acc%0d", level, access
          ),
          v + 64'h234 + (level == 0 ? 0 : 64'h5000),
          access,
          PRIV_S,
          0,
          c
      );
      done_t d;
      w.exp_s1_size = sizes[level];
      w.exp_size = sizes[level];
      w.exp_global = (level == 1);
      w.exp_perm = perm_of(bits[level]);
      w.exp_gperm = 4'b1111;
      if (level == 2) w.ctx.sum = 1;
      w.nofill = (access == 0);
      run(w, take_mshr(), d);
    end
  end
  measure = 0;
endtask

// Malformed PTEs at every level
task automatic test_malformed(pt_mode_e mode);
  bit sv48 = (mode == PT_SV48);
  int levels = sv48 ? 4 : 3;
  longint unsigned root = pt_new_root(mode);
  int asid = 21;
  ref_ctx_t c = make_ctx(pt_atp(mode, root, asid), 0, 0);
  string names[10] = '{
      "invalid",
      "write-only",
      "reserved",
      "napot",
      "pbmt",
      "accessed pointer",
      "pbmt reserved leaf",
      "reserved leaf",
      "dirty pointer",
      "user pointer"
  };
  longint unsigned next_table = 64'h0000_0003_0000_0000;
  longint unsigned aligned = 64'h0000_8000_0000_0000;
  int slot = 0;
  $display("tb_walker: malformed PTEs, %s", sv48 ? "Sv48" : "Sv39");

  // Spoil a PTE that would otherwise walk to a good leaf
  for (int level = 0; level < levels; level++) begin
    for (int kind = 0; kind < 10; kind++) begin
      longint unsigned v = (64'h1 << (sv48 ? 46 : 37)) - 64'h1000 * (1 + slot * 257) -
          (64'h1 << (12 + 9 * (levels - 1))) * slot;
      longint unsigned pte_addr;
      longint unsigned pte;
      walk_t w;
      if (level == 0 && kind >= 8) continue;
      v = v & ~64'hfff;
      v = sv48 ? sext48(v) : sext39(v);
      void'(pt_map(mode, root, v, 64'h0000_0005_0000_0000, 0, LEAF_RW, cycle));
      pte_addr = pt_find(mode, root, v, level);
      pte = mem_read(pte_addr);
      w = make_walk($sformatf("malformed %s L%0d", names[kind], level), v, ACC_LOAD, PRIV_S, 0, c);
      case (kind)
        0: pte &= ~PTE_V;
        1: pte = (pte & ~PTE_R) | PTE_W;
        2: pte |= RESERVED_BIT;
        3: pte |= PTE_N;
        4: begin
          pte |= PTE_PBMT_NC;
          if (level == 0) w.ctx.mpbmte = 0;
        end
        5: pte = (level == 0) ? (pte & ~(PTE_RWX | PTE_A | PTE_D)) : (pte | PTE_A);
        6: pte = pt_make_pte(aligned, LEAF_RW | PBMT_RESERVED);
        7: pte = pt_make_pte(aligned, LEAF_RW | RESERVED_BIT);
        8: pte |= PTE_D;
        default: pte |= PTE_U;
      endcase
      mem_write(pte_addr, pte, cycle);
      fence(FENCE_SFENCE, asid, 0, 0, 0);
      run_expect(w, FAULT_PAGE, 0);
      slot++;
    end
  end

  // Pointer at level 0 and misaligned superpages
  for (int level = 0; level < levels; level++) begin
    longint unsigned v = sv48 ? sext48(
        64'h0000_0011_0000_0000 + (64'h1 << (12 + 9 * level)) * 3
    ) : sext39(
        64'h0000_0011_0000_0000 + (64'h1 << (12 + 9 * level)) * 3
    );
    longint unsigned pte_addr;
    walk_t w;
    void'(pt_map(mode, root, v, 64'h0000_0005_0000_0000, 0, LEAF_RW, cycle));
    pte_addr = pt_find(mode, root, v, level);
    if (level == 0) begin
      mem_write(pte_addr, pt_make_pte(next_table, PTE_V), cycle);
      w = make_walk("pointer at level 0", v, ACC_LOAD, PRIV_S, 0, c);
    end else begin
      mem_write(pte_addr, pt_make_pte(64'h0000_0200_0000_0000 + 64'h1000, LEAF_RW), cycle);
      w = make_walk($sformatf("misaligned superpage L%0d", level), v, ACC_LOAD, PRIV_S, 0, c);
    end
    fence(FENCE_SFENCE, asid, 0, 0, 0);
    run_expect(w, FAULT_PAGE, 0);
  end
endtask

// Permission rules of a single-stage leaf
task automatic test_permissions();
  longint unsigned root = pt_new_root(PT_SV39);
  int asid = 31;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, asid), 0, 0);
  longint unsigned base = 64'h0000_0000_1000_0000;
  longint unsigned page = 64'h0000_0007_0000_0000;
  case_t cases[$];
  $display("tb_walker: leaf permissions");
  cases.push_back('{"S on U page, SUM=0", LEAF_URWX, ACC_LOAD, PRIV_S, 0, 0, FAULT_PAGE, 1});
  cases.push_back('{"S load U page, SUM=1", LEAF_URWX, ACC_LOAD, PRIV_S, 1, 0, FAULT_NONE, 1});
  cases.push_back('{"S fetch U page, SUM=1", LEAF_URWX, ACC_FETCH, PRIV_S, 1, 0, FAULT_PAGE, 1});
  cases.push_back('{"U on S page", LEAF_RWX, ACC_LOAD, PRIV_U, 0, 0, FAULT_PAGE, 1});
  cases.push_back('{"U on U page", LEAF_URWX, ACC_STORE, PRIV_U, 0, 0, FAULT_NONE, 1});
  cases.push_back('{"store to read-only", PTE_V | PTE_R | PTE_A | PTE_D, ACC_STORE, PRIV_S, 0, 0,
                  FAULT_PAGE, 1});
  cases.push_back('{"AMO to read-only", PTE_V | PTE_R | PTE_A | PTE_D, ACC_AMO, PRIV_S, 0, 0,
                  FAULT_PAGE, 1});
  cases.push_back('{"fetch without X", LEAF_RW, ACC_FETCH, PRIV_S, 0, 0, FAULT_PAGE, 1});
  cases.push_back('{"load execute-only, MXR=0", PTE_V | PTE_X | PTE_A, ACC_LOAD, PRIV_S, 0, 0,
                  FAULT_PAGE, 1});
  cases.push_back('{"load execute-only, MXR=1", PTE_V | PTE_X | PTE_A, ACC_LOAD, PRIV_S, 0, 1,
                  FAULT_NONE, 1});
  cases.push_back('{"fetch execute-only", PTE_V | PTE_X | PTE_A, ACC_FETCH, PRIV_S, 0, 0,
                  FAULT_NONE, 1});
  cases.push_back('{"store to clean page, ADUE=0", PTE_V | PTE_R | PTE_W | PTE_A, ACC_STORE, PRIV_S,
                  0, 0, FAULT_PAGE, 1});
  cases.push_back('{"load of unaccessed page, ADUE=0", PTE_V | PTE_R, ACC_LOAD, PRIV_S, 0, 0,
                  FAULT_PAGE, 0});
  cases.push_back('{"Svpbmt NC", LEAF_RW | PTE_PBMT_NC, ACC_LOAD, PRIV_S, 0, 0, FAULT_NONE, 1});
  cases.push_back('{"Svpbmt IO", LEAF_RW | PTE_PBMT_IO, ACC_LOAD, PRIV_S, 0, 0, FAULT_NONE, 1});
  foreach (cases[index]) begin
    longint unsigned v = base + 64'h1000 * index;
    walk_t w;
    void'(pt_map(PT_SV39, root, v, page + 64'h1000 * index, 0, cases[index].bits, cycle));
    w = make_walk(cases[index].name, v, cases[index].access, cases[index].priv, 0, c);
    w.ctx.sum = cases[index].sum;
    w.ctx.mxr = cases[index].mxr;
    w.ctx.madue = 0;
    w.exp_perm = perm_of(cases[index].bits);
    run_expect(w, cases[index].fault, cases[index].fill);
  end

  // Svpbmt with PBMTE clear
  begin
    longint unsigned v = base + 64'h80_0000;
    walk_t w;
    void'(pt_map(PT_SV39, root, v, page, 0, LEAF_RW | PTE_PBMT_NC, cycle));
    w = make_walk("Svpbmt with PBMTE clear", v, ACC_LOAD, PRIV_S, 0, c);
    w.ctx.mpbmte = 0;
    run_expect(w, FAULT_PAGE, 0);
  end
endtask

// Svnapot leaves
task automatic test_napot();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 41;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, asid), 0, 0);
  longint unsigned v = sext48(64'h0000_1234_5670_0000);
  longint unsigned pa = 64'h0000_0009_8760_0000;
  walk_t w;
  done_t d;
  $display("tb_walker: Svnapot");
  void'(pt_map_napot(PT_SV48, root, v, pa, LEAF_RW, cycle));
  for (int page = 0; page < 16; page += 5) begin
    w = make_walk($sformatf("napot page %0d", page), v + 64'h1000 * page, ACC_LOAD, PRIV_S, 0, c);
    if (SVNAPOT_EN != 0) begin
      w.exp_fault = FAULT_NONE;
      w.exp_size = SIZE_64K;
      w.exp_s1_size = SIZE_64K;
    end else begin
      w.exp_fault = FAULT_PAGE;
    end
    run(w, take_mshr(), d);
    if (SVNAPOT_EN != 0)
      check(d.ppn == ((pa >> 12) | page), $sformatf("napot page %0d ppn %h", page, d.ppn));
  end

  // N with a wrong PPN, and N on a superpage
  begin
    longint unsigned bad = sext48(64'h0000_1234_5680_0000);
    longint unsigned pte_addr = pt_map(PT_SV48, root, bad, pa, 0, LEAF_RW, cycle);
    mem_write(pte_addr, pt_make_pte(pa | 64'h4000, LEAF_RW | PTE_N), cycle);
    fence(FENCE_SFENCE, asid, 0, 0, 0);
    run_expect(make_walk("napot PPN not 1000", bad, ACC_LOAD, PRIV_S, 0, c), FAULT_PAGE, 0);
    bad = sext48(64'h0000_1234_8000_0000);
    pte_addr = pt_map(PT_SV48, root, bad, 64'h0000_0010_0000_0000, 1, LEAF_RW, cycle);
    mem_write(pte_addr, pt_make_pte(64'h0000_0010_0000_8000, LEAF_RW | PTE_N), cycle);
    fence(FENCE_SFENCE, asid, 0, 0, 0);
    run_expect(make_walk("napot on 2M leaf", bad, ACC_LOAD, PRIV_S, 0, c), FAULT_PAGE, 0);
  end
endtask

// Hardware A/D updates, a lost compare and AXI errors
task automatic test_updates();
  longint unsigned root = pt_new_root(PT_SV39);
  int asid = 51;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, asid), 0, 0);
  longint unsigned base = 64'h0000_0000_2000_0000;
  longint unsigned page = 64'h0000_0008_0000_0000;
  longint unsigned pte_addr;
  int retries;
  bit svadu = (SVADU_EN != 0);
  $display("tb_walker: A/D updates");

  // Set A on a load
  pte_addr = pt_map(PT_SV39, root, base, page, 0, PTE_V | PTE_R | PTE_W, cycle);
  run_expect(make_walk("A update on load", base, ACC_LOAD, PRIV_S, 0, c),
             svadu ? FAULT_NONE : FAULT_PAGE, svadu);
  check((mem_read(pte_addr) & (PTE_A | PTE_D)) == (svadu ? PTE_A : 0), "A set by load update");

  // Set A and D on a store
  pte_addr = pt_map(PT_SV39, root, base + 64'h1000, page, 0, PTE_V | PTE_R | PTE_W, cycle);
  run_expect(make_walk("A and D update on store", base + 64'h1000, ACC_STORE, PRIV_S, 0, c),
             svadu ? FAULT_NONE : FAULT_PAGE, svadu);
  check((mem_read(pte_addr) & (PTE_A | PTE_D)) == (svadu ? (PTE_A | PTE_D) : 0),
        "A and D set by store update");

  // Lose the compare to an edit that keeps the page usable
  pte_addr = pt_map(PT_SV39, root, base + 64'h2000, page, 0, PTE_V | PTE_R | PTE_W, cycle);
  race_armed = 1;
  race_addr = pte_addr;
  race_data = pt_make_pte(page + 64'h5000, PTE_V | PTE_R);
  retries = retries_seen;
  begin
    done_t d;
    walk_t w = make_walk("compare lost, retried", base + 64'h2000, ACC_LOAD, PRIV_S, 0, c);
    w.exp_fault = svadu ? FAULT_NONE : FAULT_PAGE;
    run(w, take_mshr(), d);
    if (svadu) begin
      check(retries_seen == retries + 1, "one A/D retry counted");
      check(d.ppn == ((page + 64'h5000) >> 12), "retry uses the edited PTE");
      check(mem_read(pte_addr) == pt_make_pte(page + 64'h5000, PTE_V | PTE_R | PTE_A),
            "retry sets A on the edited PTE");
    end
  end
  race_armed = 0;

  // Lose the compare to an edit that invalidates the PTE
  pte_addr   = pt_map(PT_SV39, root, base + 64'h3000, page, 0, PTE_V | PTE_R | PTE_W, cycle);
  race_armed = 1;
  race_addr  = pte_addr;
  race_data  = 0;
  run_expect(make_walk("compare lost to invalidation", base + 64'h3000, ACC_LOAD, PRIV_S, 0, c),
             FAULT_PAGE, 0);
  race_armed = 0;

  // AXI errors on a PTE read at each level
  for (int level = 0; level < 3; level++) begin
    longint unsigned v = base + 64'h4000_0000 * (level + 1) + 64'h20_0000 * (level + 1);
    pte_addr = pt_map(PT_SV39, root, v, page, 0, LEAF_RW, cycle);
    pte_addr = pt_find(PT_SV39, root, v, level);
    mem_set_error(pte_addr, (level == 1) ? MEM_RESP_DECERR : MEM_RESP_SLVERR);
    fence(FENCE_SFENCE, asid, 0, 0, 0);
    run_expect(make_walk($sformatf("AXI error L%0d", level), v, ACC_LOAD, PRIV_S, 0, c),
               FAULT_ACCESS, 0);
    mem_set_error(pte_addr, MEM_RESP_OKAY);
  end
endtask

// Two-stage walks
task automatic test_nested(pt_mode_e vsmode, pt_mode_e gmode);
  longint unsigned groot = pt_new_root(gmode);
  longint unsigned vsroot = pt_new_guest_root(gmode, groot, cycle);
  int vmid = (vsmode == PT_SV48 ? 2 : 0) + (gmode == PT_SV48X4 ? 1 : 0) + 100;
  ref_ctx_t c = make_ctx(0, pt_atp(vsmode, vsroot, 7), pt_atp(gmode, groot, vmid));
  bit vs48 = (vsmode == PT_SV48);
  map_t maps[4];
  $display("tb_walker: nested %s over %s", vs48 ? "Sv48" : "Sv39",
           (gmode == PT_SV48X4) ? "Sv48x4" : "Sv39x4");
  maps[0] = '{
      64'h0000_0012_3456_7000,
      64'h0000_0000_7654_3000,
      64'h0000_0001_1111_1000,
      0,
      0,
      SIZE_4K
  };
  maps[1] = '{
      64'h0000_0020_0040_0000,
      64'h0000_0000_8060_0000,
      64'h0000_0001_2222_2000,
      1,
      0,
      SIZE_4K
  };
  maps[2] = '{
      64'h0000_0030_0000_3000,
      64'h0000_0000_9000_3000,
      64'h0000_0001_4000_0000,
      0,
      1,
      SIZE_4K
  };
  maps[3] = '{
      64'h0000_0040_0000_0000,
      64'h0000_0001_c000_0000,
      64'h0000_0002_c000_0000,
      2,
      2,
      SIZE_1G
  };
  measure = 1;
  measure_kind = "nested";
  foreach (maps[index]) begin
    longint unsigned v = vs48 ? sext48(maps[index].va) : sext39(maps[index].va);
    void'(pt_map_guest(
        vsmode, vsroot, gmode, groot, v, maps[index].gpa, maps[index].vs_level, LEAF_URWX, cycle
    ));
    void'(pt_map(
        gmode, groot, maps[index].gpa, maps[index].pa, maps[index].g_level, PTE_GSTAGE, cycle
    ));
  end
  foreach (maps[index]) begin
    longint unsigned v = vs48 ? sext48(maps[index].va) : sext39(maps[index].va);
    for (int access = 0; access < 4; access ++) begin
      walk_t w = make_walk(
          $sformatf("nested map%0d acc%0d", index, access), v + 64'h468, access, PRIV_U, 1, c
      );
      done_t d;
      w.exp_fault = FAULT_NONE;
      w.exp_fill = 1;
      w.exp_size = maps[index].size;
      w.exp_s1_size = (maps[index].vs_level == 0) ? SIZE_4K :
          (maps[index].vs_level == 1) ? SIZE_2M : SIZE_1G;
      w.exp_perm = perm_of(LEAF_URWX);
      w.exp_gperm = gperm_of(PTE_GSTAGE);
      w.exp_global = 0;
      run(w, take_mshr(), d);
    end
  end
  measure = 0;
endtask

// G-stage-only and VS-stage-only walks
task automatic test_one_stage_virtual();
  longint unsigned groot = pt_new_root(PT_SV48X4);
  longint unsigned vsroot = pt_new_root(PT_SV39);
  ref_ctx_t gonly = make_ctx(0, 0, pt_atp(PT_SV48X4, groot, 201));
  ref_ctx_t vsonly = make_ctx(
      0, pt_atp(PT_SV39, vsroot, 9), pt_atp(PT_SV39X4, 0, 202) & ~(64'hf << 60)
  );
  walk_t w;
  done_t d;
  $display("tb_walker: G-stage-only and VS-stage-only");
  void'(pt_map(
      PT_SV48X4,
      groot,
      64'h0000_0123_4560_0000,
      64'h0000_0003_3320_0000,
      1,
      PTE_GSTAGE | PTE_PBMT_IO,
      cycle
  ));
  w = make_walk("G-stage only", 64'h0000_0123_4567_8000, ACC_STORE, PRIV_S, 1, gonly);
  w.exp_fault = FAULT_NONE;
  w.exp_size = SIZE_2M;
  w.exp_s1_size = SIZE_2M;
  w.exp_perm = 5'b11111;
  w.exp_global = 0;
  run(w, take_mshr(), d);
  check(d.pbmt == 2, "G-stage PBMT in G-only walk");

  void'(pt_map(
      PT_SV39, vsroot, 64'h0000_0000_4000_0000, 64'h0000_0004_4000_0000, 2, LEAF_URWX, cycle
  ));
  w = make_walk("VS-stage only", 64'h0000_0000_4567_8000, ACC_LOAD, PRIV_U, 1, vsonly);
  w.exp_fault = FAULT_NONE;
  w.exp_size = SIZE_1G;
  w.exp_gperm = 4'b1111;
  run(w, take_mshr(), d);
endtask

// G-stage faults on implicit and explicit accesses
task automatic test_guest_faults();
  longint unsigned groot = pt_new_root(PT_SV39X4);
  longint unsigned vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
  int vmid = 300;
  ref_ctx_t c = make_ctx(0, pt_atp(PT_SV39, vsroot, 3), pt_atp(PT_SV39X4, groot, vmid));
  longint unsigned v;
  longint unsigned leaf_gpa;
  longint unsigned table_gpa;
  longint unsigned pte_gpa;
  longint unsigned g_leaf;
  walk_t w;
  done_t d;
  $display("tb_walker: G-stage faults");

  // G stage unmaps the page holding a VS-stage non-leaf table
  v = 64'h0000_0001_0020_3000;
  void'(pt_map_guest(
      PT_SV39, vsroot, PT_SV39X4, groot, v, 64'h0000_0000_5000_0000, 0, LEAF_URWX, cycle
  ));
  void'(pt_map(
      PT_SV39X4, groot, 64'h0000_0000_5000_0000, 64'h0000_0006_0000_0000, 0, PTE_GSTAGE, cycle
  ));
  table_gpa = pt_pte_pa(pt_guest_read(PT_SV39X4, groot, vsroot + 8 * pt_index(PT_SV39, v, 2)));
  pte_gpa = table_gpa + 8 * pt_index(PT_SV39, v, 1);
  g_leaf = pt_find(PT_SV39X4, groot, table_gpa, 0);
  mem_write(g_leaf, mem_read(g_leaf) & ~PTE_V, cycle);
  fence(FENCE_HGVMA, 0, 0, vmid, 0);
  w = make_walk("G fault on VS non-leaf read", v, ACC_LOAD, PRIV_U, 1, c);
  w.exp_fault = FAULT_GUEST;
  w.exp_fill = 0;
  run(w, take_mshr(), d);
  check(d.implicit && d.gpa == pte_gpa, $sformatf("implicit GPA %h, expected %h", d.gpa, pte_gpa));
  mem_write(g_leaf, mem_read(g_leaf) | PTE_V, cycle);

  // G-stage page of a VS leaf without W, and without D, when the leaf needs A
  for (int variant = 0; variant < 3; variant++) begin
    v = 64'h0000_0001_4000_0000 + 64'h20_0000 * variant;
    leaf_gpa = pt_map_guest(
        PT_SV39,
        vsroot,
        PT_SV39X4,
        groot,
        v,
        64'h0000_0000_5100_0000,
        0,
        PTE_V | PTE_R | PTE_W | PTE_U,
        cycle
    );
    void'(pt_map(
        PT_SV39X4, groot, 64'h0000_0000_5100_0000, 64'h0000_0006_1000_0000, 0, PTE_GSTAGE, cycle
    ));
    g_leaf = pt_find(PT_SV39X4, groot, leaf_gpa, 0);
    if (variant == 0) mem_write(g_leaf, mem_read(g_leaf) & ~PTE_W, cycle);
    else mem_write(g_leaf, mem_read(g_leaf) & ~PTE_D, cycle);
    fence(FENCE_HGVMA, 0, 0, vmid, 0);
    w = make_walk(
        $sformatf(
            "VS A update, G page %s",
            (variant == 0) ? "without W" : (variant == 1) ? "without D, MADUE=1" :
                            "without D, MADUE=0"
        ),
        v,
        ACC_LOAD,
        PRIV_U,
        1,
        c
    );
    w.ctx.madue = (variant != 2);
    if (SVADU_EN == 0) begin
      w.exp_fault = FAULT_PAGE;
    end else if (variant == 1) begin
      w.exp_fault = FAULT_NONE;
    end else begin
      w.exp_fault = FAULT_GUEST;
      w.exp_fill  = 0;
    end
    run(w, take_mshr(), d);
    if (SVADU_EN != 0 && variant != 1)
      check(d.implicit && d.gpa == leaf_gpa, $sformatf(
            "implicit GPA %h, expected %h", d.gpa, leaf_gpa));
    if (SVADU_EN != 0 && variant == 1) begin
      check((mem_read(g_leaf) & PTE_D) != 0, "G-stage D set before the VS update");
      check((pt_guest_read(PT_SV39X4, groot, leaf_gpa) & PTE_A) != 0, "VS leaf A set");
    end
  end

  // Final GPA without G-stage W for a store
  v = 64'h0000_0001_8000_0000;
  void'(pt_map_guest(
      PT_SV39, vsroot, PT_SV39X4, groot, v, 64'h0000_0000_5200_0000, 0, LEAF_URWX, cycle
  ));
  void'(pt_map(
      PT_SV39X4,
      groot,
      64'h0000_0000_5200_0000,
      64'h0000_0006_2000_0000,
      0,
      PTE_GSTAGE & ~PTE_W,
      cycle
  ));
  w = make_walk("final GPA without G W", v + 64'h123, ACC_STORE, PRIV_U, 1, c);
  w.exp_fault = FAULT_GUEST;
  w.exp_fill = 1;
  w.exp_gperm = gperm_of(PTE_GSTAGE & ~PTE_W);
  run(w, take_mshr(), d);
  check(!d.implicit && d.gpa == 64'h0000_0000_5200_0000, $sformatf("explicit GPA %h", d.gpa));

  // Final GPA whose G-stage leaf has U clear: the entry's G-stage bits cannot hold the failure
  v = 64'h0000_0001_a000_0000;
  void'(pt_map_guest(
      PT_SV39, vsroot, PT_SV39X4, groot, v, 64'h0000_0000_5500_0000, 0, LEAF_URWX, cycle
  ));
  g_leaf = pt_map(
      PT_SV39X4,
      groot,
      64'h0000_0000_5500_0000,
      64'h0000_0006_5500_0000,
      0,
      PTE_GSTAGE & ~PTE_U,
      cycle
  );
  for (int operation = ACC_LOAD; operation <= ACC_STORE; operation++) begin
    w = make_walk(
        $sformatf(
            "final GPA without G U, access %0d", operation
        ),
        v + 64'h40,
        operation,
        PRIV_U,
        1,
        c
    );
    w.exp_fault = FAULT_GUEST;
    w.exp_fill = 0;
    run(w, take_mshr(), d);
    check(!d.implicit && d.gpa == 64'h0000_0000_5500_0000, $sformatf("explicit GPA %h", d.gpa));
  end

  // Same page through a G-stage-only walk (vsatp Bare)
  begin
    ref_ctx_t g_only = make_ctx(0, 0, pt_atp(PT_SV39X4, groot, vmid));
    w = make_walk("G-only walk, G leaf without U", 64'h0000_0000_5500_0080, ACC_LOAD, PRIV_S, 1,
                  g_only);
    w.exp_fault = FAULT_GUEST;
    w.exp_fill = 0;
    run(w, take_mshr(), d);
  end

  // Leaf rewritten to U=1 without W and no fence: a store still faults, now with a fill
  mem_write(g_leaf, (mem_read(g_leaf) | PTE_U) & ~PTE_W, cycle);
  w = make_walk("final GPA, G leaf rewritten without W", v + 64'h80, ACC_STORE, PRIV_U, 1, c);
  w.exp_fault = FAULT_GUEST;
  w.exp_fill = 1;
  w.exp_gperm = gperm_of(PTE_GSTAGE & ~PTE_W);
  run(w, take_mshr(), d);
  w = make_walk("final GPA, G leaf rewritten, load", v + 64'h80, ACC_LOAD, PRIV_U, 1, c);
  run_expect(w, FAULT_NONE, 1);

  // VS non-leaf pointing beyond the Sv39x4 range, aliasing a good table if bit 41 were dropped
  v = 64'h0000_0001_c000_0000;
  void'(pt_map_guest(
      PT_SV39, vsroot, PT_SV39X4, groot, v, 64'h0000_0000_5300_0000, 0, LEAF_URWX, cycle
  ));
  void'(pt_map(
      PT_SV39X4, groot, 64'h0000_0000_5300_0000, 64'h0000_0006_3000_0000, 0, PTE_GSTAGE, cycle
  ));
  pte_gpa   = vsroot + 8 * pt_index(PT_SV39, v, 2);
  table_gpa = pt_pte_pa(pt_guest_read(PT_SV39X4, groot, pte_gpa)) | (64'h1 << 41);
  pt_guest_write(PT_SV39X4, groot, pte_gpa, pt_make_pte(table_gpa, PTE_V), cycle);
  fence(FENCE_HVVMA, 0, 1, vmid, 0);
  w = make_walk("VS table beyond GPA range", v, ACC_LOAD, PRIV_U, 1, c);
  w.exp_fault = FAULT_GUEST;
  run(w, take_mshr(), d);
  check(d.implicit && d.gpa == table_gpa + 8 * pt_index(PT_SV39, v, 1), $sformatf(
        "out-of-range table GPA %h", d.gpa));

  // Final GPA one bit beyond the range, aliasing a mapped page
  v = 64'h0000_0002_0000_0000;
  void'(pt_map_guest(
      PT_SV39, vsroot, PT_SV39X4, groot, v, 64'h0000_0200_5300_0000, 0, LEAF_URWX, cycle
  ));
  w = make_walk("final GPA beyond range", v, ACC_LOAD, PRIV_U, 1, c);
  w.exp_fault = FAULT_GUEST;
  w.exp_fill = 0;
  run(w, take_mshr(), d);
  check(!d.implicit && d.gpa == 64'h0000_0200_5300_0000, $sformatf("explicit GPA %h", d.gpa));

  // Highest in-range GPA translates
  v = 64'h0000_0002_4000_0000;
  void'(pt_map_guest(
      PT_SV39, vsroot, PT_SV39X4, groot, v, 64'h0000_01ff_fff0_0000, 0, LEAF_URWX, cycle
  ));
  void'(pt_map(
      PT_SV39X4, groot, 64'h0000_01ff_fff0_0000, 64'h0000_0006_4000_0000, 0, PTE_GSTAGE, cycle
  ));
  run_expect(make_walk("highest Sv39x4 GPA", v, ACC_LOAD, PRIV_U, 1, c), FAULT_NONE, 1);

  // VS-stage permission rules at V=1
  begin
    longint unsigned vs_bits[4];
    string vs_names[4];
    vs_bits[0] = PTE_V | PTE_X | PTE_A | PTE_U;
    vs_bits[1] = PTE_V | PTE_X | PTE_A | PTE_U;
    vs_bits[2] = PTE_V | PTE_R | PTE_A | PTE_D;
    vs_bits[3] = PTE_V | PTE_R | PTE_A | PTE_U;
    for (int n = 0; n < 6; n++) begin
      v = 64'h0000_0002_8000_0000 + 64'h1000 * n;
      void'(pt_map_guest(
          PT_SV39, vsroot, PT_SV39X4, groot, v, 64'h0000_0000_5400_0000, 0, vs_bits[n%4], cycle
      ));
    end
    void'(pt_map(
        PT_SV39X4, groot, 64'h0000_0000_5400_0000, 64'h0000_0006_5000_0000, 0, PTE_GSTAGE, cycle
    ));
    w = make_walk("VU load execute-only, HS MXR=1", v - 64'h5000, ACC_LOAD, PRIV_U, 1, c);
    w.ctx.mxr = 1;
    run_expect(w, FAULT_NONE, 1);
    w = make_walk("VU load execute-only, only vsstatus.MXR=0", v - 64'h4000, ACC_LOAD, PRIV_U, 1,
                  c);
    run_expect(w, FAULT_PAGE, 0);
    w = make_walk("VS store to read-only page", v - 64'h3000, ACC_STORE, PRIV_S, 1, c);
    run_expect(w, FAULT_PAGE, 0);
    w = make_walk("VS load of user page, vsstatus.SUM=1", v - 64'h2000, ACC_LOAD, PRIV_S, 1, c);
    w.ctx.vsum = 1;
    run_expect(w, FAULT_NONE, 1);
    w = make_walk("VS load of user page, only sstatus.SUM=1", v - 64'h2000, ACC_LOAD, PRIV_S, 1, c);
    w.ctx.sum = 1;
    run_expect(w, FAULT_PAGE, 0);
  end
endtask

// Walk caches: hits, bypass for nofill, invalidation by fences
task automatic test_walk_caches();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 61;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, asid), 0, 0);
  longint unsigned v = sext48(64'h0000_5555_5555_5000);
  walk_t w;
  done_t d;
  int reads;
  $display("tb_walker: walk caches");
  fence_all();
  void'(pt_map(PT_SV48, root, v, 64'h0000_0007_7770_0000, 0, LEAF_RW, cycle));
  void'(pt_map(PT_SV48, root, v + 64'h1000, 64'h0000_0007_7771_0000, 0, LEAF_RW, cycle));
  run_counted(make_walk("cold walk", v, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 4, $sformatf("cold Sv48 walk read %0d PTEs", reads));
  run_counted(make_walk("warm walk", v + 64'h1000, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 1, $sformatf("warm Sv48 walk read %0d PTEs", reads));
  w = make_walk("nofill walk", v + 64'h1000, ACC_LOAD, PRIV_S, 0, c);
  w.nofill = 1;
  run_counted(w, d, reads);
  check(reads == 1, $sformatf("nofill walk of a cached root read %0d PTEs", reads));
  w = make_walk("other domain", v + 64'h1000, ACC_LOAD, PRIV_S, 0, c);
  w.domain = 3;
  run_counted(w, d, reads);
  check(reads == 4, $sformatf("walk in another domain read %0d PTEs", reads));
  fence(FENCE_SFENCE, asid + 1, 0, 0, 0);
  run_counted(make_walk("after other ASID fence", v, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 1, $sformatf("walk after another ASID's fence read %0d PTEs", reads));
  fence(FENCE_SFENCE, asid, 0, 0, 0);
  run_counted(make_walk("after own ASID fence", v, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 4, $sformatf("walk after its ASID's fence read %0d PTEs", reads));

  // Stale non-leaf entries serve until a fence, then the new table is used
  begin
    longint unsigned level1 = pt_find(PT_SV48, root, v, 1);
    longint unsigned old_pte = mem_read(level1);
    longint unsigned new_table = pt_alloc(64'h1000, 64'h1000);
    mem_write(new_table + 8 * pt_index(PT_SV48, v, 0), pt_make_pte(64'h0000_0007_7790_0000, LEAF_RW
              ), cycle);
    mem_write(level1, pt_make_pte(new_table, PTE_V), cycle);
    fence(FENCE_SFENCE, 0, 1, 0, 0);
    w = make_walk("new table after fence", v, ACC_LOAD, PRIV_S, 0, c);
    run(w, take_mshr(), d);
    check(d.ppn == (64'h0000_0007_7790_0000 >> 12), "walk uses the table written before the fence");
    mem_write(level1, old_pte, cycle);
    fence(FENCE_SFENCE, 0, 1, 0, 0);
  end

  if (HYP_EN != 0) begin
    longint unsigned groot = pt_new_root(PT_SV48X4);
    longint unsigned vsroot = pt_new_guest_root(PT_SV48X4, groot, cycle);
    int vmid = 400;
    ref_ctx_t n = make_ctx(0, pt_atp(PT_SV48, vsroot, 5), pt_atp(PT_SV48X4, groot, vmid));
    longint unsigned gv = sext48(64'h0000_3333_4444_5000);
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, gv, 64'h0000_0000_6666_0000, 0, LEAF_URWX, cycle
    ));
    void'(pt_map(
        PT_SV48X4, groot, 64'h0000_0000_6666_0000, 64'h0000_0008_8888_0000, 0, PTE_GSTAGE, cycle
    ));
    w = make_walk("nested nofill", gv, ACC_LOAD, PRIV_U, 1, n);
    w.nofill = 1;
    run_counted(w, d, reads);
    check(reads == 24, $sformatf("Sv48 over Sv48x4 without caches read %0d PTEs", reads));
    run_counted(make_walk("nested cold", gv, ACC_LOAD, PRIV_U, 1, n), d, reads);
    $display("tb_walker: nested cold walk with caches read %0d PTEs", reads);
    check(reads <= 24, "nested cold walk reads at most 24 PTEs");
    run_counted(make_walk("nested warm", gv, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads == 1, $sformatf("nested warm walk read %0d PTEs", reads));
    fence(FENCE_HVVMA, 5, 0, vmid, 0);
    run_counted(make_walk("nested after VVMA", gv, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads == 4, $sformatf("nested walk after HFENCE.VVMA read %0d PTEs", reads));
    fence(FENCE_HGVMA, 0, 0, vmid, 0);
    run_counted(make_walk("nested after GVMA", gv, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads > 4, $sformatf("nested walk after HFENCE.GVMA read %0d PTEs", reads));
  end
endtask

// Fence marks while walking, while holding a completion, and with an atomic outstanding
task automatic test_marks();
  longint unsigned root = pt_new_root(PT_SV39);
  int asid = 71;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, asid), 0, 0);
  ref_ctx_t other = make_ctx(pt_atp(PT_SV39, root, asid + 1), 0, 0);
  longint unsigned v = 64'h0000_0000_3000_0000;
  walk_t w;
  int settles;
  int first;
  int second;
  $display("tb_walker: fence marks");
  void'(pt_map(PT_SV39, root, v, 64'h0000_0009_0000_0000, 0, LEAF_RW, cycle));
  void'(pt_map(
      PT_SV39, root, v + 64'h1000, 64'h0000_0009_0000_1000, 0, PTE_V | PTE_R | PTE_W, cycle
  ));
  latency_min = 20;
  latency_max = 20;

  // Mark one of two walks mid-walk
  first = take_mshr();
  second = take_mshr();
  w = make_walk("marked mid-walk", v, ACC_LOAD, PRIV_S, 0, c);
  w.exp_marked = 1;
  start_walk(first, w);
  w = make_walk("other ASID, not marked", v, ACC_LOAD, PRIV_S, 0, other);
  w.exp_marked = 0;
  start_walk(second, w);
  repeat (30) @(negedge clk);
  fence(FENCE_SFENCE, asid, 0, 0, 0);
  wait_all();

  // Mark by address space: VMID for HFENCE.VVMA, every V=1 walk for HFENCE.GVMA of all VMIDs
  if (HYP_EN != 0) begin
    longint unsigned groot = pt_new_root(PT_SV39X4);
    ref_ctx_t g1 = make_ctx(0, 0, pt_atp(PT_SV39X4, groot, 700));
    ref_ctx_t g2 = make_ctx(0, 0, pt_atp(PT_SV39X4, groot, 701));
    int m[3];
    void'(pt_map(
        PT_SV39X4, groot, 64'h0000_0000_7000_0000, 64'h0000_000c_0000_0000, 0, PTE_GSTAGE, cycle
    ));
    for (int round = 0; round < 2; round++) begin
      w = make_walk("V=1 VMID 700", 64'h0000_0000_7000_0000, ACC_LOAD, PRIV_S, 1, g1);
      w.exp_marked = 1;
      m[0] = take_mshr();
      start_walk(m[0], w);
      w = make_walk("V=1 VMID 701", 64'h0000_0000_7000_0000, ACC_LOAD, PRIV_S, 1, g2);
      w.exp_marked = round;
      w.nofill = 1;
      m[1] = take_mshr();
      start_walk(m[1], w);
      w = make_walk("V=0 beside HFENCE", v, ACC_LOAD, PRIV_S, 0,
                    make_ctx(pt_atp(PT_SV39, root, 0), 0, 0));
      w.exp_marked = 0;
      m[2] = take_mshr();
      start_walk(m[2], w);
      repeat (8) @(negedge clk);
      if (round == 0) fence(FENCE_HVVMA, 0, 0, 700, 1);
      else fence(FENCE_HGVMA, 0, 0, 0, 1);
      wait_all();
    end
    w = make_walk("V=1 beside SFENCE of all", 64'h0000_0000_7000_0000, ACC_LOAD, PRIV_S, 1, g1);
    w.exp_marked = 0;
    m[0] = take_mshr();
    start_walk(m[0], w);
    repeat (8) @(negedge clk);
    fence(FENCE_SFENCE, 0, 1, 0, 1);
    wait_all();
  end

  // Mark a held completion
  done_ready_pct = 0;
  w = make_walk("marked while held", v, ACC_LOAD, PRIV_S, 0, c);
  w.exp_marked = 1;
  first = take_mshr();
  start_walk(first, w);
  while (!m_done_valid) @(negedge clk);
  repeat (3) @(negedge clk);
  fence(FENCE_SFENCE, 0, 1, 0, 0);
  done_ready_pct = 100;
  wait_all();

  // Hold the settle while a marked walk's atomic is outstanding
  if (SVADU_EN != 0) begin
    longint unsigned atomic_done;
    int atomics = atomics_seen;
    w = make_walk("marked with atomic outstanding", v + 64'h1000, ACC_LOAD, PRIV_S, 0, c);
    w.exp_marked = 1;
    first = take_mshr();
    start_walk(first, w);
    while (atomics_seen == atomics) @(negedge clk);
    settles = settles_seen;
    fence(FENCE_SFENCE, asid, 0, 0, 0);
    fence(FENCE_SFENCE, asid + 5, 0, 0, 0);
    repeat (5) @(negedge clk);
    check(settles_seen == settles, "settle waits for the marked atomic");
    while (!s_amorsp_valid) @(negedge clk);
    atomic_done = cycle;
    while (settles_seen < settles + 2) @(negedge clk);
    check(cycle >= atomic_done, "settle after the atomic returned");
    wait_all();
  end
  latency_min = 4;
  latency_max = 4;
endtask

// Four concurrent walks over random tables, with backpressure, edits and fences
task automatic test_random(int walks_total);
  space_t spaces[$];
  int count = (HYP_EN != 0) ? 6 : 2;
  $display("tb_walker: random, %0d walks", walks_total);
  latency_min = 1;
  latency_max = 24;
  read_ready_pct = 70;
  atomic_ready_pct = 70;
  done_ready_pct = 70;
  fence_all();
  for (int s = 0; s < count; s++) begin
    space_t sp;
    int maps = 24;
    sp.virt  = (s >= 2);
    sp.mode  = (s % 2 == 0) ? PT_SV39 : PT_SV48;
    sp.gmode = (s % 3 == 0) ? PT_SV39X4 : PT_SV48X4;
    if (!sp.virt) begin
      sp.root = pt_new_root(sp.mode);
      sp.ctx  = make_ctx(pt_atp(sp.mode, sp.root, 500 + s), 0, 0);
    end else begin
      sp.groot = pt_new_root(sp.gmode);
      if (s == 5) begin
        sp.ctx = make_ctx(0, 0, pt_atp(sp.gmode, sp.groot, 600 + s));
      end else begin
        sp.root = pt_new_guest_root(sp.gmode, sp.groot, cycle);
        sp.ctx =
            make_ctx(0, pt_atp(sp.mode, sp.root, 500 + s), pt_atp(sp.gmode, sp.groot, 600 + s));
      end
    end
    sp.ctx.sum   = $urandom_range(1);
    sp.ctx.madue = $urandom_range(3) != 0;
    sp.ctx.hadue = $urandom_range(3) != 0;
    for (int m = 0; m < maps; m++) begin
      longint unsigned va = (longint'($urandom()) << 12) & 64'h0000_003f_ffff_f000;
      longint unsigned target = (longint'($urandom_range(32'hfffff)) << 12) | 64'h4000_0000;
      int level = ($urandom_range(3) == 0) ? 1 : 0;
      longint unsigned bits = PTE_V | PTE_R;
      longint unsigned leaf;
      if ($urandom_range(1)) bits |= PTE_W;
      if ($urandom_range(3) == 0) bits |= PTE_X;
      if ($urandom_range(1)) bits |= PTE_U;
      if ($urandom_range(3) != 0) bits |= PTE_A;
      if ($urandom_range(2) != 0) bits |= PTE_D;
      if ($urandom_range(7) == 0) bits |= PTE_G;
      if ($urandom_range(15) == 0) bits |= PTE_PBMT_NC;
      if ($urandom_range(31) == 0) bits &= ~PTE_V;
      if (s == 5) bits |= PTE_U;
      if (level == 1) begin
        va &= ~64'h1f_ffff;
        target &= ~64'h1f_ffff;
      end
      if (!sp.virt) begin
        leaf = pt_map(
            sp.mode,
            sp.root,
            (sp.mode == PT_SV39) ? sext39(
                va
            ) : sext48(
                va
            ),
            target,
            level,
            bits,
            cycle
        );
        sp.guest_leaf.push_back(0);
      end else if (s == 5) begin
        leaf = pt_map(
            sp.gmode,
            sp.groot,
            va,
            target | 64'h1_0000_0000,
            level,
            bits | PTE_U | (($urandom_range(
                3
            ) != 0) ? PTE_A : 0),
            cycle
        );
        sp.guest_leaf.push_back(0);
      end else begin
        leaf = pt_map_guest(sp.mode, sp.root, sp.gmode, sp.groot, va, target, level, bits, cycle);
        void'(pt_map(
            sp.gmode,
            sp.groot,
            target & ~64'h1f_ffff,
            (target & ~64'h1f_ffff) | 64'h2_0000_0000,
            ($urandom_range(
                1
            ) == 0) ? 1 : 0,
            PTE_GSTAGE,
            cycle
        ));
        sp.guest_leaf.push_back(1);
      end
      sp.vas.push_back(va);
      sp.leaves.push_back(leaf);
      sp.bits.push_back(bits);
    end
    spaces.push_back(sp);
  end

  for (int n = 0; n < walks_total; n++) begin
    int s = $urandom_range(count - 1);
    int m = $urandom_range(spaces[s].vas.size() - 1);
    longint unsigned va = spaces[s].vas[m] | $urandom_range(32'hfff);
    longint unsigned bits = spaces[s].bits[m];
    longint unsigned leaf_addr = spaces[s].leaves[m];
    int access = $urandom_range(3);
    int priv = $urandom_range(1);
    walk_t w;
    if (s != 5) va = (spaces[s].mode == PT_SV39) ? sext39(va) : sext48(va);
    if (spaces[s].guest_leaf[m])
      leaf_addr = pt_gpa_to_pa(spaces[s].gmode, spaces[s].groot, leaf_addr);

    // Mostly pick an access the leaf allows
    if ($urandom_range(3) != 0) begin
      priv = (bits & PTE_U) ? PRIV_U : PRIV_S;
      if (bits & PTE_W) access = $urandom_range(ACC_AMO, ACC_LOAD);
      else if (bits & PTE_X) access = $urandom_range(1) ? ACC_FETCH : ACC_LOAD;
      else access = ACC_LOAD;
    end
    w = make_walk($sformatf("random %0d space %0d", n, s), va, access, priv, spaces[s].virt,
                  spaces[s].ctx);
    w.exp_marked = -1;
    w.nofill = ($urandom_range(15) == 0);
    w.domain = $urandom_range(1);

    // Second agent clears A and D of the leaf, and may race the walk's atomic
    if ($urandom_range(5) == 0 && s != 5 && leaf_addr != ~64'h0) begin
      mem_write(leaf_addr, mem_read(leaf_addr) & ~(PTE_A | PTE_D), cycle);
      if (!race_armed && $urandom_range(1)) begin
        race_armed = 1;
        race_addr  = leaf_addr;
        race_data  = mem_read(leaf_addr) ^ (($urandom_range(1) != 0) ? PTE_X : PTE_D);
      end
    end

    // Make a leaf word answer with an AXI error from now on, except G-stage leaves the nested TLB may hold
    if ($urandom_range(79) == 0 && s != 5 && leaf_addr != ~64'h0)
      mem_set_error(leaf_addr, MEM_RESP_SLVERR);

    if ($urandom_range(31) == 0) begin
      if (spaces[s].virt) fence(FENCE_HVVMA, 0, 1, 600 + s, 0);
      else fence(FENCE_SFENCE, 500 + s, 0, 0, 0);
    end
    start_walk(take_mshr(), w);
  end
  wait_all();
  race_armed = 0;
  latency_min = 4;
  latency_max = 4;
  read_ready_pct = 100;
  atomic_ready_pct = 100;
  done_ready_pct = 100;
endtask

// Four walks at once, and a fifth that waits for a free context
task automatic test_concurrent();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 91), 0, 0);
  int mshrs[5];
  int done_before = completions;
  $display("tb_walker: four concurrent walks");
  fence_all();
  latency_min = 12;
  latency_max = 12;
  for (int n = 0; n < 5; n++) begin
    longint unsigned v = sext48(64'h0000_0100_0000_0000 * (n + 1) + 64'h1000 * n);
    void'(pt_map(PT_SV48, root, v, 64'h0000_000b_0000_0000 + 64'h1000 * n, 0, LEAF_RW, cycle));
  end
  for (int n = 0; n < 4; n++) begin
    longint unsigned v = sext48(64'h0000_0100_0000_0000 * (n + 1) + 64'h1000 * n);
    walk_t w = make_walk($sformatf("concurrent %0d", n), v, ACC_LOAD, PRIV_S, 0, c);
    w.exp_fault = FAULT_NONE;
    w.nofill = 1;
    mshrs[n] = take_mshr();
    start_walk(mshrs[n], w);
  end
  #1 check(!s_start_ready, "start ready low with four walks in flight");
  begin
    longint unsigned v = sext48(64'h0000_0500_0000_4000);
    walk_t w = make_walk("fifth walk", v, ACC_LOAD, PRIV_S, 0, c);
    w.exp_fault = FAULT_NONE;
    mshrs[4] = take_mshr();
    start_walk(mshrs[4], w);
  end
  check(completions > done_before, "fifth walk started only after a completion");
  wait_all();
  latency_min = 4;
  latency_max = 4;
endtask

// Reset in mid-walk, then a walk in the first cycle after reset
task automatic test_reset();
  longint unsigned root = pt_new_root(PT_SV39);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, 81), 0, 0);
  longint unsigned v = 64'h0000_0000_5000_0000;
  done_t d;
  walk_t first;
  $display("tb_walker: reset in mid-walk");
  void'(pt_map(PT_SV39, root, v, 64'h0000_000a_0000_0000, 0, PTE_V | PTE_R | PTE_W, cycle));
  latency_min = 10;
  latency_max = 10;
  for (int n = 0; n < 4; n++) begin
    walk_t w = make_walk("walk cut by reset", v + 64'h1000 * n, ACC_STORE, PRIV_S, 0, c);
    start_walk(take_mshr(), w);
  end
  repeat (27) @(negedge clk);
  rst = 1'b1;
  for (int m = 0; m < WALKS; m++) walks[m].active = 0;
  race_armed = 0;
  @(negedge clk);
  marks_sent = 0;
  settles_seen = 0;
  latency_min = 4;
  latency_max = 4;

  // Present a walk in the first cycle out of reset
  rst = 1'b0;
  first = make_walk("first walk after reset", v, ACC_LOAD, PRIV_S, 0, c);
  first.exp_fault = (SVADU_EN != 0) ? FAULT_NONE : FAULT_PAGE;
  first.exp_fill = (SVADU_EN != 0);
  #1 check(s_start_ready, "start ready in the first cycle after reset");
  present_walk(take_mshr(), first);
  wait_all();
  run(make_walk("second walk after reset", v + 64'h3000, ACC_STORE, PRIV_S, 0, c), take_mshr(), d);
endtask

// Virtual walk in a build without the G stage
task automatic test_no_hyp();
  ref_ctx_t c = make_ctx(0, pt_atp(PT_SV39, 64'h8000_0000, 1), 0);
  $display("tb_walker: V=1 without the G stage");
  run_expect(make_walk("V=1 without HYP", 64'h1000, ACC_LOAD, PRIV_S, 1, c), FAULT_ACCESS, 0);
endtask

task automatic run_tests(string test);
  bit all = (test == "all");
  if (all || test == "single") begin
    test_single(PT_SV39);
    test_single(PT_SV48);
  end
  if (all || test == "malformed") begin
    test_malformed(PT_SV39);
    test_malformed(PT_SV48);
  end
  if (all || test == "permissions") test_permissions();
  if (all || test == "napot") test_napot();
  if (all || test == "updates") test_updates();
  if (HYP_EN != 0 && (all || test == "nested")) begin
    test_nested(PT_SV39, PT_SV39X4);
    test_nested(PT_SV48, PT_SV48X4);
    test_nested(PT_SV39, PT_SV48X4);
    test_nested(PT_SV48, PT_SV39X4);
    test_one_stage_virtual();
  end
  if (HYP_EN != 0 && (all || test == "guest")) test_guest_faults();
  if (HYP_EN == 0 && (all || test == "nested")) test_no_hyp();
  if (all || test == "caches") test_walk_caches();
  if (all || test == "marks") test_marks();
  if (all || test == "fence_marks") begin
    test_fence_marks();
    test_fence_marks_random(400);
  end
  if (all || test == "concurrent") test_concurrent();
  if (all || test == "random") test_random(600);
  if (all || test == "reset") test_reset();
  if (all || test == "cache_roots") test_cache_roots();
  if (all || test == "cache_fences") test_cache_fences();
endtask

// Fence with an address range, given as the slice gives it: the two aligned 16-page blocks
task automatic fence_range(int ftype, int asid, int vmid, longint unsigned addr, int pages);
  longint unsigned first_page = (addr >> 12) & 64'h3f_ffff_ffff;
  longint unsigned last_page = first_page + longint'((pages > 1) ? pages - 1 : 0);
  @(negedge clk);
  s_mark_valid = 1'b1;
  s_mark_type = 2'(ftype);
  s_mark_asid = 16'(asid);
  s_mark_asid_all = (ftype == FENCE_HGVMA);
  s_mark_vmid = 14'(vmid);
  s_mark_vmid_all = 1'b0;
  s_mark_address = 1'b1;
  s_mark_first = 34'(first_page >> 4);
  s_mark_last = 34'(last_page >> 4);
  range_pages(first_page, last_page);
  marks_sent++;
  @(negedge clk);
  s_mark_valid   = 1'b0;
  s_mark_address = 1'b0;
endtask

// Walk cache keys: nofill walks hit entries of their own roots and never another root's
task automatic test_cache_roots();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned other_root = pt_new_root(PT_SV48);
  int asid = 83;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, asid), 0, 0);
  ref_ctx_t recycled = make_ctx(pt_atp(PT_SV48, other_root, asid), 0, 0);
  longint unsigned v = sext48(64'h0000_6666_1234_5000);
  walk_t w;
  done_t d;
  int reads;
  $display("tb_walker: walk cache keys hold the roots");
  fence_all();
  void'(pt_map(PT_SV48, root, v, 64'h0000_0007_1110_0000, 0, LEAF_RW, cycle));
  void'(pt_map(PT_SV48, root, v + 64'h1000, 64'h0000_0007_1111_0000, 0, LEAF_RW, cycle));
  void'(pt_map(PT_SV48, other_root, v + 64'h1000, 64'h0000_0007_2222_0000, 0, LEAF_RW, cycle));

  // Fill from one root, then walk nofill under the same root and under another
  run_counted(make_walk("fill from the first root", v, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 4, $sformatf("cold Sv48 walk read %0d PTEs, expected 4", reads));
  w = make_walk("nofill under the same root", v + 64'h1000, ACC_LOAD, PRIV_S, 0, c);
  w.nofill = 1;
  run_counted(w, d, reads);
  check(reads == 1, $sformatf("nofill walk of a cached root read %0d PTEs, expected 1", reads));
  w = make_walk("nofill under another root", v + 64'h1000, ACC_LOAD, PRIV_S, 0, recycled);
  w.nofill = 1;
  run_counted(w, d, reads);
  check(reads == 4, $sformatf("walk under another root read %0d PTEs, expected 4", reads));
  check(d.ppn == (64'h0000_0007_2222_0000 >> 12), "walk under another root uses its own tables");

  // Fill from the other root, and the first root still hits only its own entries
  run_counted(make_walk("fill from the other root", v + 64'h1000, ACC_LOAD, PRIV_S, 0, recycled), d,
              reads);
  check(reads == 4, $sformatf("first walk of the other root read %0d PTEs, expected 4", reads));
  w = make_walk("nofill under the first root again", v + 64'h1000, ACC_LOAD, PRIV_S, 0, c);
  w.nofill = 1;
  run_counted(w, d, reads);
  check(reads == 1, $sformatf("nofill walk of the first root read %0d PTEs, expected 1", reads));
  check(d.ppn == (64'h0000_0007_1111_0000 >> 12), "first root's walk uses its own tables");

  if (HYP_EN != 0) begin
    longint unsigned groot = pt_new_root(PT_SV48X4);
    longint unsigned other_groot = pt_new_root(PT_SV48X4);
    longint unsigned vsroot = pt_new_guest_root(PT_SV48X4, groot, cycle);
    int vmid = 410;
    ref_ctx_t n = make_ctx(0, pt_atp(PT_SV48, vsroot, 9), pt_atp(PT_SV48X4, groot, vmid));
    ref_ctx_t moved = make_ctx(0, pt_atp(PT_SV48, vsroot, 9), pt_atp(PT_SV48X4, other_groot, vmid));
    longint unsigned gv = sext48(64'h0000_2222_3333_4000);
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, gv, 64'h0000_0000_5555_0000, 0, LEAF_URWX, cycle
    ));
    void'(pt_map(
        PT_SV48X4, groot, 64'h0000_0000_5555_0000, 64'h0000_0008_1111_0000, 0, PTE_GSTAGE, cycle
    ));

    // Back the same guest-physical root with other host pages under the other G-stage root
    pt_back_guest_page(PT_SV48X4, other_groot, vsroot, cycle);
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, other_groot, gv, 64'h0000_0000_5556_0000, 0, LEAF_URWX, cycle
    ));
    void'(pt_map(
        PT_SV48X4,
        other_groot,
        64'h0000_0000_5556_0000,
        64'h0000_0008_2222_0000,
        0,
        PTE_GSTAGE,
        cycle
    ));

    run_counted(make_walk("nested fill", gv, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads <= 24, $sformatf("nested cold walk read %0d PTEs, at most 24", reads));
    w = make_walk("nested nofill under the same roots", gv, ACC_LOAD, PRIV_U, 1, n);
    w.nofill = 1;
    run_counted(w, d, reads);
    check(reads == 1, $sformatf(
          "nested nofill walk of cached roots read %0d PTEs, expected 1", reads));
    w = make_walk("nested nofill under another G-stage root", gv, ACC_LOAD, PRIV_U, 1, moved);
    w.nofill = 1;
    run_counted(w, d, reads);
    check(reads == 24, $sformatf(
          "Sv48 over Sv48x4 under another G-stage root read %0d PTEs, expected 24", reads));
    check(d.ppn == (64'h0000_0008_2222_0000 >> 12),
          "walk under another G-stage root uses its own G-stage tables");
  end
endtask

// Address fences keep the non-leaf entries, wide fences clear them, and an address
// HFENCE.GVMA clears nested TLB entries by their G-stage leaf size
task automatic test_cache_fences();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 91;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, asid), 0, 0);
  longint unsigned v = sext48(64'h0000_4444_5555_6000);
  done_t d;
  int reads;
  $display("tb_walker: walk caches under address and wide fences");
  fence_all();
  void'(pt_map(PT_SV48, root, v, 64'h0000_0007_3330_0000, 0, LEAF_RW, cycle));
  void'(pt_map(PT_SV48, root, v + 64'h1000, 64'h0000_0007_3331_0000, 0, LEAF_RW, cycle));
  run_counted(make_walk("fill before address SFENCE.VMA", v, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 4, $sformatf("cold Sv48 walk read %0d PTEs, expected 4", reads));
  fence_range(FENCE_SFENCE, asid, 0, v, 1);
  run_counted(make_walk("after address SFENCE.VMA", v + 64'h1000, ACC_LOAD, PRIV_S, 0, c), d,
              reads);
  check(reads == 1, $sformatf("walk after an address SFENCE.VMA read %0d PTEs, expected 1", reads));
  fence_range(FENCE_SFENCE, asid, 0, v, 16);
  run_counted(make_walk("after range SFENCE.VMA", v, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 1, $sformatf("walk after a 16-page SFENCE.VMA read %0d PTEs, expected 1", reads));
  fence(FENCE_SFENCE, asid, 0, 0, 0);
  run_counted(make_walk("after ASID-wide SFENCE.VMA", v, ACC_LOAD, PRIV_S, 0, c), d, reads);
  check(reads == 4, $sformatf("walk after an ASID-wide SFENCE.VMA read %0d PTEs, expected 4", reads
        ));

  if (HYP_EN != 0) begin
    longint unsigned groot = pt_new_root(PT_SV48X4);
    longint unsigned vsroot = pt_new_guest_root(PT_SV48X4, groot, cycle);
    int vmid = 420;
    int vs_asid = 11;
    ref_ctx_t n = make_ctx(0, pt_atp(PT_SV48, vsroot, vs_asid), pt_atp(PT_SV48X4, groot, vmid));
    longint unsigned gpa_2m = 64'h0000_0000_6640_0000;
    longint unsigned gpa_out = 64'h0000_0000_7770_0000;
    longint unsigned old_pa = 64'h0000_000a_0000_0000;
    longint unsigned new_pa = 64'h0000_000a_0020_0000;
    longint unsigned gv_in = sext48(64'h0000_1111_2222_3000);
    longint unsigned gv_out = gv_in + 64'h1000;

    // Map one data page inside a 2 MiB G-stage leaf and one outside it
    void'(pt_map_guest(
        PT_SV48, vsroot, PT_SV48X4, groot, gv_in, gpa_2m + 64'h5000, 0, LEAF_URWX, cycle
    ));
    void'(pt_map_guest(PT_SV48, vsroot, PT_SV48X4, groot, gv_out, gpa_out, 0, LEAF_URWX, cycle));
    void'(pt_map(PT_SV48X4, groot, gpa_2m, old_pa, 1, PTE_GSTAGE, cycle));
    void'(pt_map(PT_SV48X4, groot, gpa_out, 64'h0000_0008_3333_0000, 0, PTE_GSTAGE, cycle));
    run_counted(make_walk("fill inside the G-stage superpage", gv_in, ACC_LOAD, PRIV_U, 1, n), d,
                reads);
    run_counted(make_walk("fill outside the G-stage superpage", gv_out, ACC_LOAD, PRIV_U, 1, n), d,
                reads);
    run_counted(make_walk("warm inside", gv_in, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads == 1, $sformatf("warm nested walk read %0d PTEs, expected 1", reads));

    // Address HFENCE.VVMA keeps the stage-1 entries and the nested TLB
    fence_range(FENCE_HVVMA, vs_asid, vmid, gv_in, 1);
    run_counted(make_walk("after address HFENCE.VVMA", gv_in, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads == 1, $sformatf("walk after an address HFENCE.VVMA read %0d PTEs, expected 1", reads
          ));

    // Remap the 2 MiB G-stage leaf and fence another 4 KiB page inside it
    void'(pt_map(PT_SV48X4, groot, gpa_2m, new_pa, 1, PTE_GSTAGE, cycle));
    fence_range(FENCE_HGVMA, 0, vmid, gpa_2m + 64'h1f_0000, 1);

    // Read the VS leaf, then the G-stage leaf below the kept G-stage non-leaf entry
    run_counted(make_walk("inside after address HFENCE.GVMA", gv_in, ACC_LOAD, PRIV_U, 1, n), d,
                reads);
    check(reads == 2, $sformatf(
          "walk inside the fenced G-stage superpage read %0d PTEs, expected 2", reads));
    check(d.ppn == ((new_pa + 64'h5000) >> 12),
          "walk inside the fenced superpage uses the new page");
    run_counted(make_walk("outside after address HFENCE.GVMA", gv_out, ACC_LOAD, PRIV_U, 1, n), d,
                reads);
    check(reads == 1, $sformatf(
          "walk outside the fenced G-stage superpage read %0d PTEs, expected 1", reads));

    // Wide fences clear what they cover
    fence(FENCE_HVVMA, vs_asid, 0, vmid, 0);
    run_counted(make_walk("after wide HFENCE.VVMA", gv_out, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads == 4, $sformatf(
          "nested walk after a wide HFENCE.VVMA read %0d PTEs, expected 4", reads));
    fence(FENCE_HGVMA, 0, 1, vmid, 0);
    run_counted(make_walk("after wide HFENCE.GVMA", gv_out, ACC_LOAD, PRIV_U, 1, n), d, reads);
    check(reads > 4, $sformatf(
          "nested walk after a wide HFENCE.GVMA read %0d PTEs, more than 4", reads));
  end
endtask

// Fence marks by stage-1 leaf and by guest-physical page

// Watch one PTE word: the cycle its read is accepted and the cycle its data reaches the walker
longint unsigned watch_addr = ~64'h0;
longint unsigned watch_issue = 0;
longint unsigned watch_return = 0;
bit watch_seen = 0;
bit watch_busy = 0;
logic [`DZ_AXI_ID_W-1:0] watch_id = '0;

always @(posedge clk) begin
  if (!rst && watch_busy && s_rdrsp_valid && (s_rdrsp_id == watch_id)) begin
    watch_busy   <= 1'b0;
    watch_return <= cycle;
  end
  if (!rst && m_rd_valid && m_rd_ready && (64'(m_rd_addr) == watch_addr) && !watch_seen) begin
    watch_seen  <= 1'b1;
    watch_busy  <= 1'b1;
    watch_issue <= cycle;
    watch_id    <= m_rd_id;
  end
end

// Present an address fence of a range for one cycle and return the cycle it entered
task automatic fence_range_at(int ftype, int asid, int vmid, longint unsigned addr, int pages,
                              output longint unsigned entered);
  longint unsigned first_page = (addr >> 12) & 64'h3f_ffff_ffff;
  longint unsigned last_page = first_page + longint'((pages > 1) ? pages - 1 : 0);
  @(negedge clk);
  entered = cycle;
  s_mark_valid = 1'b1;
  s_mark_type = 2'(ftype);
  s_mark_asid = 16'(asid);
  s_mark_asid_all = 1'b0;
  s_mark_vmid = 14'(vmid);
  s_mark_vmid_all = 1'b0;
  s_mark_address = 1'b1;
  s_mark_first = first_page[37:4];
  s_mark_last = last_page[37:4];
  range_pages(first_page, last_page);
  marks_sent++;
  @(negedge clk);
  s_mark_valid   = 1'b0;
  s_mark_address = 1'b0;
endtask

// Return 1 when a fence's two aligned 16-page blocks meet the page [base, base + span)
function automatic bit fence_meets(longint unsigned base, longint unsigned span,
                                   longint unsigned addr, int pages);
  longint unsigned page_first = (base & 64'h3_ffff_ffff_ffff) >> 16;
  longint unsigned page_last = ((base & 64'h3_ffff_ffff_ffff) + span - 1) >> 16;
  longint unsigned fence_first = (addr & 64'h3_ffff_ffff_ffff) >> 16;
  longint unsigned fence_last = (((addr & 64'h3_ffff_ffff_ffff) >> 12) +
                                 longint'((pages > 1) ? pages - 1 : 0)) >> 4;
  return (fence_first >= page_first && fence_first <= page_last) ||
      (fence_last >= page_first && fence_last <= page_last);
endfunction

// G-stage leaf page that maps a guest-physical address, and the address of its PTE
function automatic void g_leaf_page(pt_mode_e gmode, longint unsigned groot, longint unsigned gpa,
                                    output longint unsigned base, output longint unsigned span,
                                    output longint unsigned pte_addr);
  longint unsigned table_base = groot;
  base = 0;
  span = 0;
  pte_addr = ~64'h0;
  for (int level = pt_levels(gmode) - 1; level >= 0; level--) begin
    longint unsigned pte;
    pte_addr = table_base + 8 * pt_index(gmode, gpa, level);
    pte = mem_read(pte_addr);
    if ((pte & PTE_V) == 0) return;
    if ((pte & PTE_RWX) != 0) begin
      span = 64'h1 << (12 + 9 * level);
      if ((pte & PTE_N) != 0 && level == 0) span = 64'h10000;
      base = gpa & ~(span - 1);
      return;
    end
    table_base = pt_pte_pa(pte);
  end
endfunction

// Guest-physical addresses of the VS-stage PTEs a walk reads
function automatic void vs_pte_gpas(pt_mode_e vsmode, longint unsigned vsroot, pt_mode_e gmode,
                                    longint unsigned groot, longint unsigned va,
                                    ref longint unsigned gpas[$]);
  longint unsigned table_base = vsroot;
  gpas.delete();
  for (int level = pt_levels(vsmode) - 1; level >= 0; level--) begin
    longint unsigned entry = table_base + 8 * pt_index(vsmode, va, level);
    longint unsigned pte = pt_guest_read(gmode, groot, entry);
    gpas.push_back(entry);
    if ((pte & PTE_V) == 0 || (pte & PTE_RWX) != 0) return;
    table_base = pt_pte_pa(pte);
  end
endfunction

// Run a walk from cold walk caches with an address fence in the read of one PTE word
task automatic fenced_walk(string name, walk_t w, longint unsigned watch, int ftype, int asid,
                           int vmid, longint unsigned fence_addrs[$], int expect_marked);
  int m = take_mshr();
  longint unsigned entered = 0;
  fence_all();
  w.name = name;
  w.exp_marked = expect_marked;
  w.exp_fill = expect_marked ? -1 : 1;
  watch_addr = watch;
  watch_seen = 0;
  start_walk(m, w);
  while (!watch_seen) @(negedge clk);
  foreach (fence_addrs[index]) begin
    fence_range_at(ftype, asid, vmid, fence_addrs[index], 1, entered);
    check(watch_busy, $sformatf("%s: fence %0d entered during the watched read", name, index));
  end
  wait_walk(m);
  watch_addr = ~64'h0;
endtask

task automatic test_fence_marks();
  longint unsigned root = pt_new_root(PT_SV39);
  int asid = 93;
  ref_ctx_t c = make_ctx(pt_atp(PT_SV39, root, asid), 0, 0);
  longint unsigned v = 64'h0000_0000_3a40_5000;
  longint unsigned leaf_pte;
  longint unsigned root_pte;
  longint unsigned fences[$];
  ref_trace trace = new();
  ref_rsp_t rsp;
  walk_t w;
  $display("tb_walker: fence marks by stage-1 leaf and by guest-physical page");
  latency_min = 40;
  latency_max = 40;

  // Address SFENCE.VMA against a V=0 walk: marked only through the leaf read
  leaf_pte = pt_map(PT_SV39, root, v, 64'h0000_000d_0000_0000, 0, LEAF_RW, cycle);
  root_pte = root + 8 * pt_index(PT_SV39, v, 2);
  w = make_walk("", v + 64'h10, ACC_LOAD, PRIV_S, 0, c);
  rsp = ref_translate(w.req, w.ctx, build, REF_NOW, trace);
  check(trace.s1_known && trace.s1_span == 64'h1000, "model gives a 4 KiB leaf for the V=0 page");
  fences = '{v};
  fenced_walk("SFENCE.VMA of the page during a non-leaf read", w, root_pte, FENCE_SFENCE, asid, 0,
              fences, 0);
  fenced_walk("SFENCE.VMA of the page during the leaf read", w, leaf_pte, FENCE_SFENCE, asid, 0,
              fences, fence_meets(trace.s1_base, trace.s1_span, v, 1));
  fences = '{v + 64'h2_0000};
  fenced_walk("SFENCE.VMA of another page during the leaf read", w, leaf_pte, FENCE_SFENCE, asid,
              0, fences, fence_meets(trace.s1_base, trace.s1_span, fences[0], 1));
  fences = '{v + 64'h2_0000, v + 64'h3000};
  fenced_walk("two SFENCE.VMA during the leaf read, the second on the page", w, leaf_pte,
              FENCE_SFENCE, asid, 0, fences,
              fence_meets(trace.s1_base, trace.s1_span, fences[0], 1) ||
                  fence_meets(trace.s1_base, trace.s1_span, fences[1], 1));

  if (HYP_EN != 0) begin
    // HFENCE.VVMA against the VS leaf read of a 2 MiB VS page
    longint unsigned groot = pt_new_root(PT_SV39X4);
    longint unsigned vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
    int vmid = 333;
    ref_ctx_t g = make_ctx(0, pt_atp(PT_SV39, vsroot, asid), pt_atp(PT_SV39X4, groot, vmid));
    longint unsigned gv = 64'h0000_0000_5260_0000;
    longint unsigned ggpa = 64'h0000_0000_6a20_0000;
    longint unsigned vs_leaf_gpa;
    longint unsigned gpas[$];
    longint unsigned base;
    longint unsigned span;
    longint unsigned g_pte;
    bit final_meets;
    vs_leaf_gpa = pt_map_guest(PT_SV39, vsroot, PT_SV39X4, groot, gv, ggpa, 1, LEAF_URWX, cycle);
    void'(pt_map(PT_SV39X4, groot, ggpa, 64'h0000_0003_0420_0000, 0, PTE_GSTAGE, cycle));
    w = make_walk("", gv + 64'h468, ACC_LOAD, PRIV_U, 1, g);
    rsp = ref_translate(w.req, w.ctx, build, REF_NOW, trace);
    check(trace.s1_known && trace.s1_span == 64'h20_0000, "model gives a 2 MiB VS leaf");
    fences = '{gv + 64'h12_3000};
    fenced_walk("HFENCE.VVMA of another 4 KiB page of the 2 MiB VS leaf, during its read", w,
                pt_gpa_to_pa(PT_SV39X4, groot, vs_leaf_gpa), FENCE_HVVMA, asid, vmid, fences,
                fence_meets(trace.s1_base, trace.s1_span, fences[0], 1));
    fences = '{gv + 64'h20_0000};
    fenced_walk("HFENCE.VVMA of the next 2 MiB page, during the VS leaf read", w, pt_gpa_to_pa(
                PT_SV39X4, groot, vs_leaf_gpa), FENCE_HVVMA, asid, vmid, fences,
                fence_meets(trace.s1_base, trace.s1_span, fences[0], 1));

    // HFENCE.GVMA while the G-stage leaf read of the final page is in flight
    vs_pte_gpas(PT_SV39, vsroot, PT_SV39X4, groot, w.req.va, gpas);
    g_leaf_page(PT_SV39X4, groot, ggpa, base, span, g_pte);
    check(trace.gpa_known && trace.gpa_base == base && trace.gpa_span == span,
          "bench and model agree on the final G-stage leaf");
    fences = '{ggpa + 64'h468};
    final_meets = fence_meets(trace.gpa_base, trace.gpa_span, fences[0], 1);
    fenced_walk("HFENCE.GVMA of the final page during its G-stage leaf read", w, g_pte,
                FENCE_HGVMA, 0, vmid, fences, final_meets);

    // A 2 MiB G-stage leaf that holds every VS-stage table of a walk
    begin
      longint unsigned groot2 = pt_new_root(PT_SV39X4);
      longint unsigned table_region = pt_alloc_guest(0, 64'h20_0000);
      longint unsigned vsroot2;
      longint unsigned data_gpa = 64'h0000_0000_7c00_3000;
      ref_ctx_t g2;
      longint unsigned final_pte;
      bit meets;
      void'(pt_map(PT_SV39X4, groot2, table_region, pt_alloc(64'h20_0000, 64'h20_0000), 1,
                   PTE_GSTAGE, cycle));
      vsroot2 = pt_new_guest_root(PT_SV39X4, groot2, cycle);
      g2 = make_ctx(0, pt_atp(PT_SV39, vsroot2, asid), pt_atp(PT_SV39X4, groot2, vmid + 1));
      void'(pt_map_guest(PT_SV39, vsroot2, PT_SV39X4, groot2, gv, data_gpa, 0, LEAF_URWX, cycle));
      void'(pt_map(PT_SV39X4, groot2, data_gpa, 64'h0000_0003_0800_0000, 0, PTE_GSTAGE, cycle));
      w = make_walk("", gv + 64'h468, ACC_LOAD, PRIV_U, 1, g2);
      rsp = ref_translate(w.req, w.ctx, build, REF_NOW, trace);
      vs_pte_gpas(PT_SV39, vsroot2, PT_SV39X4, groot2, w.req.va, gpas);
      g_leaf_page(PT_SV39X4, groot2, data_gpa, base, span, final_pte);
      foreach (gpas[index]) begin
        longint unsigned table_base;
        longint unsigned table_span;
        longint unsigned table_pte;
        g_leaf_page(PT_SV39X4, groot2, gpas[index], table_base, table_span, table_pte);
        check(table_span == 64'h20_0000, $sformatf("VS table %0d lies in the 2 MiB G leaf", index));
      end

      // Expect a mark when a fence meets the G-stage leaf of any page the walk has translated
      for (int variant = 0; variant < 2; variant++) begin
        longint unsigned target = (variant == 0) ? table_region + 64'h15_5000 :
            table_region + 64'h60_0000;
        meets = fence_meets(trace.gpa_base, trace.gpa_span, target, 1);
        foreach (gpas[index]) begin
          longint unsigned table_base;
          longint unsigned table_span;
          longint unsigned table_pte;
          g_leaf_page(PT_SV39X4, groot2, gpas[index], table_base, table_span, table_pte);
          meets |= fence_meets(table_base, table_span, target, 1);
        end
        check(meets == (variant == 0), $sformatf("bench rule for variant %0d", variant));
        fences = '{target};
        fenced_walk((variant == 0) ?
                        "HFENCE.GVMA of another address in the 2 MiB G leaf of the VS tables" :
                        "HFENCE.GVMA of an unrelated guest page", w, final_pte, FENCE_HGVMA, 0,
                    vmid + 1, fences, meets);
      end
    end

    // Nested walk in its upper levels under HFENCE.VVMA of other pages every 150 cycles
    begin
      longint unsigned groot3 = pt_new_root(PT_SV48X4);
      longint unsigned vsroot3 = pt_new_guest_root(PT_SV48X4, groot3, cycle);
      longint unsigned nv = sext48(64'h0000_4321_0abc_d000);
      longint unsigned ngpa = 64'h0000_0000_4d00_1000;
      ref_ctx_t g3 = make_ctx(0, pt_atp(PT_SV48, vsroot3, asid), pt_atp(PT_SV48X4, groot3, vmid + 2));
      int m = take_mshr();
      int sent = 0;
      bit any_meets = 0;
      longint unsigned start_cycle;
      void'(pt_map_guest(PT_SV48, vsroot3, PT_SV48X4, groot3, nv, ngpa, 0, LEAF_URWX, cycle));
      void'(pt_map(PT_SV48X4, groot3, ngpa, 64'h0000_0003_0c00_1000, 0, PTE_GSTAGE, cycle));
      w = make_walk("nested walk under HFENCE.VVMA of other pages every 150 cycles", nv + 64'h468,
                    ACC_LOAD, PRIV_U, 1, g3);
      rsp = ref_translate(w.req, w.ctx, build, REF_NOW, trace);
      fence_all();
      w.exp_fill = 1;
      w.exp_fault = FAULT_NONE;
      latency_min = 70;
      latency_max = 70;
      start_cycle = cycle;
      start_walk(m, w);
      fork
        wait_walk(m);
        while (walks[m].active) begin
          longint unsigned entered;
          longint unsigned target = nv + 64'h100_0000 * (sent + 1);
          repeat (150) @(negedge clk);
          if (walks[m].active) begin
            any_meets |= fence_meets(trace.s1_base, trace.s1_span, target, 1);
            fence_range_at(FENCE_HVVMA, asid, vmid + 2, target, 1, entered);
            sent++;
          end
        end
      join
      check(!any_meets, "no fence of the stream meets the walk's leaf page");
      check(sent >= 5, $sformatf("%0d fences during the nested walk of %0d cycles", sent,
                                 cycle - start_cycle));
      check(!results[m].marked, "nested walk completes unmarked under fences of other pages");
      $display("tb_walker: nested walk of %0d cycles under %0d HFENCE.VVMA, marked %0d",
               cycle - start_cycle, sent, results[m].marked);
    end
  end
  latency_min = 4;
  latency_max = 4;
endtask

// Concurrent walks with random address fences of every kind; unmarked walks are checked by the model
task automatic test_fence_marks_random(int walks_total);
  longint unsigned root = pt_new_root(PT_SV39);
  ref_ctx_t contexts[3];
  bit virt[3];
  longint unsigned vas[3][$];
  longint unsigned gpas[$];
  int spaces = (HYP_EN != 0) ? 3 : 1;
  int fences = 0;
  $display("tb_walker: random address fences, %0d walks", walks_total);
  latency_min = 1;
  latency_max = 40;
  read_ready_pct = 80;
  done_ready_pct = 80;
  fence_all();
  contexts[0] = make_ctx(pt_atp(PT_SV39, root, 41), 0, 0);
  virt[0] = 0;
  if (HYP_EN != 0) begin
    longint unsigned groot = pt_new_root(PT_SV39X4);
    longint unsigned vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
    contexts[1] = make_ctx(0, pt_atp(PT_SV39, vsroot, 42), pt_atp(PT_SV39X4, groot, 43));
    contexts[2] = make_ctx(0, 0, pt_atp(PT_SV39X4, groot, 43));
    virt[1] = 1;
    virt[2] = 1;
    for (int m = 0; m < 16; m++) begin
      longint unsigned va = 64'h0000_0000_4000_0000 + (longint'($urandom_range(255)) << 21);
      longint unsigned gpa = 64'h0000_0000_6000_0000 + (longint'($urandom_range(255)) << 21);
      int level = $urandom_range(1);
      void'(pt_map_guest(PT_SV39, vsroot, PT_SV39X4, groot, va, gpa, level, LEAF_URWX, cycle));
      void'(pt_map(PT_SV39X4, groot, gpa, 64'h0000_0004_0000_0000 + (longint'(m) << 21),
                   $urandom_range(1), PTE_GSTAGE, cycle));
      vas[1].push_back(va);
      vas[2].push_back(gpa);
      gpas.push_back(gpa);
    end
  end
  for (int m = 0; m < 16; m++) begin
    longint unsigned va = 64'h0000_0000_2000_0000 + (longint'($urandom_range(1023)) << 16);
    void'(pt_map(PT_SV39, root, va, 64'h0000_0005_0000_0000 + (longint'(m) << 16),
                 $urandom_range(3) == 0 ? 1 : 0, LEAF_RW, cycle));
    vas[0].push_back(va & ~64'h1f_ffff);
    vas[0].push_back(va);
  end
  for (int n = 0; n < walks_total; n++) begin
    int s = $urandom_range(spaces - 1);
    longint unsigned va = vas[s][$urandom_range(vas[s].size() - 1)] + (longint'($urandom_range(
        15)) << 12) + 64'h18;
    walk_t w = make_walk($sformatf("random fenced %0d space %0d", n, s), va, ACC_LOAD,
                         virt[s] ? PRIV_U : PRIV_S, virt[s], contexts[s]);
    w.exp_marked = -1;
    start_walk(take_mshr(), w);

    // Fence a page near a live one by address, at a random point in the walks
    if ($urandom_range(2) == 0) begin
      longint unsigned entered;
      int kind = (HYP_EN != 0) ? $urandom_range(2) : 0;
      int t = (kind == 0) ? 0 : (kind == 1) ? 1 : 2;
      longint unsigned target = vas[t][$urandom_range(vas[t].size() - 1)] +
          (longint'($urandom_range(600)) << 12);
      repeat ($urandom_range(30)) @(negedge clk);
      case (kind)
        0: fence_range_at(FENCE_SFENCE, 41, 0, target, 1 + $urandom_range(15), entered);
        1: fence_range_at(FENCE_HVVMA, 42, 43, target, 1 + $urandom_range(15), entered);
        default: fence_range_at(FENCE_HGVMA, 0, 43, target, 1 + $urandom_range(3), entered);
      endcase
      fences++;
    end
  end
  wait_all();
  $display("tb_walker: %0d address fences among %0d walks", fences, walks_total);
  latency_min = 4;
  latency_max = 4;
  read_ready_pct = 100;
  done_ready_pct = 100;
endtask
