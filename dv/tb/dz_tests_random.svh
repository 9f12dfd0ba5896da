// Random traffic, included in tb_top

// Request pools of a space
localparam int POOL_WIDE = 0;
localparam int POOL_HOT = 1;
localparam int POOL_SUPER = 2;
localparam int POOL_MISC = 3;
localparam int POOL_COUNT = 4;

// One page of a space: where requests land and what fences name
typedef struct {
  longint unsigned va;
  longint unsigned span;
  longint unsigned reach;
  longint unsigned gpa;
  bit user;
} region_t;

// One address space and its pages
typedef struct {
  string name;
  bit virt;
  bit s1bare;
  pt_mode_e mode;
  pt_mode_e gmode;
  ctx_t ctx;
  region_t pool[POOL_COUNT][$];
} space_t;

// Knobs, set from plusargs in test_random
int fence_pct = 2;
int wide_pages = 2048;
int hot_sets = 2;
int hot_ways = 10;
int error_pages = 2;
int race_pct = 50;
int apb_period = 150;
int reset_count = 0;
int resets_done = 0;
int cores_running = 0;
bit traffic_done = 1'b0;
bit apb_hold = 1'b0;
bit apb_busy = 1'b0;
int core_space[MAX_CORES];
int domain_shadow[MAX_CORES];

// Random 64-bit value
function automatic longint unsigned random_long();
  return {$urandom(), $urandom()};
endfunction

// VPN of the k-th page that falls in one slice and one set of the L2
function automatic longint unsigned conflict_vpn(int slice, int set, int k);
  longint unsigned high = longint'(k) << 10;
  longint unsigned vpn;
  if (NUM_SLICES == 4) begin
    vpn = high | (longint'(set) << 2);
    vpn |= (longint'(slice) ^ (vpn >> 10) ^ (vpn >> 12)) & 64'h3;
  end else if (NUM_SLICES == 2) begin
    vpn = high | (longint'(set) << 1);
    vpn |= (longint'(slice) ^ (vpn >> 10) ^ (vpn >> 12)) & 64'h1;
  end else begin
    vpn = high | longint'(set);
  end
  return vpn;
endfunction

// Random leaf bits of a single or VS stage
function automatic longint unsigned random_s1_bits(bit user, bit global_page);
  longint unsigned bits = PTE_V | PTE_R;
  if ($urandom_range(3) != 0) bits |= PTE_X;
  if ($urandom_range(3) != 0) bits |= PTE_W;
  if ($urandom_range(3) != 0) bits |= PTE_A;
  if ($urandom_range(1) != 0) bits |= PTE_D;
  if (user) bits |= PTE_U;
  if (global_page) bits |= PTE_G;
  case ($urandom_range(15))
    0: bits |= PTE_PBMT_NC;
    1: bits |= PTE_PBMT_IO;
    default: ;
  endcase
  return bits;
endfunction

// Random G-stage leaf bits, mostly full access
function automatic longint unsigned random_g_bits();
  longint unsigned bits = PTE_GSTAGE;
  case ($urandom_range(31))
    0: bits &= ~PTE_A;
    1: bits &= ~PTE_D;
    2: bits &= ~PTE_W;
    3: bits &= ~PTE_X;
    4: bits &= ~PTE_U;
    5: bits |= PTE_PBMT_NC;
    default: ;
  endcase
  return bits;
endfunction

// Let the agent edit a leaf: A or D cleared, W cleared, remapped, invalid, restored
function automatic void agent_leaf(longint unsigned pte_addr, longint unsigned span);
  longint unsigned pte = mem_read(pte_addr);
  longint unsigned pa = pt_pte_pa(pte);
  longint unsigned bits = pte & ~PTE_PPN_MASK;
  longint unsigned values[$];
  values = '{
      pte,
      pt_make_pte(pa, bits & ~PTE_A),
      pt_make_pte(pa, bits & ~PTE_D),
      pt_make_pte(pa, bits & ~PTE_W),
      pt_make_pte(pa + span * 64, bits),
      pt_make_pte(pa, bits & ~PTE_V)
  };
  u_agent.add_candidate(pte_addr, values);
endfunction

function automatic region_t region_make(longint unsigned va, longint unsigned span,
                                        longint unsigned reach, longint unsigned gpa, bit user);
  region_t region;
  region.va = va;
  region.span = span;
  region.reach = reach;
  region.gpa = gpa;
  region.user = user;
  return region;
endfunction

// Host spaces

// Map one host leaf, register it with the agent and add it to a pool
function automatic void host_page(ref space_t sp, input longint unsigned root,
                                  input longint unsigned va, input longint unsigned pa,
                                  input int level, input bit global_page, input int pool);
  bit user = $urandom_range(1);
  longint unsigned span = level_span(level);
  longint unsigned pte_addr = pt_map(
      sp.mode, root, va, pa, level, random_s1_bits(user, global_page), cycle
  );
  agent_leaf(pte_addr, span);
  sp.pool[pool].push_back(region_make(va, span, span, 0, user));
endfunction

// A single-stage space over every page size of its mode, with L2 set conflicts in every slice
function automatic space_t host_space_new(string name, pt_mode_e mode, int asid, int index,
                                          int wide, bit globals);
  space_t sp;
  longint unsigned root = pt_new_root(mode);
  longint unsigned pa_base = longint'(index + 1) << 40;
  longint unsigned pte_addr;
  sp.name = name;
  sp.virt = 1'b0;
  sp.s1bare = 1'b0;
  sp.mode = mode;
  sp.gmode = PT_SV48X4;
  sp.ctx = ctx_make(pt_atp(mode, root, asid), 0, 0);
  sp.ctx.sum = $urandom_range(1);
  sp.ctx.mxr = $urandom_range(3) == 0;
  sp.ctx.madue = $urandom_range(7) != 0;
  sp.ctx.hadue = sp.ctx.madue;

  // Capacity: contiguous 4 KiB pages spread over every slice and set
  for (int k = 0; k < wide; k++) begin
    longint unsigned va = 64'h1000_0000 + 64'h1000 * k;
    host_page(sp, root, va, pa_base + va, 0, 1'b0, POOL_WIDE);
  end

  // Conflicts: more pages than ways in a few sets of every slice
  for (int s = 0; s < NUM_SLICES; s++)
  for (int h = 0; h < hot_sets; h++) begin
    int set = $urandom_range(255);
    for (int k = 0; k < hot_ways; k++) begin
      longint unsigned va = 64'h30_0000_0000 + (conflict_vpn(s, set, k + 16 * h) << 12);
      host_page(sp, root, va, pa_base + va, 0, 1'b0, POOL_HOT);
    end
  end

  // Superpages: 64 KiB NAPOT, 2 MiB, 1 GiB and, in Sv48, 512 GiB
  for (int k = 0; k < 8; k++) begin
    longint unsigned va = 64'h3000_0000 + 64'h1_0000 * k;
    bit user = $urandom_range(1);
    void'(pt_map_napot(mode, root, va, pa_base + va, random_s1_bits(user, 1'b0), cycle));
    sp.pool[POOL_SUPER].push_back(region_make(va, 64'h1_0000, 64'h1_0000, 0, user));
  end
  for (int k = 0; k < 40; k++) begin
    longint unsigned va = 64'h4000_0000 + 64'h20_0000 * k;
    host_page(sp, root, va, pa_base + va, 1, 1'b0, POOL_SUPER);
  end
  for (int k = 0; k < 6; k++) begin
    longint unsigned va = 64'h10_0000_0000 + 64'h4000_0000 * k;
    host_page(sp, root, va, pa_base + va, 2, 1'b0, POOL_SUPER);
  end
  if (mode == PT_SV48)
    for (int k = 0; k < 2; k++) begin
      longint unsigned va = 64'h100_0000_0000 + 64'h80_0000_0000 * k;
      host_page(sp, root, va, (longint'(index + 8) << 40) + 64'h80_0000_0000 * k, 3, 1'b0,
                POOL_SUPER);
    end

  // Global pages in the upper half, mapped by no other space
  if (globals)
    for (int k = 0; k < 24; k++) begin
      longint unsigned va = 64'hffff_ffff_c000_0000 + 64'h1000 * k;
      host_page(sp, root, va, pa_base + 64'h3f_0000_0000 + 64'h1000 * k, 0, 1'b1, POOL_MISC);
    end

  // AXI errors on leaf PTE reads
  for (int k = 0; k < error_pages; k++) begin
    longint unsigned va = 64'h5000_0000 + 64'h1000 * k;
    bit user = $urandom_range(1);
    pte_addr = pt_map(mode, root, va, pa_base + va, 0, random_s1_bits(user, 1'b0), cycle);
    mem_set_error(pte_addr, (k % 2 == 0) ? MEM_RESP_SLVERR : MEM_RESP_DECERR);
    sp.pool[POOL_MISC].push_back(region_make(va, 64'h1000, 64'h1000, 0, user));
  end
  return sp;
endfunction

// Guest spaces

// Map gpa to pa at the G stage and register the leaf with the agent
function automatic void guest_g_page(guest_t g, longint unsigned gpa, longint unsigned pa,
                                     int level, bit agent);
  longint unsigned pte_addr = pt_map(g.gmode, g.groot, gpa, pa, level, random_g_bits(), cycle);
  if (agent) agent_leaf(pte_addr, level_span(level));
endfunction

// Map va to gpa at the VS stage, register the leaf, and add the page to a pool
function automatic longint unsigned guest_vs_page(ref space_t sp, input guest_t g,
                                                  input longint unsigned va,
                                                  input longint unsigned gpa, input int level,
                                                  input longint unsigned reach, input int pool);
  bit user = $urandom_range(3) != 0;
  longint unsigned span = level_span(level);
  longint unsigned pte_gpa = pt_map_guest(
      g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa, level, random_s1_bits(user, 1'b0), cycle
  );
  agent_leaf(pt_gpa_to_pa(g.gmode, g.groot, pte_gpa), span);
  sp.pool[pool].push_back(region_make(va, span, reach, gpa, user));
  return pte_gpa;
endfunction

// A two-stage space: every page size at both stages and both orders of superpage and 4 KiB page
function automatic space_t guest_space_new(string name, pt_mode_e vsmode, pt_mode_e gmode,
                                           int asid, int vmid, int index, int wide);
  space_t sp;
  guest_t g = guest_new(vsmode, gmode, asid, vmid);
  longint unsigned pa_base = longint'(32 + index) << 40;
  longint unsigned pte_gpa;
  longint unsigned table_gpa;
  sp.name = name;
  sp.virt = 1'b1;
  sp.s1bare = 1'b0;
  sp.mode = vsmode;
  sp.gmode = gmode;
  sp.ctx = guest_ctx(g);
  sp.ctx.vsum = $urandom_range(1);
  sp.ctx.vmxr = $urandom_range(3) == 0;
  sp.ctx.hadue = $urandom_range(7) != 0;

  // VS 4 KiB over G 4 KiB, for capacity
  for (int k = 0; k < wide; k++) begin
    longint unsigned gpa = 64'h1_0000_0000 + 64'h1000 * k;
    guest_g_page(g, gpa, pa_base + gpa, 0, 1);
    void'(guest_vs_page(sp, g, 64'h1000_0000 + 64'h1000 * k, gpa, 0, 64'h1000, POOL_WIDE));
  end

  // VS 4 KiB over G 4 KiB, in conflicting sets of every slice
  for (int s = 0; s < NUM_SLICES; s++)
  for (int h = 0; h < hot_sets; h++) begin
    int set = $urandom_range(255);
    for (int k = 0; k < hot_ways; k++) begin
      longint unsigned va = 64'h30_0000_0000 + (conflict_vpn(s, set, k + 16 * h) << 12);
      longint unsigned gpa = 64'h7_0000_0000 + 64'h1000 * sp.pool[POOL_HOT].size();
      guest_g_page(g, gpa, pa_base + gpa, 0, 1);
      void'(guest_vs_page(sp, g, va, gpa, 0, 64'h1000, POOL_HOT));
    end
  end

  // VS 4 KiB over G 2 MiB, 1 GiB and, in Sv48x4, 512 GiB
  for (int j = 0; j < 8; j++) guest_g_page(g, 64'h2_0000_0000 + 64'h20_0000 * j,
                                           pa_base + 64'h2_0000_0000 + 64'h20_0000 * j, 1, 1);
  for (int k = 0; k < 48; k++)
  void'(guest_vs_page(
      sp, g, 64'h1200_0000 + 64'h1000 * k, 64'h2_0000_0000 + 64'h5_1000 * k, 0, 64'h1000,
      POOL_SUPER
  ));
  guest_g_page(g, 64'h10_0000_0000, pa_base + 64'h10_0000_0000, 2, 1);
  for (int k = 0; k < 24; k++)
  void'(guest_vs_page(
      sp, g, 64'h1300_0000 + 64'h1000 * k, 64'h10_0000_0000 + 64'h200_3000 * k, 0, 64'h1000,
      POOL_SUPER
  ));
  if (gmode == PT_SV48X4) begin
    guest_g_page(g, 64'h100_0000_0000, pa_base + 64'h100_0000_0000, 3, 1);
    for (int k = 0; k < 16; k++)
    void'(guest_vs_page(
        sp, g, 64'h1400_0000 + 64'h1000 * k, 64'h100_0000_0000 + 64'h1_2345_6000 * k, 0,
        64'h1000, POOL_SUPER
    ));
  end

  // VS 2 MiB over G 4 KiB, with the first 32 granules mapped
  for (int k = 0; k < 4; k++) begin
    longint unsigned gpa = 64'h3_0000_0000 + 64'h20_0000 * k;
    for (int j = 0; j < 32; j++) guest_g_page(g, gpa + 64'h1000 * j, pa_base + gpa + 64'h1000 * j,
                                              0, j < 2);
    void'(guest_vs_page(sp, g, 64'h6000_0000 + 64'h20_0000 * k, gpa, 1, 64'h2_0000, POOL_SUPER));
  end

  // VS 1 GiB over G 2 MiB, with the first four 2 MiB pages mapped
  for (int k = 0; k < 2; k++) begin
    longint unsigned gpa = 64'h40_0000_0000 + 64'h4000_0000 * k;
    for (int j = 0; j < 4; j++)
    guest_g_page(g, gpa + 64'h20_0000 * j, pa_base + gpa + 64'h20_0000 * j, 1, j == 0);
    void'(guest_vs_page(sp, g, 64'h20_0000_0000 + 64'h4000_0000 * k, gpa, 2, 64'h80_0000,
                        POOL_SUPER));
  end

  // VS 64 KiB NAPOT over G 4 KiB
  for (int k = 0; k < 4; k++) begin
    longint unsigned va = 64'h1500_0000 + 64'h1_0000 * k;
    longint unsigned gpa = 64'h5_0000_0000 + 64'h1_0000 * k;
    bit user = $urandom_range(3) != 0;
    for (int j = 0; j < 16; j++)
    guest_g_page(g, gpa + 64'h1000 * j, pa_base + gpa + 64'h1000 * j, 0, 0);
    for (int j = 0; j < 16; j++)
    void'(pt_map_guest(
        vsmode,
        g.vsroot,
        gmode,
        g.groot,
        va + 64'h1000 * j,
        ((gpa >> 12) & ~64'hf | 64'h8) << 12,
        0,
        random_s1_bits(
            user, 1'b0
        ) & ~(PTE_PBMT_NC | PTE_PBMT_IO) | PTE_N | PTE_V | PTE_R | PTE_A,
        cycle
    ));
    sp.pool[POOL_SUPER].push_back(region_make(va, 64'h1_0000, 64'h1_0000, gpa, user));
  end

  // VS 4 KiB over G 64 KiB NAPOT
  for (int k = 0; k < 2; k++) begin
    longint unsigned gpa = 64'h6_0000_0000 + 64'h1_0000 * k;
    void'(pt_map_napot(gmode, g.groot, gpa, pa_base + gpa, PTE_GSTAGE, cycle));
  end
  for (int k = 0; k < 32; k++)
  void'(guest_vs_page(
      sp, g, 64'h1600_0000 + 64'h1000 * k, 64'h6_0000_0000 + 64'h1000 * k, 0, 64'h1000,
      POOL_SUPER
  ));

  // AXI errors: a VS leaf read, a G leaf read of the data, a G read of a VS table
  for (int k = 0; k < error_pages; k++) begin
    longint unsigned gpa = 64'h8_0000_0000 + 64'h1000 * k;
    guest_g_page(g, gpa, pa_base + gpa, 0, 0);
    pte_gpa = guest_vs_page(sp, g, 64'h1700_0000 + 64'h1000 * k, gpa, 0, 64'h1000, POOL_MISC);
    mem_set_error(pt_gpa_to_pa(gmode, g.groot, pte_gpa), MEM_RESP_SLVERR);
  end
  for (int k = 0; k < error_pages; k++) begin
    longint unsigned gpa = 64'h8_0010_0000 + 64'h1000 * k;
    guest_g_page(g, gpa, pa_base + gpa, 0, 0);
    void'(guest_vs_page(sp, g, 64'h1710_0000 + 64'h1000 * k, gpa, 0, 64'h1000, POOL_MISC));
    mem_set_error(pt_find(gmode, g.groot, gpa, 0), MEM_RESP_DECERR);
  end
  if (error_pages > 0) begin
    for (int k = 0; k < 2; k++) begin
      longint unsigned gpa = 64'h8_0020_0000 + 64'h1000 * k;
      guest_g_page(g, gpa, pa_base + gpa, 0, 0);
      pte_gpa = pt_map_guest(vsmode, g.vsroot, gmode, g.groot, 64'h1780_0000 + 64'h1000 * k, gpa,
                             0, PTE_LEAF_URWX, cycle);
      sp.pool[POOL_MISC].push_back(region_make(64'h1780_0000 + 64'h1000 * k, 64'h1000, 64'h1000,
                                               gpa, 1'b1));
    end
    table_gpa = pte_gpa & ~64'hfff;
    mem_set_error(pt_find(gmode, g.groot, table_gpa, 0), MEM_RESP_SLVERR);
  end
  return sp;
endfunction

// A G-stage-only space (vsatp Bare): requests carry guest-physical addresses
function automatic space_t gonly_space_new(int vmid, int index);
  space_t sp;
  longint unsigned groot = pt_new_root(PT_SV48X4);
  longint unsigned pa_base = longint'(32 + index) << 40;
  longint unsigned pte_addr;
  sp.name = "gstage_only";
  sp.virt = 1'b1;
  sp.s1bare = 1'b1;
  sp.mode = PT_SV48;
  sp.gmode = PT_SV48X4;
  sp.ctx = ctx_make(0, 0, pt_atp(PT_SV48X4, groot, vmid));
  for (int k = 0; k < 256; k++) begin
    longint unsigned gpa = 64'h2000_0000 + 64'h1000 * k;
    pte_addr = pt_map(PT_SV48X4, groot, gpa, pa_base + gpa, 0, random_g_bits(), cycle);
    agent_leaf(pte_addr, 64'h1000);
    sp.pool[POOL_WIDE].push_back(region_make(gpa, 64'h1000, 64'h1000, gpa, 1'b1));
  end
  for (int k = 0; k < 4; k++) begin
    longint unsigned gpa = 64'h2100_0000 + 64'h1_0000 * k;
    void'(pt_map_napot(PT_SV48X4, groot, gpa, pa_base + gpa, PTE_GSTAGE, cycle));
    sp.pool[POOL_SUPER].push_back(region_make(gpa, 64'h1_0000, 64'h1_0000, gpa, 1'b1));
  end
  for (int k = 0; k < 8; k++) begin
    longint unsigned gpa = 64'h4000_0000 + 64'h20_0000 * k;
    pte_addr = pt_map(PT_SV48X4, groot, gpa, pa_base + gpa, 1, random_g_bits(), cycle);
    agent_leaf(pte_addr, 64'h20_0000);
    sp.pool[POOL_SUPER].push_back(region_make(gpa, 64'h20_0000, 64'h20_0000, gpa, 1'b1));
  end
  for (int k = 0; k < 2; k++) begin
    longint unsigned gpa = 64'h10_0000_0000 + 64'h4000_0000 * k;
    pte_addr = pt_map(PT_SV48X4, groot, gpa, pa_base + gpa, 2, random_g_bits(), cycle);
    sp.pool[POOL_SUPER].push_back(region_make(gpa, 64'h4000_0000, 64'h4000_0000, gpa, 1'b1));
  end
  return sp;
endfunction

// A VS-stage-only space (hgatp Bare): guest-physical addresses are host-physical
function automatic space_t vsonly_space_new(int asid, int index);
  space_t sp;
  longint unsigned root = pt_new_root(PT_SV39);
  longint unsigned pa_base = longint'(32 + index) << 40;
  sp.name = "vs_only";
  sp.virt = 1'b1;
  sp.s1bare = 1'b0;
  sp.mode = PT_SV39;
  sp.gmode = PT_SV39X4;
  sp.ctx = ctx_make(0, pt_atp(PT_SV39, root, asid), 0);
  for (int k = 0; k < 128; k++)
  host_page(sp, root, 64'h1000_0000 + 64'h1000 * k, pa_base + 64'h1000 * k, 0, 1'b0, POOL_WIDE);
  for (int k = 0; k < 4; k++)
  host_page(sp, root, 64'h4000_0000 + 64'h20_0000 * k, pa_base + 64'h4000_0000 + 64'h20_0000 * k,
            1, 1'b0, POOL_SUPER);
  return sp;
endfunction

// Requests

// Pick a region: wide, hot, superpage or misc pool by weight
function automatic region_t pick_region(space_t sp);
  int roll = $urandom_range(99);
  int pool = roll < 40 ? POOL_WIDE : roll < 65 ? POOL_HOT : roll < 92 ? POOL_SUPER : POOL_MISC;
  for (int n = 0; n < POOL_COUNT && sp.pool[pool].size() == 0; n++)
    pool = (pool + 1) % POOL_COUNT;
  return sp.pool[pool][$urandom_range(sp.pool[pool].size()-1)];
endfunction

// Byte address inside a region, now and then anywhere in its page
function automatic longint unsigned region_address(region_t region);
  longint unsigned reach = ($urandom_range(15) == 0) ? region.span : region.reach;
  return region.va + ((random_long() % reach) & ~64'h7);
endfunction

function automatic fence_t random_fence(space_t sp);
  int kind = $urandom_range(9);
  int asid = atp_asid(sp.virt ? sp.ctx.vsatp : sp.ctx.satp);
  int vmid = atp_vmid(sp.ctx.hgatp);
  region_t region = pick_region(sp);
  longint unsigned va = region_address(region);
  longint unsigned gpa = region.gpa + (va - region.va);
  int ftype = `DZ_FENCE_SFENCE;
  if (sp.virt) ftype = (sp.s1bare || $urandom_range(2) == 0) ? `DZ_FENCE_HGVMA : `DZ_FENCE_HVVMA;
  if (ftype == `DZ_FENCE_HGVMA) va = gpa;
  case (kind)
    0, 1, 2: return fence_make(ftype, va, 0, 1, asid, 0, vmid, 0);
    3: return fence_make(ftype, va, 0, $urandom_range(16, 2), asid, 0, vmid, 0);
    4: return fence_make(ftype, va, 0, $urandom_range(600, 17), asid, 0, vmid, 0);
    5: return fence_make(ftype, 0, 1, 0, asid, 0, vmid, 0);
    6: return fence_make(ftype, va, 0, 1, 0, 1, vmid, 0);
    7: return fence_make(ftype, 0, 1, 0, 0, 1, 0, 1);
    8: return fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 1, 0, 1);
    default: return fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 1);
  endcase
endfunction

// Traffic of one core
task automatic random_core(int core, space_t spaces[$], int requests);
  int current = $urandom_range(spaces.size() - 1);
  int resets_seen = reset_count;
  region_t last_region;
  int id;
  core_space[core] = current;
  ctx_push(core, spaces[current].ctx);
  last_region = pick_region(spaces[current]);
  for (int n = 0; n < requests; n++) begin
    int roll = $urandom_range(99);

    // Give the context again after a reset, which returns it to Bare
    if (resets_seen != reset_count) begin
      resets_seen = reset_count;
      ctx_push(core, spaces[current].ctx);
    end
    if (roll < 3) begin
      current = $urandom_range(spaces.size() - 1);
      core_space[core] = current;
      ctx_push(core, spaces[current].ctx);
      last_region = pick_region(spaces[current]);
    end else if (roll < 3 + fence_pct) begin
      if (fence_q[core].size() == 0) void'(fence_push(core, random_fence(spaces[current])));
    end else begin
      space_t sp = spaces[current];
      region_t region = ($urandom_range(99) < 30) ? last_region : pick_region(sp);
      int side = $urandom_range(1);
      int access = side == SIDE_I ? ACC_FETCH : $urandom_range(3, 1);
      int priv = region.user ? PRIV_U : PRIV_S;
      bit virt = sp.virt;
      longint unsigned va = region_address(region);
      last_region = region;
      if ($urandom_range(15) == 0) priv = PRIV_S + PRIV_U - priv;
      if ($urandom_range(63) == 0) priv = PRIV_M;
      if ($urandom_range(63) == 0) va = va ^ (64'h1 << (40 + $urandom_range(23)));
      if ($urandom_range(127) == 0) virt = !virt;
      issue(core, side, va, access, priv, virt, id);
    end
    if ($urandom_range(3) == 0) tick($urandom_range(3));
  end
endtask

// Configuration writes and reads during traffic
task automatic random_apb();
  logic [31:0] data;
  bit error;
  while (!traffic_done) begin
    tick($urandom_range(2 * apb_period, 1));
    if (apb_hold || traffic_done) continue;
    apb_busy = 1'b1;
    case ($urandom_range(7))
      0, 1: begin
        int core = $urandom_range(NUM_CORES - 1);
        int domain = $urandom_range(1) ? core : $urandom_range(NUM_CORES - 1);
        u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4 * core), 32'(domain), 4'h1, error);
        check(!error, $sformatf("apb: DOMAIN[%0d] write accepted", core));
        domain_shadow[core] = domain;
        apb_expect(12'(`DZ_REG_DOMAIN_BASE + 4 * core), 32'(domain), 32'h7, 1'b0,
                   "apb: DOMAIN read back during traffic");
      end
      2: begin
        u_apb.write(`DZ_REG_CTRL, {30'd0, $urandom_range(3) == 0, $urandom_range(3) != 0}, 4'h1,
                    error);
        check(!error, "apb: CTRL write accepted");
      end
      3: begin
        u_apb.write(`DZ_REG_PARITY_LOG, 32'h8000_0000, 4'h8, error);
        check(!error, "apb: PARITY_LOG clear accepted");
      end
      4: begin
        u_apb.write(12'h018, random_long(), 4'hf, error);
        check(error, "apb: write to an unmapped address reports an error");
        apb_expect(12'h01c, 32'h0, 32'hffff_ffff, 1'b1, "apb: unmapped read during traffic");
      end
      5: apb_expect(`DZ_REG_ID, 32'h445A_544C, 32'hffff_ffff, 1'b0, "apb: ID during traffic");
      default: begin
        u_apb.read(12'(`DZ_REG_COUNTER_BASE + 8 * $urandom_range(6)), data, error);
        check(!error, "apb: counter read accepted");
        u_apb.read(`DZ_REG_STATUS, data, error);
        check(!error, "apb: STATUS read accepted");
      end
    endcase
    apb_busy = 1'b0;
  end
endtask

// Reset in mid-traffic, with a request, a context update and a fence in its first cycle
task automatic random_reset(int at_request, space_t spaces[$]);
  int first;
  int fence_id;
  longint unsigned release_cycle;
  while (next_req_id < at_request && cores_running > 0) tick();
  if (cores_running == 0) return;
  apb_hold = 1'b1;
  tick();
  while (apb_busy) tick();
  $display("[%0d] random: reset with %0d requests and %0d fences outstanding", cycle,
           outstanding_reqs(), outstanding_fences());
  tick();
  rst_cmd = 1'b1;
  tick($urandom_range(4, 1));
  bfm_flush();
  reset_count++;
  for (int c = 0; c < NUM_CORES; c++) domain_shadow[c] = c;

  // Queue the first-cycle operations; core 0 still has the Bare context of reset
  first = req_push(0, $urandom_range(1), random_long() & 64'h00ff_ffff_ffff_f000, ACC_LOAD,
                   PRIV_S, 0);
  for (int c = 1; c < NUM_CORES; c++) ctx_push(c, spaces[core_space[c]].ctx);
  fence_id = fence_push(NUM_CORES - 1, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 1));
  rst_cmd = 1'b0;
  release_cycle = cycle;
  tick(2);
  check(reqs.exists(first) && reqs[first].accepted && reqs[first].accept_cycle == release_cycle + 1,
        "random: request taken in the first cycle after reset");
  check(fences[fence_id].accepted && fences[fence_id].accept_cycle == release_cycle + 1,
        "random: fence taken in the first cycle after reset");
  resets_done++;
  apb_hold = 1'b0;
endtask

// Count answers by page size and fault, and check that every size was seen
task automatic random_summary(int first_id);
  int sizes[5];
  int faults[4];
  int virt_ok = 0;
  string line = "";
  foreach (sizes[i]) sizes[i] = 0;
  foreach (faults[i]) faults[i] = 0;
  foreach (reqs[i]) begin
    if (i < first_id || !reqs[i].answered) continue;
    faults[reqs[i].fault]++;
    if (reqs[i].fault == `DZ_FAULT_NONE) begin
      if (reqs[i].size < 5) sizes[reqs[i].size]++;
      if (reqs[i].virt) virt_ok++;
    end
  end
  $display("[%0d] random: translations by size 4K %0d, 64K %0d, 2M %0d, 1G %0d, 512G %0d", cycle,
           sizes[0], sizes[1], sizes[2], sizes[3], sizes[4]);
  $display("[%0d] random: faults none %0d, page %0d, access %0d, guest %0d; %0d V=1 translations",
           cycle, faults[0], faults[1], faults[2], faults[3], virt_ok);
  if (next_req_id - first_id >= 4000) begin
    check(sizes[0] > 0 && sizes[2] > 0 && sizes[3] > 0 && sizes[4] > 0,
          "random: 4K, 2M, 1G and 512G translations seen");
    if (SVNAPOT_EN != 0) check(sizes[1] > 0, "random: 64K translations seen");
    if (HYP_EN != 0) check(virt_ok > 0 && faults[3] > 0, "random: V=1 translations and guest faults seen");
    check(faults[2] > 0, "random: access faults from AXI errors seen");
  end
endtask

task automatic test_random();
  int requests;
  int resets;
  int latency_max;
  int first_id;
  space_t spaces[$];
  if (!$value$plusargs("requests=%d", requests)) requests = 1500;
  if (!$value$plusargs("fence_pct=%d", fence_pct)) fence_pct = 2;
  if (!$value$plusargs("wide_pages=%d", wide_pages)) wide_pages = 2048;
  if (!$value$plusargs("hot_ways=%d", hot_ways)) hot_ways = 10;
  if (!$value$plusargs("error_pages=%d", error_pages)) error_pages = 2;
  if (!$value$plusargs("race_pct=%d", race_pct)) race_pct = 50;
  if (!$value$plusargs("apb_period=%d", apb_period)) apb_period = 150;
  if (!$value$plusargs("resets=%d", resets)) resets = 1;
  if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 30;

  // Memory with backpressure, random latency, reordering and error words
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].ar_ready_pct = $urandom_range(100, 50);
    axi_cfg[s].aw_ready_pct = $urandom_range(100, 40);
    axi_cfg[s].w_ready_pct = $urandom_range(100, 40);
    axi_cfg[s].r_latency_min = 2;
    axi_cfg[s].r_latency_max = latency_max;
    axi_cfg[s].b_latency_min = 1;
    axi_cfg[s].b_latency_max = 12;
    axi_cfg[s].atomic_delay = $urandom_range(4);
    axi_cfg[s].reorder = 1'b1;
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    req_gap_pct[c] = 30;
    req_gap_max[c] = 3;
    drain_delay[c] = $urandom_range(20, 1);
    domain_shadow[c] = c;
  end

  // Spaces; global pages only where no other space maps the same address
  spaces.push_back(host_space_new("sv48", PT_SV48, 1, 0, wide_pages, 0));
  spaces.push_back(host_space_new("sv39", PT_SV39, 2, 1, wide_pages / 2, 0));
  spaces.push_back(host_space_new("sv48_global", PT_SV48, 3, 2, 64, 1));
  if (HYP_EN != 0) begin
    spaces.push_back(guest_space_new("sv48_over_sv48x4", PT_SV48, PT_SV48X4, 1, 5, 0,
                                     wide_pages / 2));
    spaces.push_back(guest_space_new("sv39_over_sv39x4", PT_SV39, PT_SV39X4, 2, 6, 1,
                                     wide_pages / 4));
    spaces.push_back(gonly_space_new(7, 2));
    spaces.push_back(vsonly_space_new(4, 3));
  end
  foreach (spaces[i]) begin
    int pages = 0;
    for (int p = 0; p < POOL_COUNT; p++) pages += spaces[i].pool[p].size();
    $display("[%0d] random: space %s with %0d pages, %0d in conflicting sets", cycle,
             spaces[i].name, pages, spaces[i].pool[POOL_HOT].size());
  end

  // Traffic, agent edits, configuration accesses and resets
  u_agent.random_pct = 3;
  u_agent.race_pct = race_pct;
  first_id = next_req_id;
  $display("[%0d] random: %0d requests per core, %0d%% fences, %0d resets, agent race %0d%%", cycle,
           requests, fence_pct, resets, race_pct);
  traffic_done = 1'b0;
  cores_running = NUM_CORES;
  for (int c = 0; c < NUM_CORES; c++) begin
    fork
      automatic int core = c;
      begin
        random_core(core, spaces, requests);
        cores_running--;
      end
    join_none
  end
  if (apb_period > 0)
    fork
      random_apb();
    join_none
  for (int r = 0; r < resets; r++)
    random_reset(first_id + (r + 1) * requests * NUM_CORES / (resets + 1), spaces);
  while (cores_running > 0) tick();
  traffic_done = 1'b1;
  u_agent.random_pct = 0;
  u_agent.race_pct = 0;
  wait_idle(400000);
  $display("[%0d] random: %0d agent edits (%0d racing an AtomicCompare), %0d requests, %0d resets",
           cycle, u_agent.edits_done, u_agent.race_edits, next_req_id - first_id, resets_done);
  random_summary(first_id);
endtask
