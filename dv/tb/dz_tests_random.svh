// Random traffic, included in tb_top

// Request pools of a space
localparam int POOL_WIDE = 0;
localparam int POOL_HOT = 1;
localparam int POOL_SUPER = 2;
localparam int POOL_MISC = 3;
localparam int POOL_COUNT = 4;

// Superpage regions are drawn by page size first (4K, 64K, 2M, 1G, 512G, 256T), so that a size
// with few regions, such as 256T, is drawn as often as the others
localparam int SIZE_CLASSES = 6;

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
  int super_by_size[SIZE_CLASSES][$];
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
bit traffic_stop = 1'b0;
bit traffic_hold = 1'b0;
bit apb_hold = 1'b0;
bit apb_busy = 1'b0;
int core_space[MAX_CORES];
int domain_shadow[MAX_CORES];

// Random 64-bit value
function automatic longint unsigned random_long();
  /* verilator no_inline_task */
  return {$urandom(), $urandom()};
endfunction

// VPN of the k-th page that falls in one slice and one set of the L2
function automatic longint unsigned conflict_vpn(int slice, int set, int k);
  /* verilator no_inline_task */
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
  /* verilator no_inline_task */
  longint unsigned bits = PTE_V | PTE_R;
  if ($urandom_range(3) != 0) bits |= PTE_X;
  if ($urandom_range(3) != 0) bits |= PTE_W;
  if ($urandom_range(3) != 0) bits |= PTE_A;
  if ($urandom_range(1) != 0) bits |= PTE_D;
  if (user) bits |= PTE_U;
  if (global_page) bits |= PTE_G;
  case ($urandom_range(
      15
  ))
    0: bits |= PTE_PBMT_NC;
    1: bits |= PTE_PBMT_IO;
    default: ;
  endcase
  return bits;
endfunction

// Random G-stage leaf bits, mostly full access
function automatic longint unsigned random_g_bits();
  /* verilator no_inline_task */
  longint unsigned bits = PTE_GSTAGE;
  case ($urandom_range(
      31
  ))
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
  /* verilator no_inline_task */
  region_t region;
  region.va = va;
  region.span = span;
  region.reach = reach;
  region.gpa = gpa;
  region.user = user;
  return region;
endfunction

// Space building

// Mapping kinds: single stage, G stage, VS stage
localparam int MAP_HOST = 0;
localparam int MAP_G = 1;
localparam int MAP_VS = 2;

// Error kinds: on the leaf PTE, on the G leaf of the data, on the G leaf of the VS leaf table, and
// on the G-stage non-leaf PTE of the data at level 1 to 4 (ERROR_G_UPPER plus the level), and
// on the single-stage or VS non-leaf PTE at level 1 to 4 (ERROR_S1_UPPER plus the level)
localparam int ERROR_NONE = 0;
localparam int ERROR_LEAF = 1;
localparam int ERROR_G_DATA = 2;
localparam int ERROR_G_TABLE = 3;
localparam int ERROR_G_UPPER = 3;
localparam int ERROR_S1_UPPER = 7;

// One mapping to make
typedef struct {
  int kind;
  longint unsigned in_addr;
  longint unsigned out_addr;
  int level;
  bit napot;
  longint unsigned reach;
  int pool;
  bit global_page;
  bit full_access;
  bit agent;
  int error;
} map_t;

// Space kinds
localparam int SPACE_HOST = 0;
localparam int SPACE_GUEST = 1;
localparam int SPACE_GONLY = 2;
localparam int SPACE_VSONLY = 3;

typedef struct {
  int kind;
  string name;
  pt_mode_e mode;
  pt_mode_e gmode;
  int asid;
  int vmid;
  int index;
  int wide;
  bit globals;
} space_desc_t;

function automatic map_t map_make(int kind, longint unsigned in_addr, longint unsigned out_addr,
                                  int level, int pool);
  /* verilator no_inline_task */
  map_t m;
  m.kind = kind;
  m.in_addr = in_addr;
  m.out_addr = out_addr;
  m.level = level;
  m.napot = 1'b0;
  m.reach = level_span(level);
  m.pool = pool;
  m.global_page = 1'b0;
  m.full_access = 1'b0;
  m.agent = 1'b1;
  m.error = ERROR_NONE;
  return m;
endfunction

// List the mappings of a single-stage space, also used for the VS-only space
function automatic void host_maps(space_desc_t desc, longint unsigned pa_base, ref map_t maps[$]);
  map_t m;

  // Capacity: contiguous 4 KiB pages spread over every slice and set
  for (int k = 0; k < desc.wide; k++)
  maps.push_back(
      map_make(
      MAP_HOST, 64'h1000_0000 + 64'h1000 * k, pa_base + 64'h1000_0000 + 64'h1000 * k, 0, POOL_WIDE
      ));

  // Conflicts: more pages than ways in a few sets of every slice
  for (int s = 0; s < NUM_SLICES; s++)
  for (int h = 0; h < hot_sets; h++) begin
    int set = $urandom_range(255);
    for (int k = 0; k < hot_ways; k++) begin
      longint unsigned va = 64'h30_0000_0000 + (conflict_vpn(s, set, k + 16 * h) << 12);
      maps.push_back(map_make(MAP_HOST, va, pa_base + va, 0, POOL_HOT));
    end
  end

  // Superpages: 64 KiB NAPOT, 2 MiB, 1 GiB, 512 GiB in Sv48 and Sv57, and 256 TiB in Sv57
  for (int k = 0; k < 8; k++) begin
    m = map_make(
        MAP_HOST,
        64'h3000_0000 + 64'h1_0000 * k,
        pa_base + 64'h3000_0000 + 64'h1_0000 * k,
        0,
        POOL_SUPER
    );
    m.napot = 1'b1;
    m.agent = 1'b0;
    maps.push_back(m);
  end
  for (int k = 0; k < 40; k++)
  maps.push_back(map_make(
                 MAP_HOST,
                 64'h4000_0000 + 64'h20_0000 * k,
                 pa_base + 64'h4000_0000 + 64'h20_0000 * k,
                 1,
                 POOL_SUPER
                 ));
  for (int k = 0; k < 6; k++)
  maps.push_back(map_make(
                 MAP_HOST,
                 64'h10_0000_0000 + 64'h4000_0000 * k,
                 pa_base + 64'h10_0000_0000 + 64'h4000_0000 * k,
                 2,
                 POOL_SUPER
                 ));
  if (pt_levels(desc.mode) >= 4)
    for (int k = 0; k < 2; k++)
    maps.push_back(map_make(
                   MAP_HOST,
                   64'h100_0000_0000 + 64'h80_0000_0000 * k,
                   (longint'(desc.index + 8) << 40) + 64'h80_0000_0000 * k,
                   3,
                   POOL_SUPER
                   ));
  if (pt_levels(desc.mode) == 5)
    for (int k = 0; k < 2; k++)
    maps.push_back(
        map_make(
        MAP_HOST, (longint'(k + 1) << 48), (longint'(16 + 2 * desc.index + k) << 48), 4, POOL_SUPER
        ));

  // Global pages in the upper half, mapped by no other space
  if (desc.globals)
    for (int k = 0; k < 24; k++) begin
      m = map_make(
          MAP_HOST,
          64'hffff_ffff_c000_0000 + 64'h1000 * k,
          pa_base + 64'h3f_0000_0000 + 64'h1000 * k,
          0,
          POOL_MISC
      );
      m.global_page = 1'b1;
      maps.push_back(m);
    end

  // AXI errors on leaf PTE reads
  for (int k = 0; k < error_pages; k++) begin
    m = map_make(MAP_HOST, 64'h5000_0000 + 64'h1000 * k, pa_base + 64'h5000_0000 + 64'h1000 * k, 0,
                 POOL_MISC);
    m.agent = 1'b0;
    m.error = ERROR_LEAF;
    maps.push_back(m);
  end

  // AXI errors on a non-leaf PTE read at each upper level, each under a table entry that no other
  // mapping uses (a 2M region at level 1, a 1G region at level 2, a 512G region at level 3, a 256T
  // region at level 4)
  for (int level = 1; level < pt_levels(desc.mode); level++) begin
    longint unsigned va = level == 1 ? 64'h5100_0000 : level == 2 ? 64'h8000_0000 :
        level == 3 ? 64'h200_0000_0000 : 64'h00f0_0000_0000_0000;
    m = map_make(MAP_HOST, va, pa_base + 64'h5100_0000 + 64'h1000 * level, 0, POOL_MISC);
    m.agent = 1'b0;
    m.error = ERROR_S1_UPPER + level;
    maps.push_back(m);
  end
endfunction

// List the mappings of a two-stage space: every page size at both stages, in both orders
function automatic void guest_maps(space_desc_t desc, longint unsigned pa_base, ref map_t maps[$]);
  map_t m;

  // VS 4 KiB over G 4 KiB, for capacity
  for (int k = 0; k < desc.wide; k++) begin
    longint unsigned gpa = 64'h1_0000_0000 + 64'h1000 * k;
    maps.push_back(map_make(MAP_G, gpa, pa_base + gpa, 0, -1));
    maps.push_back(map_make(MAP_VS, 64'h1000_0000 + 64'h1000 * k, gpa, 0, POOL_WIDE));
  end

  // VS 4 KiB over G 4 KiB, in conflicting sets of every slice
  for (int s = 0; s < NUM_SLICES; s++)
  for (int h = 0; h < hot_sets; h++) begin
    int set = $urandom_range(255);
    for (int k = 0; k < hot_ways; k++) begin
      longint unsigned va = 64'h30_0000_0000 + (conflict_vpn(s, set, k + 16 * h) << 12);
      longint unsigned gpa = 64'h7_0000_0000 + 64'h1000 * (k + hot_ways * (h + hot_sets * s));
      maps.push_back(map_make(MAP_G, gpa, pa_base + gpa, 0, -1));
      maps.push_back(map_make(MAP_VS, va, gpa, 0, POOL_HOT));
    end
  end

  // VS 4 KiB over G 2 MiB, 1 GiB, 512 GiB in Sv48x4 and Sv57x4, and 256 TiB in Sv57x4
  for (int j = 0; j < 8; j++)
  maps.push_back(
      map_make(
      MAP_G, 64'h2_0000_0000 + 64'h20_0000 * j, pa_base + 64'h2_0000_0000 + 64'h20_0000 * j, 1, -1
      ));
  for (int k = 0; k < 48; k++)
  maps.push_back(
      map_make(MAP_VS, 64'h1200_0000 + 64'h1000 * k, 64'h2_0000_0000 + 64'h5_1000 * k, 0, POOL_SUPER
      ));
  maps.push_back(map_make(MAP_G, 64'h10_0000_0000, pa_base + 64'h10_0000_0000, 2, -1));
  for (int k = 0; k < 24; k++)
  maps.push_back(
      map_make(
      MAP_VS, 64'h1300_0000 + 64'h1000 * k, 64'h10_0000_0000 + 64'h200_3000 * k, 0, POOL_SUPER));
  if (pt_levels(desc.gmode) >= 4) begin
    maps.push_back(map_make(MAP_G, 64'h100_0000_0000, pa_base + 64'h100_0000_0000, 3, -1));
    for (int k = 0; k < 16; k++)
    maps.push_back(
        map_make(
        MAP_VS, 64'h1400_0000 + 64'h1000 * k, 64'h100_0000_0000 + 64'h1_2345_6000 * k, 0, POOL_SUPER
        ));
  end
  if (pt_levels(desc.gmode) == 5) begin
    maps.push_back(map_make(MAP_G, 64'h0003_0000_0000_0000, longint'(32 + desc.index) << 48, 4, -1
                   ));
    for (int k = 0; k < 16; k++)
    maps.push_back(map_make(
                   MAP_VS,
                   64'h1a00_0000 + 64'h1000 * k,
                   64'h0003_0000_0000_0000 + 64'h123_4567_8000 * k,
                   0,
                   POOL_SUPER
                   ));
  end

  // VS 2 MiB over G 4 KiB, with the first 32 granules mapped
  for (int k = 0; k < 4; k++) begin
    longint unsigned gpa = 64'h3_0000_0000 + 64'h20_0000 * k;
    for (int j = 0; j < 32; j++) begin
      m = map_make(MAP_G, gpa + 64'h1000 * j, pa_base + gpa + 64'h1000 * j, 0, -1);
      m.agent = j < 2;
      maps.push_back(m);
    end
    m = map_make(MAP_VS, 64'h6000_0000 + 64'h20_0000 * k, gpa, 1, POOL_SUPER);
    m.reach = 64'h2_0000;
    maps.push_back(m);
  end

  // VS 1 GiB over G 2 MiB, with the first four 2 MiB pages mapped
  for (int k = 0; k < 2; k++) begin
    longint unsigned gpa = 64'h40_0000_0000 + 64'h4000_0000 * k;
    for (int j = 0; j < 4; j++) begin
      m = map_make(MAP_G, gpa + 64'h20_0000 * j, pa_base + gpa + 64'h20_0000 * j, 1, -1);
      m.agent = j == 0;
      maps.push_back(m);
    end
    m = map_make(MAP_VS, 64'h20_0000_0000 + 64'h4000_0000 * k, gpa, 2, POOL_SUPER);
    m.reach = 64'h80_0000;
    maps.push_back(m);
  end

  // VS 512 GiB over G 1 GiB, in Sv48 and Sv57, with the first two 1 GiB pages mapped
  if (pt_levels(desc.mode) >= 4) begin
    longint unsigned gpa = 64'h180_0000_0000;
    for (int j = 0; j < 2; j++) begin
      m = map_make(MAP_G, gpa + 64'h4000_0000 * j, pa_base + gpa + 64'h4000_0000 * j, 2, -1);
      m.agent = j == 0;
      maps.push_back(m);
    end
    m = map_make(MAP_VS, 64'h80_0000_0000, gpa, 3, POOL_SUPER);
    m.reach = 64'h8000_0000;
    maps.push_back(m);
  end

  // VS 256 TiB over G 512 GiB, in Sv57 only, with the first two 512 GiB pages mapped
  if (pt_levels(desc.mode) == 5) begin
    longint unsigned gpa = 64'h0002_0000_0000_0000;
    for (int j = 0; j < 2; j++) begin
      m = map_make(MAP_G, gpa + 64'h80_0000_0000 * j, pa_base + gpa + 64'h80_0000_0000 * j, 3, -1);
      m.agent = j == 0;
      maps.push_back(m);
    end
    m = map_make(MAP_VS, 64'h0001_0000_0000_0000, gpa, 4, POOL_SUPER);
    m.reach = 64'h100_0000_0000;
    maps.push_back(m);
  end

  // VS 64 KiB NAPOT over G 4 KiB
  for (int k = 0; k < 4; k++) begin
    longint unsigned gpa = 64'h5_0000_0000 + 64'h1_0000 * k;
    for (int j = 0; j < 16; j++) begin
      m = map_make(MAP_G, gpa + 64'h1000 * j, pa_base + gpa + 64'h1000 * j, 0, -1);
      m.agent = 1'b0;
      maps.push_back(m);
    end
    m = map_make(MAP_VS, 64'h1500_0000 + 64'h1_0000 * k, gpa, 0, POOL_SUPER);
    m.napot = 1'b1;
    m.agent = 1'b0;
    maps.push_back(m);
  end

  // VS 4 KiB over G 64 KiB NAPOT
  for (int k = 0; k < 2; k++) begin
    m = map_make(MAP_G, 64'h6_0000_0000 + 64'h1_0000 * k,
                 pa_base + 64'h6_0000_0000 + 64'h1_0000 * k, 0, -1);
    m.napot = 1'b1;
    m.full_access = 1'b1;
    m.agent = 1'b0;
    maps.push_back(m);
  end
  for (int k = 0; k < 32; k++)
  maps.push_back(map_make(
                 MAP_VS, 64'h1600_0000 + 64'h1000 * k, 64'h6_0000_0000 + 64'h1000 * k, 0, POOL_SUPER
                 ));

  // AXI errors: a VS leaf read, the G leaf read of the data, the G read of a VS table
  for (int k = 0; k < 3 * error_pages; k++) begin
    int kind = k / error_pages;
    longint unsigned gpa = 64'h8_0000_0000 + 64'h10_0000 * kind + 64'h1000 * k;
    m = map_make(MAP_G, gpa, pa_base + gpa, 0, -1);
    m.agent = 1'b0;
    m.full_access = 1'b1;
    maps.push_back(m);
    m = map_make(MAP_VS, 64'h1700_0000 + 64'h80_0000 * kind + 64'h1000 * k, gpa, 0, POOL_MISC);
    m.agent = 1'b0;
    m.error = kind == 0 ? ERROR_LEAF : kind == 1 ? ERROR_G_DATA : ERROR_G_TABLE;
    maps.push_back(m);
  end

  // AXI errors on a G-stage non-leaf read of the data at each upper level, each in a G-stage
  // subtree of its own so that no other mapping reads the failing PTE
  for (int level = 1; level < pt_levels(desc.gmode); level++) begin
    longint unsigned gpa = (desc.gmode == PT_SV39X4) ? 64'h1c0_0000_0000 + 64'h10_0000_0000 *
        (level - 1) : level == 4 ? 64'h00f0_0000_0000_0000 : 64'h200_0000_0000 +
        64'h80_0000_0000 * (level - 1);
    m = map_make(MAP_G, gpa, pa_base + gpa, 0, -1);
    m.agent = 1'b0;
    m.full_access = 1'b1;
    maps.push_back(m);
    m = map_make(MAP_VS, 64'h1900_0000 + 64'h1000 * level, gpa, 0, POOL_MISC);
    m.agent = 1'b0;
    m.error = ERROR_G_UPPER + level;
    maps.push_back(m);
  end
endfunction

// List the mappings of a G-stage-only space
function automatic void gonly_maps(space_desc_t desc, longint unsigned pa_base, ref map_t maps[$]);
  map_t m;
  for (int k = 0; k < 256; k++)
  maps.push_back(
      map_make(
      MAP_G, 64'h2000_0000 + 64'h1000 * k, pa_base + 64'h2000_0000 + 64'h1000 * k, 0, POOL_WIDE));
  for (int k = 0; k < 4; k++) begin
    m = map_make(
        MAP_G,
        64'h2100_0000 + 64'h1_0000 * k,
        pa_base + 64'h2100_0000 + 64'h1_0000 * k,
        0,
        POOL_SUPER
    );
    m.napot = 1'b1;
    m.full_access = 1'b1;
    m.agent = 1'b0;
    maps.push_back(m);
  end
  for (int k = 0; k < 8; k++)
  maps.push_back(map_make(
                 MAP_G,
                 64'h4000_0000 + 64'h20_0000 * k,
                 pa_base + 64'h4000_0000 + 64'h20_0000 * k,
                 1,
                 POOL_SUPER
                 ));
  for (int k = 0; k < 2; k++)
  maps.push_back(map_make(
                 MAP_G,
                 64'h10_0000_0000 + 64'h4000_0000 * k,
                 pa_base + 64'h10_0000_0000 + 64'h4000_0000 * k,
                 2,
                 POOL_SUPER
                 ));
  if (pt_levels(desc.gmode) == 5)
    maps.push_back(map_make(
                   MAP_G, 64'h0004_0000_0000_0000, longint'(48 + desc.index) << 48, 4, POOL_SUPER));
endfunction

// Build one space from its description
function automatic space_t space_new(space_desc_t desc);
  space_t sp;
  guest_t g;
  map_t maps[$];
  longint unsigned pa_base = longint'(desc.kind == SPACE_HOST ? desc.index + 1 :
                                      32 + desc.index) << 40;
  sp.name = desc.name;
  sp.virt = desc.kind != SPACE_HOST;
  sp.s1bare = desc.kind == SPACE_GONLY;
  sp.mode = desc.mode;
  sp.gmode = desc.gmode;
  g.vsmode = desc.mode;
  g.gmode = desc.gmode;
  g.asid = desc.asid;
  g.vmid = desc.vmid;
  case (desc.kind)
    SPACE_GUEST: begin
      g = guest_new(desc.mode, desc.gmode, desc.asid, desc.vmid);
      sp.ctx = guest_ctx(g);
      guest_maps(desc, pa_base, maps);
    end
    SPACE_GONLY: begin
      g.groot = pt_new_root(desc.gmode);
      sp.ctx  = ctx_make(0, 0, pt_atp(desc.gmode, g.groot, desc.vmid));
      gonly_maps(desc, pa_base, maps);
    end
    SPACE_VSONLY: begin
      g.vsroot = pt_new_root(desc.mode);
      sp.ctx   = ctx_make(0, pt_atp(desc.mode, g.vsroot, desc.asid), 0);
      host_maps(desc, pa_base, maps);
    end
    default: begin
      g.vsroot = pt_new_root(desc.mode);
      sp.ctx = ctx_make(pt_atp(desc.mode, g.vsroot, desc.asid), 0, 0);
      sp.ctx.sum = $urandom_range(1);
      sp.ctx.mxr = $urandom_range(3) == 0;
      sp.ctx.madue = $urandom_range(7) != 0;
      sp.ctx.hadue = sp.ctx.madue;
      host_maps(desc, pa_base, maps);
    end
  endcase
  if (desc.kind == SPACE_GUEST) begin
    sp.ctx.vsum  = $urandom_range(1);
    sp.ctx.vmxr  = $urandom_range(3) == 0;
    sp.ctx.hadue = $urandom_range(7) != 0;
  end

  // Make every mapping
  foreach (maps[i]) begin
    map_t m = maps[i];
    bit user = (m.kind == MAP_G) ? 1'b1 : $urandom_range(3) != 0;
    longint unsigned span = m.napot ? 64'h1_0000 : level_span(m.level);
    longint unsigned bits;
    longint unsigned pte_addr = 0;
    longint unsigned pte_gpa = 0;
    longint unsigned out_addr = m.out_addr;
    if (m.kind == MAP_G) bits = m.full_access ? PTE_GSTAGE : random_g_bits();
    else bits = random_s1_bits(user, m.global_page);

    // Make NAPOT as sixteen equal 4 KiB leaves
    if (m.napot) begin
      bits = (bits & ~(PTE_PBMT_NC | PTE_PBMT_IO)) | PTE_N | PTE_V | PTE_R | PTE_A;
      out_addr = (((m.out_addr >> 12) & ~64'hf) | 64'h8) << 12;
    end
    for (int j = 0; j < (m.napot ? 16 : 1); j++) begin
      longint unsigned in_addr = m.in_addr + 64'h1000 * j;
      if (m.kind == MAP_VS) begin
        pte_gpa = pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, in_addr, out_addr, m.level,
                               bits, cycle);
        pte_addr = pt_gpa_to_pa(g.gmode, g.groot, pte_gpa);
      end else begin
        pt_mode_e mode = (m.kind == MAP_G) ? g.gmode : g.vsmode;
        longint unsigned root = (m.kind == MAP_G) ? g.groot : g.vsroot;
        pte_addr = pt_map(mode, root, in_addr, out_addr, m.level, bits, cycle);
      end
    end
    if (m.agent) agent_leaf(pte_addr, span);
    case (m.error)
      ERROR_LEAF: mem_set_error(pte_addr, (i % 2 == 0) ? MEM_RESP_SLVERR : MEM_RESP_DECERR);
      ERROR_G_DATA: mem_set_error(pt_find(g.gmode, g.groot, m.out_addr, 0), MEM_RESP_DECERR);
      ERROR_G_TABLE:
      mem_set_error(pt_find(g.gmode, g.groot, pte_gpa & ~64'hfff, 0), MEM_RESP_SLVERR);
      ERROR_G_UPPER + 1, ERROR_G_UPPER + 2, ERROR_G_UPPER + 3, ERROR_G_UPPER + 4:
      mem_set_error(pt_find(g.gmode, g.groot, m.out_addr, m.error - ERROR_G_UPPER),
                    MEM_RESP_SLVERR);
      ERROR_S1_UPPER + 1, ERROR_S1_UPPER + 2, ERROR_S1_UPPER + 3, ERROR_S1_UPPER + 4:
      mem_set_error(pt_find(g.vsmode, g.vsroot, m.in_addr, m.error - ERROR_S1_UPPER),
                    MEM_RESP_DECERR);
      default: ;
    endcase
    if (m.pool == POOL_SUPER) begin
      int size_class = m.napot ? 1 : m.level + (m.level > 0);
      sp.super_by_size[size_class].push_back(sp.pool[POOL_SUPER].size());
    end
    if (m.pool >= 0)
      sp.pool[m.pool].push_back(region_make(
                                m.in_addr,
                                span,
                                (m.napot || m.reach > span) ? span : m.reach,
                                m.kind == MAP_VS ? m.out_addr : m.kind == MAP_G ? m.in_addr : 0,
                                user
                                ));
  end
  return sp;
endfunction

function automatic space_desc_t space_desc(int kind, string name, pt_mode_e mode, pt_mode_e gmode,
                                           int asid, int vmid, int index, int wide, bit globals);
  /* verilator no_inline_task */
  space_desc_t desc;
  desc.kind = kind;
  desc.name = name;
  desc.mode = mode;
  desc.gmode = gmode;
  desc.asid = asid;
  desc.vmid = vmid;
  desc.index = index;
  desc.wide = wide;
  desc.globals = globals;
  return desc;
endfunction

// Requests

// Pick a region: wide, hot, superpage or misc pool by weight
function automatic region_t pick_region(space_t sp);
  /* verilator no_inline_task */
  int roll = $urandom_range(99);
  int pool = roll < 40 ? POOL_WIDE : roll < 65 ? POOL_HOT : roll < 92 ? POOL_SUPER : POOL_MISC;
  int size_class;
  for (int n = 0; n < POOL_COUNT && sp.pool[pool].size() == 0; n++) pool = (pool + 1) % POOL_COUNT;

  // Draw a superpage by size first, then a region of that size
  if (pool == POOL_SUPER) begin
    size_class = $urandom_range(SIZE_CLASSES - 1);
    for (int n = 0; n < SIZE_CLASSES && sp.super_by_size[size_class].size() == 0; n++)
    size_class = (size_class + 1) % SIZE_CLASSES;
    return sp.pool[POOL_SUPER][sp.super_by_size[size_class][$urandom_range(
        sp.super_by_size[size_class].size()-1
    )]];
  end
  return sp.pool[pool][$urandom_range(sp.pool[pool].size()-1)];
endfunction

// Byte address inside a region, now and then anywhere in its page
function automatic longint unsigned region_address(region_t region);
  /* verilator no_inline_task */
  longint unsigned reach = ($urandom_range(15) == 0) ? region.span : region.reach;
  return region.va + ((random_long() % reach) & ~64'h7);
endfunction

function automatic fence_t random_fence(space_t sp);
  /* verilator no_inline_task */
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
  int budget = requests;
  int issued[$];
  region_t last_region;
  int id;
  core_space[core] = current;
  ctx_push(core, spaces[current].ctx);
  last_region = pick_region(spaces[current]);
  for (int n = 0; n < budget && !traffic_stop; n++) begin
    int roll;
    while (traffic_hold) tick();
    roll = $urandom_range(99);

    // Give the context again after a reset, which returns it to Bare
    if (resets_seen != reset_count) begin
      int lost = 0;
      resets_seen = reset_count;
      ctx_push(core, spaces[current].ctx);

      // Replace the requests the reset discarded, so that each core still gets its full count
      // of answered requests and the page-size spread is reached after the reset
      foreach (issued[i]) if (!reqs.exists(issued[i])) lost++;
      issued.delete();
      budget += lost;
      $display("[%0d] random: core %0d lost %0d requests to the reset and issues them again",
               cycle, core, lost);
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
      issued.push_back(id);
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
    case ($urandom_range(
        7
    ))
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
  first =
      req_push(0, $urandom_range(1), random_long() & 64'h00ff_ffff_ffff_f000, ACC_LOAD, PRIV_S, 0);
  core_q[0][0].gap = 0;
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
  int sizes[6];
  int faults[4];
  int virt_ok = 0;
  string line = "";
  foreach (sizes[i]) sizes[i] = 0;
  foreach (faults[i]) faults[i] = 0;
  foreach (reqs[i]) begin
    if (i < first_id || !reqs[i].answered) continue;
    faults[reqs[i].fault]++;
    if (reqs[i].fault == `DZ_FAULT_NONE) begin
      if (reqs[i].size < 6) sizes[reqs[i].size]++;
      if (reqs[i].virt) virt_ok++;
    end
  end
  $display("[%0d] random: translations by size 4K %0d, 64K %0d, 2M %0d, 1G %0d, 512G %0d, 256T %0d",
           cycle, sizes[0], sizes[1], sizes[2], sizes[3], sizes[4], sizes[5]);
  $display("[%0d] random: faults none %0d, page %0d, access %0d, guest %0d; %0d V=1 translations",
           cycle, faults[0], faults[1], faults[2], faults[3], virt_ok);
  if (next_req_id - first_id >= 4000) begin
    check(sizes[0] > 0 && sizes[2] > 0 && sizes[3] > 0 && sizes[4] > 0 && sizes[5] > 0,
          "random: 4K, 2M, 1G, 512G and 256T translations seen");
    if (SVNAPOT_EN != 0) check(sizes[1] > 0, "random: 64K translations seen");
    if (HYP_EN != 0)
      check(virt_ok > 0 && faults[3] > 0, "random: V=1 translations and guest faults seen");
    check(faults[2] > 0, "random: access faults from AXI errors seen");
  end
endtask

// Reports on requests that wait long, from the ports only (+stuck_report=N cycles, 0 off)
localparam int STUCK_CASES = 3;
int stuck_age = 0;
int stuck_told = 0;
space_t random_spaces[$];

function automatic string space_of(req_rec_t r);
  foreach (random_spaces[i])
  if (random_spaces[i].ctx.satp == r.ctx.satp && random_spaces[i].ctx.vsatp == r.ctx.vsatp &&
        random_spaces[i].ctx.hgatp == r.ctx.hgatp)
    return random_spaces[i].name;
  return "unknown";
endfunction

// Print one waiting request as a case: what it is, what fences and memory did while it waited
function automatic void stuck_case(int id, longint unsigned window_end);
  req_rec_t r = reqs[id];
  ref_rsp_t want = model_result(id);
  ref_req_t req;
  ref_ctx_t ctx;
  ref_build_t build;
  ref_trace trace = new;
  int slice = slice_of(r.va);
  int covering = 0;
  int covering_translation = 0;
  int total = 0;
  int accept_wait_max = 0;
  int guard_count = 0;
  longint unsigned guard_total = 0;
  longint unsigned last_cover = 0;
  int reads = 0;
  int read_errors = 0;
  int own_reads[$];
  int port_open = 0;
  int slice_open = 0;
  longint unsigned read_latency = 0;
  string line;
  req.va = r.va;
  req.access = r.access;
  req.priv = r.priv;
  req.virt = r.virt;
  ctx.satp = r.ctx.satp;
  ctx.vsatp = r.ctx.vsatp;
  ctx.hgatp = r.ctx.hgatp;
  build.hyp_en = HYP_EN != 0;
  build.svadu_en = SVADU_EN != 0;
  build.svnapot_en = SVNAPOT_EN != 0;
  void'(ref_translate(req, ctx, build, window_end, trace));
  $display(
      "[%0d] stuck: request %0d, core %0d %s side, tag %0d, va %h, access %0d, priv %0d, V=%0d, space %s (satp %h vsatp %h hgatp %h), slice %0d, accepted at %0d, %s",
      cycle, id, r.core, r.side == SIDE_I ? "I" : "D", r.tag, r.va, r.access, r.priv, r.virt,
      space_of(r), r.ctx.satp, r.ctx.vsatp, r.ctx.hgatp, slice, r.accept_cycle,
      r.answered ? $sformatf("answered at %0d after %0d cycles", r.rsp_cycle, latency(id))
      : $sformatf("unanswered after %0d cycles", window_end - r.accept_cycle));
  $display("[%0d] stuck: request %0d expects (model at %0d) %s, walk of %0d PTE reads", cycle, id,
           window_end, rsp_string_ref(want), trace.words.size());

  // Requests open beside it, on its port and on its slice, at the end of the window
  foreach (reqs[k]) begin
    if (!reqs[k].accepted || reqs[k].accept_cycle > window_end) continue;
    if (reqs[k].answered && reqs[k].rsp_cycle <= window_end) continue;
    if (reqs[k].core == r.core && reqs[k].side == r.side) port_open++;
    if (slice_of(reqs[k].va) == slice) slice_open++;
  end
  $display(
      "[%0d] stuck: request %0d, at %0d its port had %0d requests accepted and open, its slice %0d",
      cycle, id, window_end, port_open, slice_open);

  // Fences accepted while it waited
  foreach (fences[f]) begin
    fence_rec_t rec = fences[f];
    if (!rec.accepted || rec.accept_cycle < r.accept_cycle || rec.accept_cycle > window_end)
      continue;
    total++;
    if (int'(rec.accept_cycle - rec.present_cycle) > accept_wait_max)
      accept_wait_max = int'(rec.accept_cycle - rec.present_cycle);
    if (fence_covers_space(rec.fence, r)) begin
      ref_fence_t rf;
      covering++;
      last_cover = rec.accept_cycle;
      rf.ftype = rec.fence.ftype;
      rf.addr = rec.fence.addr;
      rf.addr_all = rec.fence.addr_all;
      rf.pages = rec.fence.pages;
      rf.asid = rec.fence.asid;
      rf.asid_all = rec.fence.asid_all;
      rf.vmid = rec.fence.vmid;
      rf.vmid_all = rec.fence.vmid_all;
      if (ref_fence_covers(rf, req, ctx, build, trace)) covering_translation++;
      $display(
          "[%0d] stuck: request %0d, covering fence %0d of core %0d (%s) presented %0d accepted %0d done %0d",
          cycle, id, f, rec.core, fence_kind(rec.fence), rec.present_cycle, rec.accept_cycle,
          rec.done ? rec.done_cycle : 0);
    end
  end
  foreach (guard_spans[i]) begin
    if (guard_spans[i].last < r.accept_cycle || guard_spans[i].first > window_end) continue;
    guard_count++;
    guard_total += guard_spans[i].last - guard_spans[i].first + 1;
    $display("[%0d] stuck: request %0d, guard seen at the fence ports from %0d to %0d", cycle, id,
             guard_spans[i].first, guard_spans[i].last);
  end
  $display(
      "[%0d] stuck: request %0d, %0d fences accepted while it waited, %0d of them cover its address space (last at %0d), %0d its translation; longest wait for acceptance %0d cycles; fence ready low with no fence of that core inside in %0d spans, %0d cycles",
      cycle, id, total, covering, last_cover, covering_translation, accept_wait_max, guard_count,
      guard_total);

  // Reads of its slice while it waited, and reads of its own walk
  foreach (axi_log[slice][i]) begin
    axi_rec_t a = axi_log[slice][i];
    if (a.atomic || a.start_cycle < r.accept_cycle || a.start_cycle > window_end) continue;
    reads++;
    if (a.resp != 0) read_errors++;
    if (a.end_cycle > a.start_cycle) read_latency += a.end_cycle - a.start_cycle;
    foreach (trace.words[w]) if (a.addr == trace.words[w]) own_reads.push_back(w);
  end
  line = "";
  for (int w = 0; w < trace.words.size(); w++) begin
    int count = 0;
    foreach (own_reads[k]) if (own_reads[k] == w) count++;
    line = {line, $sformatf(" %0d", count)};
  end
  $display(
      "[%0d] stuck: request %0d, slice %0d memory: %0d reads issued while it waited, %0d with an error response, mean latency %0d; reads of each PTE of its walk:%s",
      cycle, id, slice, reads, read_errors, reads > 0 ? int'(read_latency / reads) : 0, line);
endfunction

// Watch for requests older than +stuck_report cycles. It runs in its own initial process, so
// that the random test's own sequence of random numbers stays as it is without the report.
bit stuck_armed = 1'b0;

initial begin
  bit told[int];
  wait (stuck_armed);
  while (!traffic_done || outstanding_reqs() > 0) begin
    tick(500);
    if (stuck_told >= STUCK_CASES) continue;
    foreach (reqs[id]) begin
      if (stuck_told >= STUCK_CASES) break;
      if (!reqs[id].accepted || reqs[id].answered || told.exists(id)) continue;
      if (cycle - reqs[id].accept_cycle < stuck_age) continue;
      told[id] = 1'b1;
      stuck_told++;
      stuck_case(id, cycle);
    end
  end
end

task automatic test_random();
  int requests;
  int resets;
  int latency_max;
  int first_id;
  space_t spaces[$];
  space_desc_t descs[$];
  if (!$value$plusargs("requests=%d", requests)) requests = 1500;
  if (!$value$plusargs("fence_pct=%d", fence_pct)) fence_pct = 2;
  if (!$value$plusargs("wide_pages=%d", wide_pages)) wide_pages = 2048;
  if (!$value$plusargs("hot_ways=%d", hot_ways)) hot_ways = 10;
  if (!$value$plusargs("error_pages=%d", error_pages)) error_pages = 2;
  if (!$value$plusargs("race_pct=%d", race_pct)) race_pct = 50;
  if (!$value$plusargs("apb_period=%d", apb_period)) apb_period = 150;
  if (!$value$plusargs("resets=%d", resets)) resets = 1;
  if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 30;
  if (!$value$plusargs("stuck_report=%d", stuck_age)) stuck_age = 0;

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
    req_gap_pct[c]   = 30;
    req_gap_max[c]   = 3;
    drain_delay[c]   = $urandom_range(20, 1);
    domain_shadow[c] = c;
  end

  // Spaces; global pages only where no other space maps the same address
  descs.push_back(space_desc(SPACE_HOST, "sv48", PT_SV48, PT_SV48X4, 1, 0, 0, wide_pages, 0));
  descs.push_back(space_desc(SPACE_HOST, "sv39", PT_SV39, PT_SV39X4, 2, 0, 1, wide_pages / 2, 0));
  descs.push_back(space_desc(SPACE_HOST, "sv48_global", PT_SV48, PT_SV48X4, 3, 0, 2, 64, 1));
  descs.push_back(space_desc(SPACE_HOST, "sv57", PT_SV57, PT_SV57X4, 5, 0, 4, wide_pages / 4, 0));
  if (HYP_EN != 0) begin
    descs.push_back(space_desc(
                    SPACE_GUEST, "sv48_over_sv48x4", PT_SV48, PT_SV48X4, 1, 5, 0, wide_pages / 2, 0
                    ));
    descs.push_back(space_desc(
                    SPACE_GUEST, "sv39_over_sv39x4", PT_SV39, PT_SV39X4, 2, 6, 1, wide_pages / 4, 0
                    ));
    descs.push_back(space_desc(SPACE_GONLY, "gstage_only", PT_SV48, PT_SV48X4, 0, 7, 2, 0, 0));
    descs.push_back(space_desc(SPACE_VSONLY, "vs_only", PT_SV39, PT_SV39X4, 4, 0, 3, 128, 0));
    descs.push_back(space_desc(
                    SPACE_GUEST, "sv57_over_sv57x4", PT_SV57, PT_SV57X4, 5, 8, 4, wide_pages / 8, 0
                    ));
    descs.push_back(space_desc(SPACE_GONLY, "gstage_only_sv57x4", PT_SV57, PT_SV57X4, 0, 9, 5, 0, 0
                    ));
  end
  foreach (descs[i]) spaces.push_back(space_new(descs[i]));
  random_spaces = spaces;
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
  $display("[%0d] random: %0d requests per core, %0d%% fences, %0d resets, agent race %0d%%",
           cycle, requests, fence_pct, resets, race_pct);
  traffic_done  = 1'b0;
  cores_running = NUM_CORES;

  // Log memory and watch for long waits when asked
  if (stuck_age > 0) begin
    axi_log_on = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
    stuck_armed = 1'b1;
  end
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

  // Give the whole wait of the slowest answered requests
  if (stuck_age > 0) begin
    int slow[$];
    foreach (reqs[id])
    if (id >= first_id && reqs[id].answered && latency(id) >= stuck_age) slow.push_back(id);
    slow.sort() with (-latency(item));
    $display("[%0d] stuck: %0d requests answered %0d or more cycles after acceptance", cycle,
             slow.size(), stuck_age);
    foreach (slow[i]) if (i < STUCK_CASES) stuck_case(slow[i], reqs[slow[i]].rsp_cycle);
    axi_log_on = 1'b0;
  end
endtask

