// L1 TLB unit bench

`include "dz_defs.vh"

module l1_tlb_bench
  import l1_tlb_ref_pkg::*;
#(
    parameter int ENTRIES = 48,
    parameter int NUM_SLICES = 4,
    parameter int HYP_EN = 1,
    parameter int SVNAPOT_EN = 1,
    parameter string NAME = "dtlb",
    parameter int SEED_OFFSET = 0
) (
    input logic clk
);

  localparam int TAG_W = 6;
  localparam int TAGS = 1 << TAG_W;
  localparam int SLOTS = 4;
  localparam int HOLD = SLOTS;
  localparam int DEPTH = 2;
  localparam int STARVE_LIMIT = 8;
  localparam int SLOT_IDLE = 0;
  localparam int SLOT_OUT = 1;
  localparam int SLOT_RET = 2;
  localparam int STREAM_MAX = 8;

  // Device under test
  logic                            rst;
  logic                            s_req_valid;
  wire                             s_req_ready;
  logic [                    63:0] s_req_va;
  logic [                     1:0] s_req_access;
  logic [                     1:0] s_req_priv;
  logic                            s_req_virt;
  logic [               TAG_W-1:0] s_req_tag;
  wire                             m_rsp_valid;
  wire  [               TAG_W-1:0] m_rsp_tag;
  wire  [         `DZ_FAULT_W-1:0] m_rsp_fault;
  wire  [           `DZ_PPN_W-1:0] m_rsp_ppn;
  wire  [          `DZ_SIZE_W-1:0] m_rsp_size;
  wire  [          `DZ_PBMT_W-1:0] m_rsp_pbmt;
  wire  [       `DZ_RSP_GPA_W-1:0] m_rsp_gpa;
  wire                             m_rsp_implicit;
  ctx_t                            ctx;
  wire                             m_miss_valid;
  wire  [         `DZ_SLICE_W-1:0] m_miss_slice;
  wire  [          `DZ_SLOT_W-1:0] m_miss_slot;
  wire  [           `DZ_VPN_W-1:0] m_miss_vpn;
  wire  [           `DZ_ACC_W-1:0] m_miss_access;
  wire  [          `DZ_PRIV_W-1:0] m_miss_priv;
  wire                             m_miss_virt;
  wire  [          `DZ_SNAP_W-1:0] m_miss_ctx;
  wire                             m_miss_nofill;
  wire  [         `DZ_EPOCH_W-1:0] m_miss_epoch;
  wire                             m_miss_probe;
  logic [          NUM_SLICES-1:0] m_miss_credit;
  logic [          NUM_SLICES-1:0] s_ret_valid;
  logic [        NUM_SLICES*2-1:0] s_ret_slot;
  logic [        NUM_SLICES*2-1:0] s_ret_fault;
  logic [       NUM_SLICES*44-1:0] s_ret_ppn;
  logic [        NUM_SLICES*3-1:0] s_ret_size;
  logic [        NUM_SLICES*2-1:0] s_ret_pbmt;
  logic [NUM_SLICES*`DZ_GPA_W-1:0] s_ret_gpa;
  logic [          NUM_SLICES-1:0] s_ret_implicit;
  logic [          NUM_SLICES-1:0] s_ret_fill;
  logic [          NUM_SLICES-1:0] s_ret_global;
  logic [        NUM_SLICES*5-1:0] s_ret_perm;
  logic [        NUM_SLICES*4-1:0] s_ret_gperm;
  logic [        NUM_SLICES*3-1:0] s_ret_s1_size;
  logic [        NUM_SLICES*5-1:0] s_ret_epoch;
  logic [          NUM_SLICES-1:0] s_ret_probe;
  logic [          NUM_SLICES-1:0] s_ret_absent;
  logic                            fence_valid;
  logic [                     1:0] fence_type;
  logic [           `DZ_VPN_W-1:0] fence_vpn;
  logic                            fence_addr_all;
  logic [                     4:0] fence_range;
  logic [          `DZ_ASID_W-1:0] fence_asid;
  logic                            fence_asid_all;
  logic [          `DZ_VMID_W-1:0] fence_vmid;
  logic                            fence_vmid_all;
  wire                             fence_ack;
  wire                             fence_starve;
  wire                             event_lookup;
  wire                             event_hit;

  dz_l1_tlb #(
      .ENTRIES(ENTRIES),
      .TAG_W(TAG_W),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN(HYP_EN),
      .SVNAPOT_EN(SVNAPOT_EN),
      .STARVE_LIMIT(STARVE_LIMIT)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_va(s_req_va),
      .s_req_access(s_req_access),
      .s_req_priv(s_req_priv),
      .s_req_virt(s_req_virt),
      .s_req_tag(s_req_tag),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_tag(m_rsp_tag),
      .m_rsp_fault(m_rsp_fault),
      .m_rsp_ppn(m_rsp_ppn),
      .m_rsp_size(m_rsp_size),
      .m_rsp_pbmt(m_rsp_pbmt),
      .m_rsp_gpa(m_rsp_gpa),
      .m_rsp_implicit(m_rsp_implicit),
      .ctx(ctx),
      .m_miss_valid(m_miss_valid),
      .m_miss_slice(m_miss_slice),
      .m_miss_slot(m_miss_slot),
      .m_miss_vpn(m_miss_vpn),
      .m_miss_access(m_miss_access),
      .m_miss_priv(m_miss_priv),
      .m_miss_virt(m_miss_virt),
      .m_miss_ctx(m_miss_ctx),
      .m_miss_nofill(m_miss_nofill),
      .m_miss_epoch(m_miss_epoch),
      .m_miss_probe(m_miss_probe),
      .m_miss_credit(m_miss_credit),
      .s_ret_valid(s_ret_valid),
      .s_ret_slot(s_ret_slot),
      .s_ret_fault(s_ret_fault),
      .s_ret_ppn(s_ret_ppn),
      .s_ret_size(s_ret_size),
      .s_ret_pbmt(s_ret_pbmt),
      .s_ret_gpa(s_ret_gpa),
      .s_ret_implicit(s_ret_implicit),
      .s_ret_fill(s_ret_fill),
      .s_ret_global(s_ret_global),
      .s_ret_perm(s_ret_perm),
      .s_ret_gperm(s_ret_gperm),
      .s_ret_s1_size(s_ret_s1_size),
      .s_ret_epoch(s_ret_epoch),
      .s_ret_probe(s_ret_probe),
      .s_ret_absent(s_ret_absent),
      .fence_valid(fence_valid),
      .fence_type(fence_type),
      .fence_vpn(fence_vpn),
      .fence_addr_all(fence_addr_all),
      .fence_range(fence_range),
      .fence_asid(fence_asid),
      .fence_asid_all(fence_asid_all),
      .fence_vmid(fence_vmid),
      .fence_vmid_all(fence_vmid_all),
      .fence_ack(fence_ack),
      .fence_starve(fence_starve),
      .event_lookup(event_lookup),
      .event_hit(event_hit)
  );

  // Bench state
  typedef struct {
    bit               open;
    bit [63:0]        va;
    bit [1:0] access;
    bit [1:0]         priv;
    bit               virt;
    ctx_t             ctx;
    longint           accepted;
    bit               local_expected;
    rsp_t             local_rsp;
  } request_t;

  typedef struct {
    int                 state;
    bit [`DZ_VPN_W-1:0] vpn;
    bit [1:0] access;
    bit [1:0]           priv;
    bit                 virt;
    ctx_t               ctx;
    bit                 nofill;
    longint             sent;
    longint             returned;
    ret_t               ret;
    int                 epoch;
    bit                 frozen;
    bit                 absent;
  } slot_t;

  typedef struct {
    bit               is_request;
    bit [63:0]        va;
    bit [1:0] access;
    bit [1:0]         priv;
    bit               virt;
    ctx_t             ctx;
    int               gap;
  } item_t;

  typedef struct {
    int     slot;
    int     slice;
    longint due;
  } return_t;

  typedef struct {
    int     tag;
    longint accepted;
    longint answered;
    bit     local_answer;
    bit     hit;
  } log_t;

  typedef struct {
    bit                 mapped;
    int                 kind;
    bit [`DZ_VPN_W-1:0] base;
    bit [2:0]           size;
    bit [43:0]          ppn;
    bit [1:0]           pbmt;
    bit [4:0]           perm;
    bit [3:0]           gperm;
    bit                 global_page;
    bit                 splinter;
    bit [`DZ_VPN_W-1:0] gpa_base;
    bit [`DZ_GPA_W-1:0] implicit_gpa;
    bit [63:0]          hash;
  } leaf_t;

  request_t           requests           [      TAGS];
  slot_t              slots              [   SLOTS+1];
  slot_t              fallen             [         $];
  item_t              drive_queue        [         $];
  item_t              current;
  fence_t             fence_queue        [         $];
  fence_t             fence_log          [         $];
  return_t            schedule           [         $];
  longint             credit_returns     [         $];
  int                 credit_return_slice[         $];
  entry_t             shadow             [         $];
  log_t               response_log       [         $];
  bit                 starve_log         [         $];
  int unsigned        version            [bit          [63:0]];

  longint             cyc;
  bit                 presenting;
  bit                 tag_reserved       [      TAGS];
  bit                 accepted_now;
  int                 reset_pending;
  bit                 previous_accept;
  int                 previous_tag;
  bit                 previous_fence;
  ctx_t               previous_ctx;
  int                 credit_count       [NUM_SLICES];
  bit                 credit_block       [NUM_SLICES];
  longint             credit_block_until [NUM_SLICES];
  bit                 slice_hold         [NUM_SLICES];
  int                 latency_min;
  int                 latency_max;
  bit                 force_fill_nofill;
  bit                 drop_fills;
  int                 fence_lead;
  int                 retake_percent;
  int                 slice_epoch;
  longint             retakes;
  longint             last_return_at;
  int                 probe_hit_percent;
  bit                 park_slots;
  bit                 release_slot       [     SLOTS];
  ctx_t               answer_ctx;
  bit          [63:0] rng_state;

  // Counters
  int                 errors;
  int                 passed;
  int                 failed;
  bit                 done;
  longint             sends;
  longint             resends;
  longint             nofill_sends;
  longint             hits;
  longint             misses;
  longint             local_answers;
  longint             slot_answers;
  longint             fences_seen;
  int                 fence_epoch;
  longint             epoch_same_cycle;
  longint             fills_expected;
  longint             probes;
  longint             probe_hits;
  longint             probe_absents;
  longint             probe_fallbacks;
  longint             probe_answers;
  longint             victim_fenced;
  longint             reset_end;
  int                 open_misses;
  bit                 previous_rst;
  bit                 starve_at          [longint];
  int                 seed;

  // Start from a known bench state
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = mix(64'(seed) * 64'd7919 + 64'(SEED_OFFSET));
    cyc = 0;
    rst = 1;
    reset_pending = 0;
    presenting = 0;
    accepted_now = 0;
    previous_accept = 0;
    previous_tag = 0;
    previous_fence = 0;
    previous_rst = 1;
    previous_ctx = '0;
    reset_end = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    done = 0;
    sends = 0;
    resends = 0;
    nofill_sends = 0;
    hits = 0;
    misses = 0;
    local_answers = 0;
    slot_answers = 0;
    fences_seen = 0;
    fence_epoch = 0;
    epoch_same_cycle = 0;
    fills_expected = 0;
    probes = 0;
    probe_hits = 0;
    probe_absents = 0;
    probe_fallbacks = 0;
    probe_answers = 0;
    victim_fenced = 0;
    probe_hit_percent = 50;
    park_slots = 0;
    foreach (release_slot[k]) release_slot[k] = 0;
    answer_ctx = '0;
    s_req_valid = 0;
    s_req_va = 0;
    s_req_access = 0;
    s_req_priv = 0;
    s_req_virt = 0;
    s_req_tag = 0;
    ctx = '0;
    fence_valid = 0;
    s_ret_valid = '0;
    s_ret_probe = '0;
    s_ret_absent = '0;
    m_miss_credit = '0;
    foreach (tag_reserved[t]) tag_reserved[t] = 0;
    foreach (requests[t]) requests[t].open = 0;
    foreach (slots[k]) slots[k].state = SLOT_IDLE;
    for (int s = 0; s < NUM_SLICES; s++) begin
      credit_count[s] = DEPTH;
      credit_block[s] = 0;
      credit_block_until[s] = 0;
      slice_hold[s] = 0;
    end
    latency_min = 2;
    latency_max = 12;
    force_fill_nofill = 0;
    drop_fills = 0;
    fence_lead = 3;
    retake_percent = 0;
    slice_epoch = 0;
    retakes = 0;
    last_return_at = 0;
  end

  // Random numbers
  function automatic bit [63:0] mix(bit [63:0] x);
    x = x + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic bit [63:0] rnd();
    rng_state = rng_state + 64'h2545_F491_4F6C_DD1D;
    return mix(rng_state);
  endfunction

  function automatic int urange(int low, int high);
    return low + int'(rnd() % 64'(unsigned'(high - low + 1)));
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%s] ERROR cycle %0d: %s", NAME, cyc, message);
  endfunction

  // Page-table model: address spaces, regions and versions
  function automatic int unsigned version_of(bit [63:0] key);
    return version.exists(key) ? version[key] : 0;
  endfunction

  function automatic void bump(bit [63:0] key);
    version[key] = version_of(key) + 1;
  endfunction

  function automatic bit first_stage_bare(bit virt, ctx_t c);
    return virt && mode_of(vsatp_of(c)) == `DZ_MODE_BARE;
  endfunction

  function automatic bit [63:0] space_key(bit virt, ctx_t c, bit global_region);
    if (!virt) return global_region ? 64'h1F : mix({32'h10, 16'h0, asid_of(satp_of(c))});
    if (first_stage_bare(virt, c)) return mix({32'h30, 18'h0, vmid_of(hgatp_of(c))});
    if (global_region) return mix({32'h2F, 18'h0, vmid_of(hgatp_of(c))});
    return mix({32'h20, 2'h0, vmid_of(hgatp_of(c)), asid_of(vsatp_of(c))});
  endfunction

  function automatic bit [63:0] region_key(bit [63:0] space, bit [3:0] region);
    return mix(space ^ {52'h0, region, 8'hA1});
  endfunction

  function automatic bit [63:0] sub_key(bit [63:0] space, bit [3:0] region, bit [8:0] sub);
    return mix(space ^ {43'h0, region, sub, 8'hB2});
  endfunction

  function automatic bit [63:0] leaf_key(bit [63:0] space, bit [`DZ_VPN_W-1:0] base,
                                         bit [2:0] size);
    return mix(space ^ {6'h0, base, size, 8'hC3});
  endfunction

  function automatic bit [63:0] window_key(bit [63:0] space);
    return mix(space ^ 64'hD4);
  endfunction

  function automatic bit [63:0] huge_key(bit [63:0] space, bit [10:0] window);
    return mix(space ^ {45'h0, window, 8'hE5});
  endfunction

  // Stages of a request whose walk can end in a 256 TiB leaf: Sv57, Sv57x4 or Bare behind Sv57
  function automatic bit level_four(bit virt, ctx_t c);
    bit [3:0] vm = mode_of(vsatp_of(c));
    bit [3:0] hm = mode_of(hgatp_of(c));
    if (!virt) return mode_of(satp_of(c)) == `DZ_MODE_SV57;
    if (vm == `DZ_MODE_BARE) return hm == `DZ_MODE_SV57;
    return vm == `DZ_MODE_SV57 && (hm == `DZ_MODE_SV57 || hm == `DZ_MODE_BARE);
  endfunction

  // Leaf that maps a VPN in an address space
  function automatic leaf_t leaf_of(bit [`DZ_VPN_W-1:0] vpn, bit virt, ctx_t c);
    leaf_t leaf;
    bit s1bare = first_stage_bare(virt, c);
    bit [3:0] region = vpn[21:18];
    bit global_region = (vpn[46:22] == 0) && (region == 4'hF) && !s1bare;
    bit [63:0] space = space_key(virt, c, global_region);
    bit [63:0] region_hash;
    bit [63:0] sub_hash = 0;
    bit [63:0] h;
    bit [63:0] extra;
    int unsigned kind;
    leaf = '{default: 0};
    if (vpn[46:36] != 0) begin
      // Two 256 TiB windows where the stages reach level 4: the second page and the top one
      if (!level_four(virt, c) || (vpn[46:36] != 11'h001 && vpn[46:36] != 11'h7FF)) return leaf;
      region_hash = mix(
          space ^ {53'h0, vpn[46:36]} ^ 64'h256 ^ (64'(version_of(
              huge_key(space, vpn[46:36]))) << 32)
      );
      if (region_hash[1:0] == 0) return leaf;
      leaf.size = `DZ_SIZE_256T;
    end else if (vpn[46:22] != 0) begin
      if (vpn[46:27] != 1) return leaf;
      region_hash = mix(space ^ 64'h512 ^ (64'(version_of(window_key(space))) << 32));
      if (region_hash[0]) return leaf;
      leaf.size = `DZ_SIZE_512G;
    end else begin
      region_hash =
          mix(space ^ {60'h0, region} ^ (64'(version_of(region_key(space, region))) << 32));
      kind = int'(region_hash % 8);
      if (kind == 0) return leaf;
      if (kind == 1) begin
        leaf.size = `DZ_SIZE_1G;
      end else begin
        sub_hash = mix(
            region_hash ^ {55'h0, vpn[17:9]} ^ (64'(version_of(
                sub_key(space, region, vpn[17:9]))) << 40)
        );
        kind = int'(sub_hash % 8);
        if (kind == 0) return leaf;
        if (kind <= 2) leaf.size = `DZ_SIZE_2M;
        else if (kind == 3 && SVNAPOT_EN != 0) leaf.size = `DZ_SIZE_64K;
        else leaf.size = `DZ_SIZE_4K;
      end
    end
    leaf.mapped = 1;
    leaf.base = vpn & ~offset_mask(leaf.size);
    h = mix(
        region_hash ^ (sub_hash << 1) ^ {14'h0, leaf.base, leaf.size} ^ (64'(version_of(
            leaf_key(space, leaf.base, leaf.size))) << 48)
    );
    leaf.hash = h;
    case (h[3:0])
      4'd0: leaf.kind = 1;
      4'd1: leaf.kind = 2;
      4'd2: leaf.kind = (virt && !s1bare) ? 3 : 0;
      default: leaf.kind = 0;
    endcase
    leaf.perm[`DZ_PERM_R] = h[4] | h[5];
    leaf.perm[`DZ_PERM_W_BIT] = leaf.perm[`DZ_PERM_R] & h[6];
    leaf.perm[`DZ_PERM_X] = h[7] | !leaf.perm[`DZ_PERM_R];
    leaf.perm[`DZ_PERM_U] = h[8];
    leaf.perm[`DZ_PERM_D] = h[9] | h[10];
    leaf.gperm[`DZ_GPERM_R] = h[11] | h[12];
    leaf.gperm[`DZ_GPERM_W_BIT] = leaf.gperm[`DZ_GPERM_R] & (h[13] | h[14]);
    leaf.gperm[`DZ_GPERM_X] = h[15] | h[16];
    leaf.gperm[`DZ_GPERM_D] = h[17] | h[18];
    leaf.pbmt = h[20:19];
    leaf.ppn = {4'h0, h[63:24]} & ~44'(offset_mask(leaf.size));
    leaf.splinter = virt && !s1bare && leaf.size != `DZ_SIZE_4K && h[21] && h[22];
    leaf.global_page = global_region;
    extra = mix(h);
    leaf.gpa_base = extra[`DZ_VPN_W-1:0] & ~offset_mask(leaf.size);
    extra = mix(h ^ 64'h1);
    leaf.implicit_gpa = extra[`DZ_GPA_W-1:0];
    return leaf;
  endfunction

  // Stage permission checks, written apart from the hit rule
  function automatic bit first_stage_allowed(bit [4:0] perm, bit [1:0] access, bit [1:0] priv,
                                             bit virt, ctx_t c);
    return access_allowed(
        perm,
        4'hF,
        access,
        priv,
        virt,
        {
          c[`DZ_CTX_W-1:`DZ_CTX_HGATP_HI+1], 64'h0, c[`DZ_CTX_VSATP_HI:0]
        }
    );
  endfunction

  // Slice answer: what a walk of the model tables returns now
  function automatic ret_t translate(bit [`DZ_VPN_W-1:0] vpn, bit [1:0] access, bit [1:0] priv,
                                     bit virt, ctx_t c);
    leaf_t leaf = leaf_of(vpn, virt, c);
    bit s1bare = first_stage_bare(virt, c);
    bit [63:0] junk = rnd();
    ret_t ret = '0;
    ret.ppn  = junk[43:0];
    ret.size = `DZ_SIZE_4K;
    ret.pbmt = junk[45:44];
    ret.gpa  = {junk[63:32], junk[26:0]};
    if (!leaf.mapped || leaf.kind == 1) begin
      ret.fault = s1bare ? `DZ_FAULT_GUEST : `DZ_FAULT_PAGE;
      ret.gpa   = s1bare ? {vpn, junk[11:0]} : '0;
      return ret;
    end
    if (leaf.kind == 2) begin
      ret.fault = `DZ_FAULT_ACCESS;
      ret.gpa   = 0;
      return ret;
    end
    if (leaf.kind == 3) begin
      ret.fault = `DZ_FAULT_GUEST;
      ret.implicit = 1;
      ret.gpa = leaf.implicit_gpa;
      return ret;
    end
    ret.gpa = 0;
    ret.fill = 1;
    junk = rnd();
    ret.size = leaf.splinter ? `DZ_SIZE_4K : leaf.size;
    ret.s1_size = virt ? leaf.size : ret.size;
    junk = mix(leaf.hash ^ {17'h0, vpn});
    ret.ppn = leaf.splinter ? {4'h0, junk[39:0]} : (leaf.ppn | 44'(vpn & offset_mask(leaf.size)));
    ret.pbmt = leaf.pbmt;
    ret.perm = leaf.perm;
    ret.gperm = leaf.gperm;
    ret.global_page = leaf.global_page;
    if (!first_stage_allowed(leaf.perm, access, priv, virt, c)) begin
      ret.fault = `DZ_FAULT_PAGE;
    end else if (!access_allowed(leaf.perm, leaf.gperm, access, priv, virt, c)) begin
      ret.fault = `DZ_FAULT_GUEST;
      ret.gpa = s1bare ?
          {vpn, junk[11:0]} : {leaf.gpa_base | (vpn & offset_mask(leaf.size)), junk[11:0]};
    end
    return ret;
  endfunction

  // Entry a slot answer would make
  function automatic entry_t entry_of(slot_t slot);
    entry_t e;
    bit ok = slot.ret.fault == `DZ_FAULT_NONE;
    e = '{default: 0};
    e.virt = slot.virt;
    e.asid = slot.virt ? asid_of(vsatp_of(slot.ctx)) : asid_of(satp_of(slot.ctx));
    e.vmid = vmid_of(hgatp_of(slot.ctx));
    e.s1bare = first_stage_bare(slot.virt, slot.ctx);
    e.global_page = ok && slot.ret.global_page;
    e.size = ok ? slot.ret.size : `DZ_SIZE_4K;
    e.s1_size = ok ? slot.ret.s1_size : `DZ_SIZE_4K;
    e.vpn = slot.vpn & ~offset_mask(e.size);
    e.ppn = slot.ret.ppn & ~44'(offset_mask(e.size));
    e.pbmt = slot.ret.pbmt;
    e.perm = slot.ret.perm;
    e.gperm = slot.ret.gperm;
    e.added = cyc;
    e.removed = NEVER;
    return e;
  endfunction

  // Hit the shadow of the L1 could give
  function automatic bit shadow_explains(request_t request, rsp_t got);
    bit [`DZ_VPN_W-1:0] vpn = request.va[58:12];
    rsp_t want;
    foreach (shadow[i]) begin
      if (shadow[i].added <= request.accepted && shadow[i].removed >= request.accepted &&
          same_space(
              shadow[i], request.virt, request.ctx
          ) && page_holds(
              shadow[i].vpn, shadow[i].size, vpn
          ) && access_allowed(
              shadow[i].perm,
              shadow[i].gperm,
              request.access,
              request.priv,
              request.virt,
              request.ctx
          )) begin
        want = '0;
        want.ppn = shadow[i].ppn | 44'(vpn & offset_mask(shadow[i].size));
        want.size = shadow[i].size;
        want.pbmt = shadow[i].pbmt;
        if (want == got) return 1;
      end
    end
    return 0;
  endfunction

  function automatic void shadow_add(entry_t e);
    foreach (shadow[i]) begin
      if (shadow[i].removed == NEVER && shadow[i].virt == e.virt && shadow[i].asid == e.asid &&
          shadow[i].vmid == e.vmid && shadow[i].s1bare == e.s1bare &&
          shadow[i].global_page == e.global_page && shadow[i].vpn == e.vpn &&
          shadow[i].size == e.size && shadow[i].s1_size == e.s1_size &&
          shadow[i].ppn == e.ppn && shadow[i].pbmt == e.pbmt && shadow[i].perm == e.perm &&
          shadow[i].gperm == e.gperm) begin
        return;
      end
    end
    shadow.push_back(e);
  endfunction

  function automatic void shadow_prune();
    for (int i = shadow.size() - 1; i >= 0; i--) begin
      if (shadow[i].removed != NEVER && shadow[i].removed + 4 < cyc) shadow.delete(i);
    end
  endfunction

  // Fence that covers a slot answer and entered the slice after the answer was taken
  function automatic bit stale(slot_t slot, longint answered);
    entry_t e = entry_of(slot);
    foreach (fence_log[i]) begin
      if (fence_log[i].at >= slot.sent && fence_log[i].at <= answered - 1 &&
          fence_log[i].index > slot.epoch && fence_covers(
              fence_log[i], e
          )) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Fence applied since the send that reaches the answer and whose index is after the answer's
  // epoch: the L1 must discard that answer
  function automatic bit outdated(slot_t slot, longint last);
    foreach (fence_log[i]) begin
      if (fence_log[i].at >= slot.sent && fence_log[i].at <= last &&
          fence_log[i].index > slot.epoch &&
          fence_reaches_answer(
              fence_log[i], slot.virt, slot.ctx, slot.vpn, slot.ret
          )) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit same_request(slot_t slot, request_t request);
    return slot.vpn == request.va[58:12] && slot.access == request.access &&
        slot.priv == request.priv && slot.virt == request.virt &&
        snapshot_of(slot.ctx, slot.virt) == snapshot_of(request.ctx, request.virt);
  endfunction

  // Clear everything a reset clears
  function automatic void clear_state();
    foreach (requests[t]) requests[t].open = 0;
    foreach (slots[k]) slots[k].state = SLOT_IDLE;
    fallen.delete();
    schedule.delete();
    credit_returns.delete();
    credit_return_slice.delete();
    shadow.delete();
    for (int s = 0; s < NUM_SLICES; s++) credit_count[s] = DEPTH;
    previous_accept = 0;
    previous_fence  = 0;
    fence_epoch     = 0;
    slice_epoch     = 0;
    foreach (fence_queue[i]) fence_queue[i].entered = 0;
  endfunction

  // Response from the L1
  function automatic void check_response();
    int tag = int'(m_rsp_tag);
    request_t request = requests[tag];
    rsp_t got;
    rsp_t want;
    log_t entry;
    bit found = 0;
    got.fault = m_rsp_fault;
    got.ppn = m_rsp_ppn;
    got.size = m_rsp_size;
    got.pbmt = m_rsp_pbmt;
    got.gpa = m_rsp_gpa;
    got.implicit = m_rsp_implicit;
    if (!request.open) begin
      fail($sformatf("response for tag %0d, which is not open", tag));
      return;
    end
    entry.tag = tag;
    entry.accepted = request.accepted;
    entry.answered = cyc;
    entry.local_answer = 0;
    entry.hit = 0;
    if (cyc == request.accepted + 1) begin
      if (request.local_expected) begin
        local_answers++;
        entry.local_answer = 1;
        if (got != request.local_rsp) begin
          fail($sformatf(
               "local answer va %h priv %0d virt %0d: got %s want %s",
               request.va,
               request.priv,
               request.virt,
               rsp_text(
                   got
               ),
               rsp_text(
                   request.local_rsp
               )
               ));
        end
      end else begin
        hits++;
        entry.hit = 1;
        if (!shadow_explains(request, got)) begin
          fail($sformatf(
               "hit va %h access %0d priv %0d virt %0d not explained: %s",
               request.va,
               request.access,
               request.priv,
               request.virt,
               rsp_text(
                   got
               )
               ));
        end
      end
    end else begin
      if (request.local_expected) fail($sformatf("local answer for va %h came late", request.va));
      slot_answers++;
      foreach (slots[k]) begin
        if (!found && slots[k].state == SLOT_RET && slots[k].returned <= cyc - 2 && same_request(
                slots[k], request
            ) && answer_of(
                slots[k].ret, request.va
            ) == got && !stale(
                slots[k], cyc
            )) begin
          found = 1;
          if (outdated(slots[k], cyc - 1)) begin
            fail($sformatf(
                 "slot %0d kept epoch %0d past a covering fence with a later index",
                 k,
                 slots[k].epoch
                 ));
          end
          if (k == HOLD) probe_answers++;
          if (slots[k].ret.fault == `DZ_FAULT_NONE && slots[k].ret.fill && !slots[k].nofill &&
              (k != HOLD || probe_answer_fills(
                  slots[k].ctx, previous_ctx, slots[k].virt
              ))) begin
            fills_expected++;
            shadow_add(entry_of(slots[k]));
          end
          slots[k].state = SLOT_IDLE;
        end
      end
      if (!found) begin
        fail($sformatf("slot answer for va %h not explained: %s", request.va, rsp_text(got)));
        foreach (slots[k]) begin
          if (slots[k].state != SLOT_IDLE) begin
            want = answer_of(slots[k].ret, request.va);
            $display("[%s]   slot %0d state %0d same %0d stale %0d sent %0d returned %0d: %s",
                     NAME, k, slots[k].state, same_request(slots[k], request), stale(slots[k], cyc
                     ), slots[k].sent, slots[k].returned, rsp_text(want));
          end
        end
      end
    end
    requests[tag].open = 0;
    response_log.push_back(entry);
  endfunction

  // Probe answer discarded: a fence applied since the probe must outdate it
  function automatic void note_fallback();
    probe_fallbacks++;
    if (!outdated(slots[HOLD], cyc - 2)) begin
      fail($sformatf("probe answer of epoch %0d discarded with no covering fence", slots[HOLD].epoch
           ));
    end
  endfunction

  // Miss or probe from the L1
  function automatic void check_miss();
    int k = m_miss_probe ? HOLD : int'(m_miss_slot);
    int s = int'(m_miss_slice);
    snap_t current = snapshot_of(previous_ctx, m_miss_virt);
    bit nofill_want = m_miss_ctx[`DZ_SNAP_ATP_W-1:0] != current[`DZ_SNAP_ATP_W-1:0];
    ctx_t carried = context_of(m_miss_ctx, m_miss_virt);
    int open_same = 0;
    int slots_same = 0;
    slot_t slot;
    request_t sent_req = '{default: 0};
    return_t item;
    sends++;
    sent_req.va = {5'h0, m_miss_vpn, 12'h0};
    sent_req.access = m_miss_access;
    sent_req.priv = m_miss_priv;
    sent_req.virt = m_miss_virt;
    sent_req.ctx = carried;
    if (s >= NUM_SLICES || s != slice_of(m_miss_vpn, NUM_SLICES)) begin
      fail($sformatf("miss vpn %h to slice %0d", m_miss_vpn, s));
      return;
    end
    if (!m_miss_credit[s] || credit_count[s] <= 0)
      fail($sformatf("miss to slice %0d without credit", s));
    credit_count[s]--;
    credit_returns.push_back(cyc + 64'(urange(1, 4)));
    credit_return_slice.push_back(s);
    if (m_miss_nofill != nofill_want) begin
      fail($sformatf("miss nofill %0d, want %0d", m_miss_nofill, nofill_want));
    end
    if (m_miss_nofill) nofill_sends++;

    // The epoch counts every fence applied up to the send cycle, that cycle's fence included
    if (int'(m_miss_epoch) != fence_epoch % (1 << `DZ_EPOCH_W)) begin
      fail($sformatf("miss epoch %0d, want %0d", m_miss_epoch, fence_epoch % (1 << `DZ_EPOCH_W)));
    end
    if (previous_fence) epoch_same_cycle++;
    slot.state = SLOT_OUT;
    slot.vpn = m_miss_vpn;
    slot.access = m_miss_access;
    slot.priv = m_miss_priv;
    slot.virt = m_miss_virt;
    slot.ctx = carried;
    slot.nofill = m_miss_nofill;
    slot.sent = cyc;
    slot.returned = 0;
    slot.absent = 0;
    if (m_miss_probe) begin
      // A probe leaves only while four slots and the holding register are taken
      probes++;
      // A discarded probe answer whose held miss still waits for its send leaves the record
      if (slots[HOLD].state == SLOT_RET) begin
        note_fallback();
        fallen.push_back(slots[HOLD]);
        slots[HOLD].state = SLOT_IDLE;
      end
      if (slots[HOLD].state != SLOT_IDLE) begin
        fail("probe sent while an earlier probe is unanswered");
        $display(
            "[%s]   earlier probe vpn %h state %0d sent %0d returned %0d absent %0d, new vpn %h",
            NAME, slots[HOLD].vpn, slots[HOLD].state, slots[HOLD].sent, slots[HOLD].returned,
            slots[HOLD].absent, m_miss_vpn);
      end
      if (open_misses != SLOTS + 1) begin
        fail($sformatf("probe sent with %0d misses open, want %0d", open_misses, SLOTS + 1));
      end
    end else begin
      case (slots[k].state)
        SLOT_OUT: fail($sformatf("slot %0d sent again before its answer returned", k));
        SLOT_RET: begin
          resends++;
          if (!same_request(slots[k], sent_req)) begin
            fail($sformatf("slot %0d resent with other fields", k));
          end
          if (!outdated(slots[k], cyc - 2)) begin
            fail($sformatf(
                 "slot %0d discarded epoch %0d that no covering fence outdates", k, slots[k].epoch
                 ));
          end
        end
        default:  ;
      endcase
      if (slots[k].state != SLOT_RET) begin
        foreach (requests[t]) begin
          if (requests[t].open && !requests[t].local_expected && same_request(slot, requests[t]))
            open_same++;
        end
        foreach (slots[j]) begin
          if (slots[j].state != SLOT_IDLE && same_request(slots[j], sent_req)) slots_same++;
        end

        // A held miss whose probe answer a fence outdated now takes a slot, unless an equal
        // request that no record holds yet explains the send
        if (open_same <= slots_same && slots[HOLD].state == SLOT_RET && same_request(
                slots[HOLD], sent_req
            )) begin
          note_fallback();
          slots[HOLD].state = SLOT_IDLE;
          slots_same--;
        end else begin
          foreach (fallen[i]) begin
            if (same_request(fallen[i], sent_req)) begin
              fallen.delete(i);
              break;
            end
          end
        end
        if (open_same <= slots_same)
          fail($sformatf("miss vpn %h matches no open request", m_miss_vpn));
      end
    end
    slot.ret = translate(m_miss_vpn, m_miss_access, m_miss_priv, m_miss_virt, carried);
    slot.epoch = slice_epoch;
    slot.frozen = 0;
    if (m_miss_nofill) slot.ret.fill = force_fill_nofill && slot.ret.fill;
    if (drop_fills && rnd() % 16 == 0) slot.ret.fill = 0;
    if (m_miss_probe) begin
      slot.absent = !probe_answerable(slot.ret, m_miss_nofill, urange(1, 100) <= probe_hit_percent);
      if (slot.absent) slot.ret = '0;
    end
    slots[k]   = slot;
    item.slot  = k;
    item.slice = s;
    item.due   = cyc + 64'(urange(latency_min, latency_max));
    schedule.push_back(item);
  endfunction

  // Fence seen by the L1
  function automatic void record_fence();
    fence_t f;
    f.kind = fence_type;
    f.vpn = fence_vpn;
    f.addr_all = fence_addr_all;
    f.range = fence_range;
    f.asid = fence_asid;
    f.asid_all = fence_asid_all;
    f.vmid = fence_vmid;
    f.vmid_all = fence_vmid_all;
    f.at = cyc;
    fences_seen++;
    fence_epoch++;
    f.index = fence_epoch;
    fence_log.push_back(f);
    foreach (shadow[i]) begin
      if (shadow[i].removed == NEVER && fence_covers(f, shadow[i])) shadow[i].removed = cyc;
    end
  endfunction

  // Monitor: every check runs on the values of the cycle that just ended
  always @(posedge clk) begin
    if (previous_rst && !rst) reset_end = cyc;
    previous_rst = rst;
    if (!rst) starve_at[cyc] = fence_starve;
    if (rst) begin
      if (s_req_ready || m_rsp_valid || m_miss_valid || fence_ack || fence_starve ||
          event_lookup || event_hit) begin
        fail("output active during reset");
      end
      clear_state();
    end else begin
      // Misses open in the cycle before, the answers of this cycle's responses included
      open_misses = 0;
      foreach (requests[t]) if (requests[t].open && !requests[t].local_expected) open_misses++;
      if (previous_accept && requests[previous_tag].open) open_misses--;
      if (m_rsp_valid) check_response();
      if (previous_accept) begin
        if (requests[previous_tag].open) begin
          if (requests[previous_tag].local_expected) fail("local answer missing");
          else misses++;
        end
        if (event_lookup != !requests[previous_tag].local_expected) fail("event_lookup wrong");
        if (event_hit != (!requests[previous_tag].local_expected &&
                          !requests[previous_tag].open)) begin
          fail("event_hit wrong");
        end
      end else if (event_lookup || event_hit) begin
        fail("event without a lookup");
      end
      previous_accept = s_req_valid && s_req_ready;
      if (previous_accept) begin
        previous_tag = int'(s_req_tag);
        if (requests[previous_tag].open)
          fail($sformatf("tag %0d accepted while open", previous_tag));
        requests[previous_tag].open = 1;
        requests[previous_tag].va = s_req_va;
        requests[previous_tag].access = s_req_access;
        requests[previous_tag].priv = s_req_priv;
        requests[previous_tag].virt = s_req_virt;
        requests[previous_tag].ctx = ctx;
        requests[previous_tag].accepted = cyc;
        requests[previous_tag].local_expected = local_answer(
            s_req_va, s_req_priv, s_req_virt, ctx, HYP_EN != 0, requests[previous_tag].local_rsp);
        tag_reserved[previous_tag] = 0;
        accepted_now = 1;
      end
      if (m_miss_valid) check_miss();
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (s_ret_valid[s] && s_ret_probe[s]) begin
          // An absent probe answer leaves the held miss to take a slot
          if (slots[HOLD].state != SLOT_OUT) fail("probe answer with no probe out");
          slots[HOLD].state = s_ret_absent[s] ? SLOT_IDLE : SLOT_RET;
          slots[HOLD].returned = cyc;
          if (s_ret_absent[s]) probe_absents++;
          else probe_hits++;
        end else if (s_ret_valid[s]) begin
          slots[s_ret_slot[s*2+:2]].state = SLOT_RET;
          slots[s_ret_slot[s*2+:2]].returned = cyc;
          last_return_at = cyc;
        end
      end
      if (fence_ack != previous_fence) fail("fence_ack does not follow fence_valid");
      previous_fence = fence_valid;
      if (fence_valid) record_fence();
      for (int i = credit_returns.size() - 1; i >= 0; i--) begin
        if (credit_returns[i] <= cyc && cyc >= credit_block_until[credit_return_slice[i]]) begin
          credit_count[credit_return_slice[i]]++;
          credit_returns.delete(i);
          credit_return_slice.delete(i);
        end
      end
      starve_log.push_back(fence_starve);
      if (cyc % 256 == 0) shadow_prune();
    end
    previous_ctx = ctx;
    cyc = cyc + 1;
  end

  // Count fills whose victim entry the fence of the same cycle clears
  always @(posedge clk) begin
    if (!rst && dut.fill_valid && fence_valid &&
        ((dut.array.victim & dut.array.fence_hit & dut.array.valid_reg) != '0)) begin
      victim_fenced++;
    end
  end

  // Find a free tag
  function automatic int free_tag();
    for (int t = 0; t < TAGS; t++) begin
      if (!requests[t].open && !tag_reserved[t]) return t;
    end
    return -1;
  endfunction

  // Slice model: a fence enters the slices some cycles before the L1 applies it, and the slices
  // count it then. An unanswered miss takes the new count as its epoch when the fence does not
  // cover it, because its walk is still running. A covering fence either has the answer taken again
  // after it, as a slice replays a marked walk, or leaves the answer older than the fence, as for
  // an answer already on its way. An answer is never held back more than eight fences, which a
  // slice's return path cannot do.
  function automatic void enter_fences();
    int ahead = 0;
    bit retake;
    foreach (fence_queue[i]) if (fence_queue[i].entered) ahead++;
    foreach (fence_queue[i]) begin
      if (fence_queue[i].entered) continue;
      if (ahead >= STREAM_MAX || fence_queue[i].at > cyc + 64'(fence_lead)) break;
      fence_queue[i].entered = 1;
      ahead++;
      slice_epoch++;
      foreach (slots[k]) begin
        if (slots[k].state != SLOT_OUT) continue;
        if (fence_covers_miss(fence_queue[i], slots[k].virt, slots[k].ctx)) begin
          retake = urange(1, 100) <= retake_percent;
          slots[k].frozen = slots[k].frozen || !retake;
        end else begin
          retake = 0;
        end
        if (slots[k].frozen && (slice_epoch - slots[k].epoch >= STREAM_MAX)) retake = 1;
        if (retake && k == HOLD && slots[k].absent) begin
          retake = 0;
        end else if (retake) begin
          slots[k].ret =
              translate(slots[k].vpn, slots[k].access, slots[k].priv, slots[k].virt, slots[k].ctx);
          if (slots[k].nofill) slots[k].ret.fill = force_fill_nofill && slots[k].ret.fill;
          if (k == HOLD && !probe_answerable(slots[k].ret, slots[k].nofill, 1)) begin
            slots[k].absent = 1;
            slots[k].ret = '0;
          end
          slots[k].frozen = 0;
          retakes++;
          foreach (schedule[j]) begin
            if (schedule[j].slot == k && schedule[j].due <= cyc) schedule[j].due = cyc + 1;
          end
        end
        if (!slots[k].frozen) slots[k].epoch = slice_epoch;
      end
    end
  endfunction

  // Driver: inputs change at the falling edge
  always @(negedge clk) begin
    int tag;
    int pick;
    if (accepted_now) begin
      presenting   = 0;
      accepted_now = 0;
    end
    if (reset_pending > 0) begin
      rst = 1;
      reset_pending--;
      presenting = 0;
      foreach (tag_reserved[t]) tag_reserved[t] = 0;
      s_req_valid = 1;
      s_req_tag   = 0;
    end else begin
      rst = 0;
      if (!presenting) begin
        s_req_valid = 0;
        if (drive_queue.size() > 0) begin
          if (drive_queue[0].gap > 0) begin
            drive_queue[0].gap--;
          end else if (!drive_queue[0].is_request) begin
            ctx = drive_queue[0].ctx;
            void'(drive_queue.pop_front());
          end else begin
            tag = free_tag();
            if (tag >= 0) begin
              current = drive_queue.pop_front();
              presenting = 1;
              tag_reserved[tag] = 1;
              s_req_tag = tag[TAG_W-1:0];
              s_req_va = current.va;
              s_req_access = current.access;
              s_req_priv = current.priv;
              s_req_virt = current.virt;
              ctx = current.ctx;
            end
          end
        end
      end
      s_req_valid = presenting;
    end

    // Credits
    for (int s = 0; s < NUM_SLICES; s++) begin
      m_miss_credit[s] = credit_count[s] > 0 && !credit_block[s] && !rst;
    end

    // Run queued fences through the slices ahead of the L1, at most eight ahead
    if (!rst) enter_fences();

    // Returns, one per slice per cycle, oldest due first
    s_ret_valid  = '0;
    s_ret_probe  = '0;
    s_ret_absent = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      pick = -1;
      if (!slice_hold[s] && !rst) begin
        foreach (schedule[i]) begin
          if (schedule[i].slice == s && schedule[i].due <= cyc &&
              !(park_slots && schedule[i].slot != HOLD && !release_slot[schedule[i].slot]) &&
              (pick < 0 || schedule[i].due < schedule[pick].due)) begin
            pick = i;
          end
        end
      end
      if (pick >= 0) begin
        s_ret_valid[s] = 1;
        s_ret_slot[s*2+:2] = 2'(schedule[pick].slot);
        s_ret_fault[s*2+:2] = slots[schedule[pick].slot].ret.fault;
        s_ret_ppn[s*44+:44] = slots[schedule[pick].slot].ret.ppn;
        s_ret_size[s*3+:3] = slots[schedule[pick].slot].ret.size;
        s_ret_pbmt[s*2+:2] = slots[schedule[pick].slot].ret.pbmt;
        s_ret_gpa[s*`DZ_GPA_W+:`DZ_GPA_W] = slots[schedule[pick].slot].ret.gpa;
        s_ret_implicit[s] = slots[schedule[pick].slot].ret.implicit;
        s_ret_fill[s] = slots[schedule[pick].slot].ret.fill;
        s_ret_global[s] = slots[schedule[pick].slot].ret.global_page;
        s_ret_perm[s*5+:5] = slots[schedule[pick].slot].ret.perm;
        s_ret_gperm[s*4+:4] = slots[schedule[pick].slot].ret.gperm;
        s_ret_s1_size[s*3+:3] = slots[schedule[pick].slot].ret.s1_size;
        s_ret_epoch[s*5+:5] = 5'(slots[schedule[pick].slot].epoch);

        // A probe answer names no slot, and an absent one carries nothing
        if (schedule[pick].slot == HOLD) begin
          s_ret_probe[s] = 1;
          s_ret_slot[s*2+:2] = 2'(rnd());
          if (slots[HOLD].absent) begin
            s_ret_absent[s] = 1;
            s_ret_epoch[s*5+:5] = '0;
          end
        end
        schedule.delete(pick);
      end else begin
        s_ret_slot[s*2+:2]  = 2'(rnd());
        s_ret_epoch[s*5+:5] = 5'(rnd());
      end
    end

    // Fences
    fence_valid = 0;
    if (fence_queue.size() > 0 && fence_queue[0].at <= cyc && !rst) begin
      fence_valid = 1;
      fence_type = fence_queue[0].kind;
      fence_vpn = fence_queue[0].vpn;
      fence_addr_all = fence_queue[0].addr_all;
      fence_range = fence_queue[0].range;
      fence_asid = fence_queue[0].asid;
      fence_asid_all = fence_queue[0].asid_all;
      fence_vmid = fence_queue[0].vmid;
      fence_vmid_all = fence_queue[0].vmid_all;
      void'(fence_queue.pop_front());
    end
  end

  // Stimulus helpers
  function automatic ctx_t context_v0(bit [3:0] mode, bit [15:0] asid);
    return make_ctx(
        make_atp(
            mode, asid, 44'h100 + 44'(asid)
        ),
        64'h0,
        64'h0,
        rnd() % 2 == 0,
        rnd() % 4 == 0,
        0,
        0
    );
  endfunction

  function automatic ctx_t context_v1(bit [3:0] vmode, bit [15:0] asid, bit [3:0] hmode,
                                      bit [13:0] vmid);
    return make_ctx(
        make_atp(
            `DZ_MODE_SV48, 16'h1, 44'h101
        ),
        make_atp(
            vmode, asid, 44'h200
        ),
        make_atp(
            hmode, {2'b0, vmid}, 44'h300
        ),
        rnd() % 2 == 0,
        rnd() % 4 == 0,
        rnd() % 2 == 0,
        rnd() % 4 == 0
    );
  endfunction

  function automatic void push_request(bit [63:0] va, bit [1:0] access, bit [1:0] priv, bit virt,
                                       ctx_t c, int gap);
    item_t item;
    item.is_request = 1;
    item.va = va;
    item.access = access;
    item.priv = priv;
    item.virt = virt;
    item.ctx = c;
    item.gap = gap;
    drive_queue.push_back(item);
  endfunction

  function automatic void push_context(ctx_t c, int gap);
    item_t item = '{default: 0};
    item.ctx = c;
    item.gap = gap;
    drive_queue.push_back(item);
  endfunction

  function automatic fence_t fence_all(longint at);
    fence_t f = '{default: 0};
    f.kind = `DZ_FENCE_SFENCE;
    f.addr_all = 1;
    f.asid_all = 1;
    f.range = 1;
    f.at = at;
    return f;
  endfunction

  // Fence that covers one address of a request's address space
  function automatic fence_t fence_for(bit [63:0] va, bit virt, ctx_t c, bit wide, longint at);
    fence_t f = '{default: 0};
    bit global_region = va[58:34] == 0 && va[33:30] == 4'hF;
    f.vpn = va[58:12];
    f.range = 5'(urange(0, 3));
    f.addr_all = wide;
    f.at = at;
    if (!virt) begin
      f.kind = `DZ_FENCE_SFENCE;
      f.asid = asid_of(satp_of(c));
      f.asid_all = global_region || rnd() % 8 == 0;
    end else if (first_stage_bare(virt, c)) begin
      f.kind = `DZ_FENCE_HGVMA;
      f.vmid = vmid_of(hgatp_of(c));
      f.vmid_all = rnd() % 8 == 0;
    end else begin
      f.kind = `DZ_FENCE_HVVMA;
      f.asid = asid_of(vsatp_of(c));
      f.asid_all = global_region || rnd() % 8 == 0;
      f.vmid = vmid_of(hgatp_of(c));
    end
    return f;
  endfunction

  // Find a page that translates for an access, away from used pages
  function automatic bit [63:0] find_page(bit virt, ctx_t c, bit [1:0] access, bit [1:0] priv,
                                          int size, bit [`DZ_VPN_W-1:0] avoid[$]);
    bit [`DZ_VPN_W-1:0] vpn;
    bit [63:0] r;
    ret_t ret;
    bit clash;
    ret_t other;
    for (int tries = 0; tries < 20000; tries++) begin
      r   = rnd();
      vpn = {25'h0, r[21:0]};
      ret = translate(vpn, access, priv, virt, c);
      if (ret.fault != `DZ_FAULT_NONE || (size >= 0 && 32'(ret.size) != size) ||
          (size >= 0 && 32'(ret.s1_size) != size))
        continue;
      clash = 0;
      foreach (avoid[i]) begin
        other = translate(avoid[i], access, priv, virt, c);
        if (page_holds(
                avoid[i], `DZ_SIZE_2M, vpn
            ) || (page_holds(
                avoid[i], `DZ_SIZE_1G, vpn
            ) && (ret.s1_size == `DZ_SIZE_1G || other.s1_size == `DZ_SIZE_1G))) begin
          clash = 1;
        end
      end
      if (!clash) return {5'h0, vpn, r[43:32]};
    end
    fail("no page found");
    return 0;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    bit busy = 1;
    while (busy && waited < limit) begin
      @(posedge clk);
      waited++;
      busy = drive_queue.size() > 0 || presenting || fence_queue.size() > 0 || schedule.size() > 0;
      foreach (requests[t]) if (requests[t].open) busy = 1;
      foreach (slots[k]) if (slots[k].state != SLOT_IDLE) busy = 1;
      if (fallen.size() > 0) busy = 1;
    end
    if (busy) fail($sformatf("not idle after %0d cycles", limit));
    wait_cycles(2);
  endtask

  task automatic wait_sends(longint count, int limit);
    int waited = 0;
    while (sends < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (sends < count) fail($sformatf("only %0d of %0d misses sent", sends, count));
    wait_cycles(1);
  endtask

  task automatic reset_dut(int cycles);
    reset_pending = cycles;
    wait_cycles(cycles + 1);
    fence_log.delete();
  endtask

  task automatic defaults();
    for (int s = 0; s < NUM_SLICES; s++) begin
      credit_block[s] = 0;
      credit_block_until[s] = 0;
      slice_hold[s] = 0;
    end
    latency_min = 2;
    latency_max = 12;
    force_fill_nofill = 0;
    drop_fills = 0;
    fence_lead = 3;
    retake_percent = 0;
    probe_hit_percent = 50;
    park_slots = 0;
    foreach (release_slot[k]) release_slot[k] = 0;
  endtask

  task automatic hold_all(bit value);
    for (int s = 0; s < NUM_SLICES; s++) slice_hold[s] = value;
  endtask

  function automatic int slot_of_vpn(bit [`DZ_VPN_W-1:0] vpn);
    foreach (slots[k]) if (slots[k].state != SLOT_IDLE && slots[k].vpn == vpn) return k;
    return -1;
  endfunction

  function automatic void set_due(int slot, longint due);
    foreach (schedule[i]) if (schedule[i].slot == slot) schedule[i].due = due;
  endfunction

  function automatic int log_find(int tag, int from);
    for (int i = response_log.size() - 1; i >= from; i--) begin
      if (response_log[i].tag == tag) return i;
    end
    return -1;
  endfunction

  function automatic longint last_fence_at();
    return fence_log.size() > 0 ? fence_log[fence_log.size()-1].at : -1;
  endfunction

  `include "l1_tlb_tests.svh"

endmodule
