// L2 slice testbench

`include "dz_defs.vh"

module tb_l2_slice;
  import dz_bfm_pkg::*;
  import dz_tb_mem_pkg::*;
  import dz_ref_pkg::*;

  localparam int NUM_SLICES = 4;
  localparam int SLICE_ID = 0;
  localparam int MSHRS = 16;
  localparam int SETS = 256;
  localparam longint unsigned WATCHDOG = 2_000_000;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now = cycle + 1;
  end

  // Slice ports
  logic                         req_valid;
  wire                          req_ready;
  logic [         `DZ_PORT_W:0] req_entry;
  logic [       `DZ_PORT_W-1:0] req_port;
  logic [       `DZ_SLOT_W-1:0] req_slot;
  logic [        `DZ_VPN_W-1:0] req_vpn;
  logic [        `DZ_ACC_W-1:0] req_access;
  logic [       `DZ_PRIV_W-1:0] req_priv;
  logic                         req_virt;
  logic [       `DZ_SNAP_W-1:0] req_ctx;
  logic                         req_nofill;
  logic [      `DZ_EPOCH_W-1:0] req_epoch;
  logic                         req_probe;
  wire                          release_valid;
  wire  [         `DZ_PORT_W:0] release_entry;
  wire                          retry_valid;
  wire  [         `DZ_PORT_W:0] retry_entry;
  wire                          mshr_freed;
  wire                          ret_valid;
  wire  [       `DZ_PORT_W-1:0] ret_port;
  wire  [       `DZ_SLOT_W-1:0] ret_slot;
  wire  [      `DZ_FAULT_W-1:0] ret_fault;
  wire  [        `DZ_PPN_W-1:0] ret_ppn;
  wire  [       `DZ_SIZE_W-1:0] ret_size;
  wire  [       `DZ_PBMT_W-1:0] ret_pbmt;
  wire  [        `DZ_GPA_W-1:0] ret_gpa;
  wire                          ret_implicit;
  wire                          ret_fill;
  wire                          ret_global;
  wire  [       `DZ_PERM_W-1:0] ret_perm;
  wire  [      `DZ_GPERM_W-1:0] ret_gperm;
  wire  [       `DZ_SIZE_W-1:0] ret_s1_size;
  wire  [      `DZ_EPOCH_W-1:0] ret_epoch;
  wire                          ret_probe;
  wire                          ret_absent;
  logic                         fence_valid;
  logic [ `DZ_FENCE_TYPE_W-1:0] fence_type;
  logic [        `DZ_VPN_W-1:0] fence_vpn;
  logic                         fence_addr_all;
  logic [`DZ_FENCE_RANGE_W-1:0] fence_range;
  logic [       `DZ_ASID_W-1:0] fence_asid;
  logic                         fence_asid_all;
  logic [       `DZ_VMID_W-1:0] fence_vmid;
  logic                         fence_vmid_all;
  wire                          fence_ack;
  wire                          fence_settle;
  wire                          fence_starve;

  wire                          awvalid;
  wire                          awready;
  wire  [     `DZ_AXI_ID_W-1:0] awid;
  wire  [         `DZ_PA_W-1:0] awaddr;
  wire  [                  7:0] awlen;
  wire  [                  2:0] awsize;
  wire  [                  1:0] awburst;
  wire  [                  3:0] awcache;
  wire  [                  2:0] awprot;
  wire  [                  5:0] awatop;
  wire                          wvalid;
  wire                          wready;
  wire  [   `DZ_AXI_DATA_W-1:0] wdata;
  wire  [ `DZ_AXI_DATA_W/8-1:0] wstrb;
  wire                          wlast;
  wire                          bvalid;
  wire                          bready;
  wire  [     `DZ_AXI_ID_W-1:0] bid;
  wire  [                  1:0] bresp;
  wire                          arvalid;
  wire                          arready;
  wire  [     `DZ_AXI_ID_W-1:0] arid;
  wire  [         `DZ_PA_W-1:0] araddr;
  wire  [                  7:0] arlen;
  wire  [                  2:0] arsize;
  wire  [                  1:0] arburst;
  wire  [                  3:0] arcache;
  wire  [                  2:0] arprot;
  wire                          rvalid;
  wire                          rready;
  wire  [     `DZ_AXI_ID_W-1:0] rid;
  wire  [   `DZ_AXI_DATA_W-1:0] rdata;
  wire  [                  1:0] rresp;
  wire                          rlast;

  wire                          event_walk;
  wire                          event_pte_read;
  wire                          event_ad_retry;
  wire                          event_sweep;
  wire                          event_parity;
  wire  [                  2:0] event_way_errors;
  wire  [                  7:0] event_parity_set;
  wire  [                  1:0] event_parity_way;
  wire                          sweep_active;

  dz_l2_slice #(
      .SLICE_ID  (SLICE_ID),
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .s_req_valid     (req_valid),
      .s_req_ready     (req_ready),
      .s_req_entry     (req_entry),
      .s_req_port      (req_port),
      .s_req_slot      (req_slot),
      .s_req_vpn       (req_vpn),
      .s_req_access    (req_access),
      .s_req_priv      (req_priv),
      .s_req_virt      (req_virt),
      .s_req_ctx       (req_ctx),
      .s_req_nofill    (req_nofill),
      .s_req_epoch     (req_epoch),
      .s_req_probe     (req_probe),
      .s_release_valid (release_valid),
      .s_release_entry (release_entry),
      .s_retry_valid   (retry_valid),
      .s_retry_entry   (retry_entry),
      .s_mshr_freed    (mshr_freed),
      .m_ret_valid     (ret_valid),
      .m_ret_port      (ret_port),
      .m_ret_slot      (ret_slot),
      .m_ret_fault     (ret_fault),
      .m_ret_ppn       (ret_ppn),
      .m_ret_size      (ret_size),
      .m_ret_pbmt      (ret_pbmt),
      .m_ret_gpa       (ret_gpa),
      .m_ret_implicit  (ret_implicit),
      .m_ret_fill      (ret_fill),
      .m_ret_global    (ret_global),
      .m_ret_perm      (ret_perm),
      .m_ret_gperm     (ret_gperm),
      .m_ret_s1_size   (ret_s1_size),
      .m_ret_epoch     (ret_epoch),
      .m_ret_probe     (ret_probe),
      .m_ret_absent    (ret_absent),
      .s_fence_valid   (fence_valid),
      .s_fence_type    (fence_type),
      .s_fence_vpn     (fence_vpn),
      .s_fence_addr_all(fence_addr_all),
      .s_fence_range   (fence_range),
      .s_fence_asid    (fence_asid),
      .s_fence_asid_all(fence_asid_all),
      .s_fence_vmid    (fence_vmid),
      .s_fence_vmid_all(fence_vmid_all),
      .s_fence_ack     (fence_ack),
      .s_fence_settle  (fence_settle),
      .fence_starve    (fence_starve),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awatop    (awatop),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_bid       (bid),
      .m_axi_bresp     (bresp),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready),
      .m_axi_rid       (rid),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .event_walk      (event_walk),
      .event_pte_read  (event_pte_read),
      .event_ad_retry  (event_ad_retry),
      .event_sweep     (event_sweep),
      .event_parity    (event_parity),
      .event_way_errors(event_way_errors),
      .event_parity_set(event_parity_set),
      .event_parity_way(event_parity_way),
      .sweep_active    (sweep_active)
  );

  dz_axi_mem_bfm #(
      .SLICE(SLICE_ID)
  ) u_mem (
      .clk    (clk),
      .rst    (rst),
      .cycle  (cycle),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .awatop (awatop),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // Superpage array alone, for pages the walker of this testbench does not make
  localparam int SP_ENTRIES = 8;
  logic                        sp_key_virt = 1'b0;
  logic [       `DZ_VPN_W-1:0] sp_key_vpn = '0;
  logic [      `DZ_ASID_W-1:0] sp_key_asid = '0;
  logic [      `DZ_VMID_W-1:0] sp_key_vmid = '0;
  logic                        sp_key_s1bare = 1'b0;
  logic [    `DZ_DOMAIN_W-1:0] sp_key_domain = '0;
  logic                        sp_fill_valid = 1'b0;
  logic [       `DZ_PPN_W-1:0] sp_fill_ppn = '0;
  logic [      `DZ_SIZE_W-1:0] sp_fill_size = '0;
  logic                        sp_fill_global = 1'b0;
  logic [      `DZ_SIZE_W-1:0] sp_fill_s1_size = '0;
  logic                        sp_fence_valid = 1'b0;
  logic [`DZ_FENCE_TYPE_W-1:0] sp_fence_type = '0;
  logic                        sp_fence_addr_all = 1'b0;
  logic [       `DZ_VPN_W-1:4] sp_fence_first = '0;
  logic [       `DZ_VPN_W-1:4] sp_fence_last = '0;
  logic [      `DZ_ASID_W-1:0] sp_fence_asid = '0;
  logic                        sp_fence_asid_all = 1'b0;
  logic [      `DZ_VMID_W-1:0] sp_fence_vmid = '0;
  logic                        sp_fence_vmid_all = 1'b0;
  wire                         sp_look_hit;
  wire                         sp_look_allowed;
  wire  [       `DZ_PPN_W-1:0] sp_look_ppn;
  wire  [      `DZ_SIZE_W-1:0] sp_look_size;
  wire  [      `DZ_PBMT_W-1:0] sp_look_pbmt;
  wire                         sp_look_global;
  wire  [      `DZ_PERM_W-1:0] sp_look_perm;
  wire  [     `DZ_GPERM_W-1:0] sp_look_gperm;
  wire  [      `DZ_SIZE_W-1:0] sp_look_s1_size;

  dz_sp_array #(
      .ENTRIES(SP_ENTRIES),
      .INDEX_W(3)
  ) sp_dut (
      .clk              (clk),
      .rst              (rst),
      .key_vpn          (sp_key_vpn),
      .key_virt         (sp_key_virt),
      .key_asid         (sp_key_asid),
      .key_vmid         (sp_key_vmid),
      .key_s1bare       (sp_key_s1bare),
      .key_domain       (sp_key_domain),
      .access           (`DZ_ACC_LOAD),
      .priv             (`DZ_PRIV_S),
      .s1_sum           (1'b0),
      .s1_mxr           (1'b0),
      .g_mxr            (1'b0),
      .look_hit         (sp_look_hit),
      .look_allowed     (sp_look_allowed),
      .look_ppn         (sp_look_ppn),
      .look_size        (sp_look_size),
      .look_pbmt        (sp_look_pbmt),
      .look_global      (sp_look_global),
      .look_perm        (sp_look_perm),
      .look_gperm       (sp_look_gperm),
      .look_s1_size     (sp_look_s1_size),
      .fill_valid       (sp_fill_valid),
      .fill_ppn         (sp_fill_ppn),
      .fill_size        (sp_fill_size),
      .fill_pbmt        (`DZ_PBMT_PMA),
      .fill_global      (sp_fill_global),
      .fill_perm        (5'b10111),
      .fill_gperm       (4'b1111),
      .fill_s1_size     (sp_fill_s1_size),
      .fence_valid      (sp_fence_valid),
      .fence_type       (sp_fence_type),
      .fence_addr_all   (sp_fence_addr_all),
      .fence_block_first(sp_fence_first),
      .fence_block_last (sp_fence_last),
      .fence_asid       (sp_fence_asid),
      .fence_asid_all   (sp_fence_asid_all),
      .fence_vmid       (sp_fence_vmid),
      .fence_vmid_all   (sp_fence_vmid_all)
  );

  // Fence history alone, for completions of 256 TiB leaves
  logic                        hist_enter_valid = 1'b0;
  logic [`DZ_FENCE_TYPE_W-1:0] hist_enter_type = '0;
  logic [      `DZ_ASID_W-1:0] hist_enter_asid = '0;
  logic                        hist_enter_asid_all = 1'b0;
  logic [       `DZ_VPN_W-1:4] hist_enter_first = '0;
  logic [       `DZ_VPN_W-1:4] hist_enter_last = '0;
  logic [       `DZ_VPN_W-1:4] hist_leaf_block = '0;
  logic [      `DZ_SIZE_W-1:0] hist_leaf_size = '0;
  logic                        hist_leaf_global = 1'b0;
  wire                         hist_leaf_stale;
  wire  [                 2:0] hist_miss_age;
  wire                         hist_miss_stale;
  wire  [                 3:0] hist_miss_cover;

  dz_fence_history #(
      .NUM_CORES(8),
      .DEPTH    (4),
      .AGE_W    (3)
  ) hist_dut (
      .clk             (clk),
      .rst             (rst),
      .s_enter_valid   (hist_enter_valid),
      .s_enter_type    (hist_enter_type),
      .s_enter_asid    (hist_enter_asid),
      .s_enter_asid_all(hist_enter_asid_all),
      .s_enter_vmid    ('0),
      .s_enter_vmid_all(1'b0),
      .s_enter_addr_all(1'b0),
      .s_enter_first   (hist_enter_first),
      .s_enter_last    (hist_enter_last),
      .s_req_valid     (1'b0),
      .s_req_take      (1'b0),
      .s_req_entry     ('0),
      .s_release_valid (1'b0),
      .s_release_entry ('0),
      .count           ('0),
      .miss_entry      ('0),
      .miss_epoch      ('0),
      .miss_virt       (1'b0),
      .miss_asid       ('0),
      .miss_vmid       ('0),
      .miss_age        (hist_miss_age),
      .miss_stale      (hist_miss_stale),
      .miss_cover      (hist_miss_cover),
      .leaf_block      (hist_leaf_block),
      .leaf_size       (hist_leaf_size),
      .leaf_global     (hist_leaf_global),
      .leaf_cover      (4'b0001),
      .leaf_stale      (hist_leaf_stale)
  );

  // Scoreboard state
  typedef struct {
    int port;
    int slot;
    ref_req_t req;
    ref_ctx_t ctx;
    int domain;
    bit nofill;
    int epoch;
    longint unsigned issue_cycle;
    longint unsigned accept_cycle;
    longint unsigned answer_cycle;
    int retries;
    bit answered;
    int fault;
    longint unsigned ppn;
    int size;
    bit fill;
    bit global_map;
    int gperm;
    int answer_epoch;
    bit probe;
    bit absent;
  } treq_t;

  typedef struct {
    ref_fence_t fence;
    longint unsigned arrive_cycle;
    longint unsigned ack_cycle;
  } tfence_t;

  ref_build_t build = '{hyp_en: 1'b1, svadu_en: 1'b1, svnapot_en: 1'b1};
  treq_t reqs_all[int];
  int next_id = 0;
  int send_q[$];
  int retry_q[$];
  int live[int];
  int probe_live[int];
  int taken_q[$];
  tfence_t fences_all[$];
  int fences_acked = 0;
  longint unsigned edit_marks[$];
  int passed = 0;
  int failed = 0;
  int ar_count = 0;
  int walk_count = 0;
  int retry_count = 0;
  int parity_count = 0;
  int parity_way_count = 0;
  int merge_count = 0;
  int dropped_count = 0;
  int present_gap_pct = 0;
  int cur_id = -1;
  bit slot_busy[64];
  int entry_owner[64];
  int timed_q[$];
  int timed_due = 0;
  longint unsigned first_accept[int];
  longint unsigned alloc_at[int];
  string test_name = "";

  // Stop after this many failed checks, because a broken slice that hangs every drain would
  // otherwise run for far longer than its failures need
  localparam int FAIL_LIMIT = 100;

  function automatic void pass_check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] %s: FAIL %s", cycle, test_name, what);
      if (failed == FAIL_LIMIT) begin
        $display("tb_l2_slice: %0d passed, %0d failed", passed + checks_passed,
                 failed + checks_failed);
        $fatal(1, "tb_l2_slice: stopped after %0d failed checks", FAIL_LIMIT);
      end
    end
  endfunction

  // Snapshot a miss carries: the stage-1 register of its V, and the G stage at V=1 only
  function automatic logic [`DZ_SNAP_W-1:0] snapshot_bits(ref_ctx_t c, bit virt, int domain);
    logic [`DZ_SNAP_W-1:0] bits = '0;
    bits[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO] = virt ? c.vsatp : c.satp;
    if (virt) begin
      bits[`DZ_SNAP_G_ROOT_HI:`DZ_SNAP_G_ROOT_LO] = c.hgatp[43:2];
      bits[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO] = c.hgatp[57:44];
      bits[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO] = c.hgatp[63:60];
      bits[`DZ_SNAP_G_MXR] = c.mxr;
      bits[`DZ_SNAP_G_ADUE] = c.madue;
      bits[`DZ_SNAP_G_PBMTE] = c.mpbmte;
    end
    bits[`DZ_SNAP_S1_SUM] = virt ? c.vsum : c.sum;
    bits[`DZ_SNAP_S1_MXR] = virt ? (c.vmxr | c.mxr) : c.mxr;
    bits[`DZ_SNAP_S1_ADUE] = virt ? c.hadue : c.madue;
    bits[`DZ_SNAP_S1_PBMTE] = virt ? c.hpbmte : c.mpbmte;
    bits[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO] = 3'(domain);
    return bits;
  endfunction

  function automatic ref_ctx_t make_ctx(longint unsigned satp, longint unsigned vsatp,
                                        longint unsigned hgatp);
    ref_ctx_t c;
    c.satp = satp;
    c.vsatp = vsatp;
    c.hgatp = hgatp;
    c.sum = 1'b0;
    c.mxr = 1'b0;
    c.vsum = 1'b0;
    c.vmxr = 1'b0;
    c.madue = 1'b1;
    c.mpbmte = 1'b1;
    c.hadue = 1'b1;
    c.hpbmte = 1'b1;
    return c;
  endfunction

  // Move a VA onto a page that hashes to this slice
  function automatic longint unsigned here(longint unsigned va);
    longint unsigned vpn = (va >> 12) & ((64'h1 << `DZ_VPN_W) - 1);
    longint unsigned low = ((vpn >> 10) ^ (vpn >> 12) ^ SLICE_ID) & 64'h3;
    return (va & ~64'h3000) | (low << 12);
  endfunction

  function automatic int set_of_va(longint unsigned va);
    return int'((va >> 14) & (SETS - 1));
  endfunction

  // Queue a request and return its id
  // The epoch, like an L1's, counts the fences whose phase 1 had completed when the miss was sent.
  // A probe is the port's held miss, so it carries slot 0 and leaves the slots alone.
  function automatic int send(int port, int slot, longint unsigned va, int access, int priv,
                              bit virt, ref_ctx_t c, int domain, bit nofill, int epoch = -1,
                              bit probe = 0);
    treq_t t;
    t.port = port;
    t.slot = slot;
    t.req.va = va;
    t.req.access = access;
    t.req.priv = priv;
    t.req.virt = virt;
    t.ctx = c;
    t.domain = domain;
    t.nofill = nofill;
    t.epoch = (epoch < 0) ? fences_acked : epoch;
    t.issue_cycle = cycle;
    t.accept_cycle = 0;
    t.answer_cycle = 0;
    t.retries = 0;
    t.answered = 1'b0;
    t.probe = probe;
    t.absent = 1'b0;
    if (probe) t.slot = 0;
    reqs_all[next_id] = t;
    if (!probe) slot_busy[port*4+slot] = 1'b1;
    send_q.push_back(next_id);
    next_id++;
    return next_id - 1;
  endfunction

  // Compare a response with the reference at the cycles where memory may have changed
  // The slice returns an explicit access's GPA without its page offset, which the L1 inserts.
  function automatic bit response_ok(int id, longint unsigned start, ref_rsp_t got,
                                     output ref_rsp_t expected);
    longint unsigned candidates[$];
    ref_trace trace = new();
    candidates.push_back(REF_NOW);
    candidates.push_back(start);
    foreach (edit_marks[i]) begin
      if (edit_marks[i] > start && edit_marks[i] <= cycle) candidates.push_back(edit_marks[i] - 1);
    end
    foreach (candidates[i]) begin
      ref_rsp_t exp = ref_translate(
          reqs_all[id].req, reqs_all[id].ctx, build, candidates[i], trace
      );
      if (i == 0) expected = exp;
      if (exp.fault == got.fault &&
          (exp.fault != FAULT_NONE || (exp.ppn == got.ppn && exp.size == got.size &&
                                       exp.pbmt == got.pbmt)) &&
          (exp.fault != FAULT_GUEST || (exp.implicit == got.implicit && (exp.implicit ?
              exp.gpa == got.gpa : (exp.gpa >> 12) == (got.gpa >> 12) && got.gpa[11:0] == 0))))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Start of the window for a translation: the last covering fence acknowledged
  function automatic longint unsigned window_start(int id);
    longint unsigned start = 0;
    ref_trace trace = new();
    void'(ref_translate(reqs_all[id].req, reqs_all[id].ctx, build, REF_NOW, trace));
    foreach (fences_all[i]) begin
      if (fences_all[i].ack_cycle != 0 && fences_all[i].ack_cycle < cycle && ref_fence_covers(
              fences_all[i].fence, reqs_all[id].req, reqs_all[id].ctx, build, trace
          ))
        start = fences_all[i].arrive_cycle;
    end
    return start;
  endfunction

  // Return 1 when a fence arrived since a cycle
  function automatic bit fence_since(longint unsigned start);
    foreach (fences_all[i]) if (fences_all[i].arrive_cycle >= start) return 1'b1;
    return 1'b0;
  endfunction

  // Ingress entry of a request: its port and the low bit of its slot
  function automatic int entry_of(int id);
    return reqs_all[id].port * 2 + (reqs_all[id].slot % 2);
  endfunction

  // Drive requests like the network: one presented, retried ones wait for a freed MSHR
  // A request holds its ingress entry from its first presentation to its release, so two
  // requests that share an entry are never in the slice together.
  always @(posedge clk) begin
    if (rst) begin
      req_valid <= 1'b0;
      cur_id = -1;
      foreach (entry_owner[i]) entry_owner[i] = -1;
    end else begin
      if (req_valid && req_ready) begin
        reqs_all[cur_id].accept_cycle = cycle;
        if (!first_accept.exists(cur_id)) first_accept[cur_id] = cycle;
        if (reqs_all[cur_id].probe) probe_live[reqs_all[cur_id].port] = cur_id;
        else live[reqs_all[cur_id].port*4+reqs_all[cur_id].slot] = cur_id;
        taken_q.push_back(cur_id);
        cur_id = -1;
      end
      if (mshr_freed) begin
        while (retry_q.size() > 0) send_q.push_front(retry_q.pop_back());
      end

      // Count walk completions taken into stage 1, each of which frees an MSHR a cycle later
      if (dut.u_pipe.s_done_valid && dut.u_pipe.s_done_ready && !dut.u_pipe.s_done_marked &&
          timed_q.size() > 0)
        timed_due++;
      if (timed_q.size() == 0) timed_due = 0;
      if (cur_id < 0 && (send_q.size() > 0 || timed_q.size() > 0) && $urandom_range(
              99
          ) >= present_gap_pct) begin
        treq_t t;
        int pick;
        bit timed;
        pick  = -1;
        timed = 1'b0;

        // Present a timed request for every completion seen, ahead of every other request
        if (timed_due > 0 && timed_q.size() > 0 && entry_owner[entry_of(timed_q[0])] < 0) begin
          cur_id = timed_q.pop_front();
          timed_due--;
          timed = 1'b1;
        end else begin
          foreach (send_q[i]) begin
            if (pick < 0 && (entry_owner[entry_of(
                    send_q[i]
                )] < 0 || entry_owner[entry_of(
                    send_q[i]
                )] == send_q[i]))
              pick = i;
          end
          if (pick >= 0) begin
            cur_id = send_q[pick];
            send_q.delete(pick);
          end
        end
        if (timed || pick >= 0) begin
          entry_owner[entry_of(cur_id)] = cur_id;
          t = reqs_all[cur_id];
          req_entry <= {t.port[`DZ_PORT_W-1:0], t.slot[0]};
          req_port <= t.port[`DZ_PORT_W-1:0];
          req_slot <= t.slot[`DZ_SLOT_W-1:0];
          req_vpn <= t.req.va[12+:`DZ_VPN_W];
          req_access <= t.req.access[`DZ_ACC_W-1:0];
          req_priv <= t.req.priv[`DZ_PRIV_W-1:0];
          req_virt <= t.req.virt;
          req_ctx <= snapshot_bits(t.ctx, t.req.virt, t.domain);
          req_nofill <= t.nofill;
          req_epoch <= t.epoch[`DZ_EPOCH_W-1:0];
          req_probe <= t.probe;
        end
      end
      req_valid <= cur_id >= 0;
    end
  end

  // Check a probe answer: a hit is judged like any answer, an absent one carries no translation
  function automatic void check_probe_answer();
    int id;
    ref_rsp_t got;
    ref_rsp_t expected;
    if (!probe_live.exists(int'(ret_port))) begin
      pass_check(1'b0, $sformatf("probe answer to port %0d with no probe live", ret_port));
      return;
    end
    id = probe_live[int'(ret_port)];
    probe_live.delete(int'(ret_port));
    reqs_all[id].answered = 1'b1;
    reqs_all[id].answer_cycle = cycle;
    reqs_all[id].absent = ret_absent;
    reqs_all[id].fault = int'(ret_fault);
    reqs_all[id].ppn = ret_ppn;
    reqs_all[id].size = int'(ret_size);
    reqs_all[id].fill = ret_fill;
    reqs_all[id].answer_epoch = int'(ret_epoch);
    pass_check(ret_epoch == `DZ_EPOCH_W'(fences_acked - int'(fence_ack)), $sformatf(
               "probe %0d answer epoch %0d after %0d fences acknowledged",
               id,
               ret_epoch,
               fences_acked - int'(fence_ack)
               ));
    pass_check(answer_latency(id) == 2, $sformatf(
               "probe %0d answered %0d cycles after it was taken", id, answer_latency(id)));
    if (ret_absent) begin
      pass_check(
          ret_fault == FAULT_NONE && !ret_fill && ret_ppn == 0 && ret_size == 0 &&
                     ret_pbmt == 0 && ret_gpa == 0 && !ret_implicit && !ret_global &&
                     ret_perm == 0 && ret_gperm == 0 && ret_s1_size == 0,
          $sformatf("absent probe %0d answer carries no translation", id));
      return;
    end
    got.fault = ret_fault;
    got.ppn = ret_ppn;
    got.size = ret_size;
    got.pbmt = ret_pbmt;
    got.gpa = ret_gpa;
    got.implicit = ret_implicit;
    pass_check(ret_fault == FAULT_NONE && ret_fill, $sformatf(
               "probe %0d hit answers a translation with fill", id));
    pass_check(response_ok(id, window_start(id), got, expected), $sformatf(
               "probe %0d va %h access %0d: got %s, expected %s",
               id,
               reqs_all[id].req.va,
               reqs_all[id].req.access,
               rsp_string(
                   got
               ),
               rsp_string(
                   expected
               )
               ));
  endfunction

  // Follow dispositions and responses
  always @(posedge clk) begin
    if (!rst) begin
      if (arvalid && arready) ar_count++;
      if (event_walk) walk_count++;
      if (event_parity) parity_count++;
      parity_way_count += int'(event_way_errors);
      if (dut.u_pipe.alloc_valid && dut.u_pipe.alloc_waiter) merge_count++;
      if (dut.u_pipe.alloc_valid && live.exists(
              int'(dut.u_pipe.alloc_port) * 4 + int'(dut.u_pipe.alloc_slot)
          )) begin
        alloc_at[live[int'(dut.u_pipe.alloc_port)*4+int'(dut.u_pipe.alloc_slot)]] = cycle;
      end
      if (fence_ack) begin
        fences_all[fences_acked].ack_cycle = cycle;
        fences_acked++;
      end
      if (release_valid || retry_valid) begin
        int id;
        if (taken_q.size() == 0) begin
          pass_check(1'b0, "disposition without a taken request");
        end else begin
          id = taken_q.pop_front();
          pass_check(
              (release_valid ? release_entry : retry_entry) ==
                         {reqs_all[id].port[`DZ_PORT_W-1:0], reqs_all[id].slot[0]},
              "disposition entry");
          pass_check(cycle - reqs_all[id].accept_cycle inside {2, 3}, "disposition timing");
          if (release_valid && entry_owner[entry_of(id)] == id) entry_owner[entry_of(id)] = -1;
          if (retry_valid && reqs_all[id].probe) begin
            pass_check(1'b0, $sformatf("probe %0d refused an MSHR", id));
          end else if (retry_valid) begin
            retry_count++;
            reqs_all[id].retries++;
            live.delete(reqs_all[id].port * 4 + reqs_all[id].slot);
            retry_q.push_back(id);
          end
        end
      end
      if (ret_valid && ret_probe) check_probe_answer();
      pass_check(!ret_absent || (ret_valid && ret_probe), "absent set only on a probe answer");
      if (ret_valid && !ret_probe) begin
        int key;
        key = int'(ret_port) * 4 + int'(ret_slot);
        if (!live.exists(key)) begin
          pass_check(1'b0, $sformatf(
                     "response to port %0d slot %0d with nothing live", ret_port, ret_slot));
        end else begin
          int id;
          ref_rsp_t got;
          ref_rsp_t expected;
          bit ok;
          id = live[key];
          live.delete(key);
          slot_busy[key] = 1'b0;
          reqs_all[id].answered = 1'b1;
          reqs_all[id].answer_cycle = cycle;
          reqs_all[id].fault = int'(ret_fault);
          reqs_all[id].ppn = ret_ppn;
          reqs_all[id].size = int'(ret_size);
          reqs_all[id].fill = ret_fill;
          reqs_all[id].global_map = ret_global;
          reqs_all[id].gperm = int'(ret_gperm);
          reqs_all[id].answer_epoch = int'(ret_epoch);

          // The answer counts every fence the slice acknowledged before it, and no other
          pass_check(ret_epoch == `DZ_EPOCH_W'(fences_acked - int'(fence_ack)), $sformatf(
                     "request %0d answer epoch %0d after %0d fences acknowledged",
                     id,
                     ret_epoch,
                     fences_acked - int'(fence_ack)
                     ));
          got.fault = ret_fault;
          got.ppn = ret_ppn;
          got.size = ret_size;
          got.pbmt = ret_pbmt;
          got.gpa = ret_gpa;
          got.implicit = ret_implicit;
          ok = response_ok(id, ret_fill ? window_start(id) : 0, got, expected);

          // A walk marked by a fence answers with whatever it has, and the L1 drops it
          if (!ret_fill && fence_since(reqs_all[id].accept_cycle)) begin
            ok = 1'b1;
            dropped_count++;
          end
          pass_check(ok, $sformatf(
                     "request %0d va %h access %0d priv %0d satp %h nofill %0d: got %s, expected %s",
                     id,
                     reqs_all[id].req.va,
                     reqs_all[id].req.access,
                     reqs_all[id].req.priv,
                     reqs_all[id].ctx.satp,
                     reqs_all[id].nofill,
                     rsp_string(
                         got
                     ),
                     rsp_string(
                         expected
                     )
                     ));
          if (reqs_all[id].nofill) pass_check(!ret_fill, "nofill response has fill set");
        end
      end
    end
  end

  // Fence descriptors, one a cycle from a queue
  tfence_t fence_q[$];

  function automatic void fence(int ftype, longint unsigned addr, bit addr_all, int pages, int asid,
                                bit asid_all, int vmid, bit vmid_all);
    tfence_t f;
    f.fence.ftype = ftype;
    f.fence.addr = addr;
    f.fence.addr_all = addr_all || pages > 16;
    f.fence.pages = pages;
    f.fence.asid = asid;
    f.fence.asid_all = asid_all;
    f.fence.vmid = vmid;
    f.fence.vmid_all = vmid_all;
    f.arrive_cycle = 0;
    f.ack_cycle = 0;
    fence_q.push_back(f);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      fence_valid <= 1'b0;
      fence_q.delete();
    end else if (fence_q.size() > 0) begin
      tfence_t f;
      f = fence_q.pop_front();
      f.arrive_cycle = cycle + 1;
      fences_all.push_back(f);
      fence_valid <= 1'b1;
      fence_type <= f.fence.ftype[`DZ_FENCE_TYPE_W-1:0];
      fence_vpn <= f.fence.addr[12+:`DZ_VPN_W];
      fence_addr_all <= f.fence.addr_all;
      fence_range <= (f.fence.pages > 16) ? 5'd16 : f.fence.pages[`DZ_FENCE_RANGE_W-1:0];
      fence_asid <= f.fence.asid[`DZ_ASID_W-1:0];
      fence_asid_all <= f.fence.asid_all;
      fence_vmid <= f.fence.vmid[`DZ_VMID_W-1:0];
      fence_vmid_all <= f.fence.vmid_all;
    end else begin
      fence_valid <= 1'b0;
    end
  end

  task automatic wait_fences();
    int guard = 0;
    while ((fence_q.size() > 0 || fences_acked < fences_all.size()) && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    pass_check(fences_acked == fences_all.size(), "fence acknowledged");
  endtask

  // Wait until every request is answered and the slice is idle
  task automatic drain(int limit = 50000);
    int guard = 0;
    while ((send_q.size() > 0 || retry_q.size() > 0 || live.size() > 0 ||
            probe_live.size() > 0 || cur_id >= 0 || taken_q.size() > 0) && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    pass_check(
        guard < limit, $sformatf(
        "drained (%0d queued, %0d retried, %0d live)", send_q.size(), retry_q.size(), live.size()));
    repeat (4) @(posedge clk);
    for (int i = 0; i < MSHRS; i++) begin
      pass_check(dut.u_miss.u_mshr.state_reg[i] == 0, $sformatf("MSHR %0d free", i));
    end
  endtask

  function automatic int answer_latency(int id);
    return int'(reqs_all[id].answer_cycle - reqs_all[id].accept_cycle);
  endfunction

  task automatic edit_pte(longint unsigned addr, longint unsigned value);
    mem_write(addr, value, cycle);
    edit_marks.push_back(cycle);
  endtask

  task automatic settle_memory();
    bfm_defaults();
  endtask

  task automatic do_reset();
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    send_q.delete();
    retry_q.delete();
    live.delete();
    probe_live.delete();
    taken_q.delete();
    fences_all.delete();
    fences_acked = 0;
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;
    foreach (entry_owner[i]) entry_owner[i] = -1;
    timed_q.delete();
    rst <= 1'b0;
    @(posedge clk);
  endtask

  `include "tests_sp_array.svh"
  `include "tests_l2_slice.svh"

  // Cycle watchdog
  initial begin
    while (cycle < WATCHDOG) @(posedge clk);
    $display("tb_l2_slice: watchdog expired in %s", test_name);
    $display("tb_l2_slice: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_l2_slice: hung");
  end

  initial begin
    int seed;
    string only;
    seed = 1;
    only = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", only));
    void'($urandom(seed));
    $display("tb_l2_slice: seed %0d", seed);
    bfm_defaults();
    mem_clear();
    req_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    run_tests(only);
    repeat (10) @(posedge clk);
    failed += checks_failed;
    $display("tb_l2_slice: %0d passed, %0d failed", passed + checks_passed, failed);
    if (failed != 0) $fatal(1, "tb_l2_slice: failures");
    $finish;
  end

endmodule
