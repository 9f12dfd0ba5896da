// Fence measurements on live state, included in tb_top

// Load shape
localparam int LIVE_ASID = 1;
localparam int LIVE_GUEST_ASID = 2;
localparam int LIVE_VMID = 5;
localparam int LIVE_PAGES_MAX = 384;
localparam int LIVE_COLD_PAGES = 4096;
localparam int LIVE_COLD_PCT = 5;
localparam int LIVE_PERIOD = 20;
localparam int LIVE_WARM_PCT = 90;
localparam int LIVE_WARM_LIMIT = 40000;
localparam int LIVE_PLAIN_CYCLES = 4000;
localparam int LIVE_TAIL_CYCLES = 1000;
localparam int LIVE_LATENCY_MIN = 50;
localparam int LIVE_LATENCY_MAX = 70;

// Address spaces
localparam int LS_HOST = 0;
localparam int LS_GUEST = 1;

// Measured fence kinds
localparam int LK_SINGLE = 0;
localparam int LK_SINGLE_GPA = 1;
localparam int LK_ASID = 2;
localparam int LK_VMID = 3;
localparam int LK_GVMA_ALL = 4;
localparam int LK_ASID_B2B = 5;
localparam int LK_KINDS = 6;

// One request of the load
typedef struct {
  int space;
  int page;
  bit cold;
  bit warm;
  longint unsigned leaf;
} live_meta_t;

// One PTE read seen on the AXI ports
typedef struct {
  longint unsigned ar_cycle;
  longint unsigned r_cycle;
} live_read_t;

// Page tables
longint unsigned live_root;
guest_t live_guest;
longint unsigned live_pa[2][LIVE_PAGES_MAX];
longint unsigned live_gpa[LIVE_PAGES_MAX];
longint unsigned live_leaf[2][LIVE_PAGES_MAX];
longint unsigned live_cold_leaf[2][LIVE_COLD_PAGES];
int live_cold_next[2];
int live_pages = LIVE_PAGES_MAX;
int live_drain_max = 0;

// Fences of each kind a run measures (+live_fences=N)
int live_fence_count = 100;

// Load state
int live_running = 0;
int live_ports = 0;
bit live_cold_only = 1'b0;
int live_requests = 0;
int live_probes = 0;
int live_port_recent[32][$];
live_meta_t live_meta[int];
int live_open[$];
int live_answered = 0;
longint unsigned live_last_answer = 0;
int live_measured[$];
bit live_measuring = 1'b0;

// Pages known to be in the L2: answered from a request accepted after the last covering fence
bit live_warm[2][LIVE_PAGES_MAX];
longint unsigned live_cool_cycle[2][LIVE_PAGES_MAX];
int live_warm_count[2];
longint unsigned live_rewarm_cycles[$];

// Fences pushed and not yet seen done, with the page (or -1 for all) and space each makes cold
int live_fence_space[int];
int live_fence_page[int];
int live_fence_pending[$];

// Remapped pages, read again once their fence is done
longint unsigned live_probe_va[$];
bit live_probe_guest[$];

// Figures per kind: done minus issue minus the slowest drain, and the wait for acceptance
int live_figure[LK_KINDS][$];
int live_after_accept[LK_KINDS][$];
int live_accept_wait[LK_KINDS][$];
int live_reads_at_issue[LK_KINDS][$];
int live_fence_ids[LK_KINDS][$];
longint unsigned live_issue_cycles[LK_KINDS][$];

// PTE reads by address, and reads in flight, from the AXI read channels
live_read_t live_reads[longint unsigned][$];
longint unsigned live_read_addr[MAX_SLICES][4];

// AtomicCompares by address, as the cycles of their write addresses
longint unsigned live_atomics[longint unsigned][$];
longint unsigned live_read_start[MAX_SLICES][4];
bit live_read_open[MAX_SLICES][4];
bit live_atomic_open[MAX_SLICES][4];
int live_reads_out = 0;
bit live_log_reads = 1'b0;

always @(posedge clk) begin
  if (rst) begin
    live_reads_out <= 0;
    for (int s = 0; s < MAX_SLICES; s++)
    for (int i = 0; i < 4; i++) begin
      live_read_open[s][i]   = 1'b0;
      live_atomic_open[s][i] = 1'b0;
    end
  end else begin
    // An AtomicCompare returns its original value as an R beat on its AWID, which is no PTE read
    int returned;
    returned = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      int rid;
      int awid;
      rid  = int'(m_axi_rid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
      awid = int'(m_axi_awid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
      if (m_axi_rvalid[s] && m_axi_rready[s]) begin
        if (live_atomic_open[s][rid]) live_atomic_open[s][rid] = 1'b0;
        else returned++;
      end
      if (m_axi_awvalid[s] && m_axi_awready[s]) live_atomic_open[s][awid] = 1'b1;
    end
    live_reads_out <= live_reads_out + $countones(m_axi_arvalid & m_axi_arready) - returned;
    if (live_log_reads) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        int id;
        live_read_t rec;
        if (m_axi_rvalid[s] && m_axi_rready[s]) begin
          id = int'(m_axi_rid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
          if (live_read_open[s][id]) begin
            rec.ar_cycle = live_read_start[s][id];
            rec.r_cycle = cycle;
            live_reads[live_read_addr[s][id]].push_back(rec);
            live_read_open[s][id] = 1'b0;
          end
        end
        if (m_axi_arvalid[s] && m_axi_arready[s]) begin
          id = int'(m_axi_arid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
          live_read_addr[s][id] = 64'(m_axi_araddr[s*`DZ_PA_W+:`DZ_PA_W]);
          live_read_start[s][id] = cycle;
          live_read_open[s][id] = 1'b1;
        end
        if (m_axi_awvalid[s] && m_axi_awready[s])
          live_atomics[64'(m_axi_awaddr[s*`DZ_PA_W+:`DZ_PA_W])].push_back(cycle);
      end
    end
  end
end

function automatic string live_kind_name(int kind);
  case (kind)
    LK_SINGLE: return "single_address_fence";
    LK_SINGLE_GPA: return "single_address_gvma_fence";
    LK_ASID: return "asid_fence";
    LK_VMID: return "vmid_fence";
    LK_GVMA_ALL: return "all_vmid_gvma_fence";
    default: return "asid_fence_back_to_back";
  endcase
endfunction

function automatic int live_kind_target(int kind);
  return (kind == LK_SINGLE || kind == LK_SINGLE_GPA) ? 32 : 300;
endfunction

function automatic bit live_is_guest(int core);
  return HYP_EN != 0 && NUM_CORES > 1 && core >= NUM_CORES / 2;
endfunction

function automatic bit live_has_guest();
  return HYP_EN != 0 && NUM_CORES > 1;
endfunction

// Working sets are contiguous, so that they spread evenly over slices and sets
function automatic longint unsigned live_va(int space, int k);
  return (space == LS_GUEST ? 64'h0000_0002_0000_0000 : 64'h0000_0001_0000_0000) + 64'h1000 * k;
endfunction

function automatic longint unsigned live_cold_va(int space, int k);
  return (space == LS_GUEST ? 64'h0000_0004_0000_0000 : 64'h0000_0003_0000_0000) + 64'h1000 * k;
endfunction

// Each guest page has two GPAs, both backed, so the VS leaf can be moved between them
function automatic longint unsigned live_gpa_base(int k);
  return 64'h0000_0001_0000_0000 + 64'h1000 * k;
endfunction

function automatic longint unsigned live_gpa_other(longint unsigned gpa);
  return gpa ^ 64'h8000_0000;
endfunction

// Give every core one ASID domain, so that the cores of one address space share its L2 entries
task automatic live_share_domain();
  bit error;
  for (int c = 0; c < NUM_CORES; c++) begin
    u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4 * c), 32'h0, 4'hf, error);
    check(!error, $sformatf("fence_live: DOMAIN of core %0d written", c));
  end
endtask

// Build the host and guest tables and set every core's context
task automatic live_setup(bit cold_only);
  int cores = live_has_guest() ? NUM_CORES / 2 : NUM_CORES;
  live_cold_only = cold_only;
  live_ad_setup();

  // Size each working set at 96 pages per core that uses it, so it exceeds their L1s
  live_pages = 96 * cores;
  if (live_pages < 192) live_pages = 192;
  if (live_pages > LIVE_PAGES_MAX) live_pages = LIVE_PAGES_MAX;
  live_root = pt_new_root(PT_SV48);
  live_guest = guest_new(PT_SV48, PT_SV48X4, LIVE_GUEST_ASID, LIVE_VMID);
  for (int k = 0; k < live_pages; k++) begin
    live_pa[LS_HOST][k] = 64'h0000_0010_0000_0000 + 64'h1000 * k;
    live_leaf[LS_HOST][k] = pt_map(PT_SV48, live_root, live_va(LS_HOST, k), live_pa[LS_HOST][k], 0,
                                   live_ad_bits(PTE_LEAF_RWX), cycle);
    live_ad_watch(live_leaf[LS_HOST][k]);
  end
  for (int k = 0; k < LIVE_COLD_PAGES; k++) begin
    live_cold_leaf[LS_HOST][k] = pt_map(PT_SV48, live_root, live_cold_va(LS_HOST, k),
                                        64'h0000_0030_0000_0000 + 64'h1000 * k, 0,
                                        live_ad_bits(PTE_LEAF_RWX), cycle);
    live_ad_watch(live_cold_leaf[LS_HOST][k]);
  end
  if (live_has_guest()) begin
    for (int k = 0; k < live_pages; k++) begin
      longint unsigned gpa = live_gpa_base(k);
      longint unsigned leaf_gpa;
      live_gpa[k] = gpa;
      live_pa[LS_GUEST][k] = 64'h0000_0020_0000_0000 + 64'h1000 * k;
      live_ad_watch(pt_map(live_guest.gmode, live_guest.groot, live_gpa_other(gpa),
                           64'h0000_0020_8000_0000 + 64'h1000 * k, 0, live_ad_bits(PTE_GSTAGE),
                           cycle));
      leaf_gpa = guest_map(live_guest, live_va(LS_GUEST, k), gpa, 0, live_ad_bits(PTE_LEAF_URWX),
                           live_pa[LS_GUEST][k], 0, live_ad_bits(PTE_GSTAGE));
      live_leaf[LS_GUEST][k] = pt_gpa_to_pa(live_guest.gmode, live_guest.groot, leaf_gpa);
      live_ad_watch(live_leaf[LS_GUEST][k]);
      live_ad_watch_gpa(gpa);
    end
    for (int k = 0; k < LIVE_COLD_PAGES; k++) begin
      longint unsigned cold_gpa = 64'h0000_0002_0000_0000 + 64'h1000 * k;
      longint unsigned leaf_gpa = guest_map(
          live_guest, live_cold_va(LS_GUEST, k), cold_gpa, 0, live_ad_bits(PTE_LEAF_URWX),
          64'h0000_0028_0000_0000 + 64'h1000 * k, 0, live_ad_bits(PTE_GSTAGE));
      live_cold_leaf[LS_GUEST][k] = pt_gpa_to_pa(live_guest.gmode, live_guest.groot, leaf_gpa);
      live_ad_watch(live_cold_leaf[LS_GUEST][k]);
      live_ad_watch_gpa(cold_gpa);
    end
  end
  live_share_domain();
  for (int c = 0; c < NUM_CORES; c++)
    if (live_is_guest(c)) set_ctx(c, guest_ctx(live_guest));
    else set_ctx(c, ctx_make(pt_atp(PT_SV48, live_root, LIVE_ASID), 0, 0));
  for (int c = 0; c < NUM_CORES; c++) drain_delay[c] = 4 + 2 * c;
  live_drain_max = 0;
  for (int c = 0; c < NUM_CORES; c++)
    if (drain_delay[c] > live_drain_max) live_drain_max = drain_delay[c];

  // Slow memory keeps the walks of cold pages in flight when the fences arrive
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = LIVE_LATENCY_MIN;
    axi_cfg[s].r_latency_max = LIVE_LATENCY_MAX;
  end

  // Reset the bookkeeping
  for (int k = 0; k < LK_KINDS; k++) begin
    live_figure[k].delete();
    live_after_accept[k].delete();
    live_accept_wait[k].delete();
    live_reads_at_issue[k].delete();
    live_fence_ids[k].delete();
    live_issue_cycles[k].delete();
  end
  for (int p = 0; p < 32; p++) live_port_recent[p].delete();
  for (int space = 0; space < 2; space++) begin
    live_cold_next[space]  = 0;
    live_warm_count[space] = 0;
    for (int k = 0; k < live_pages; k++) begin
      live_warm[space][k] = 1'b0;
      live_cool_cycle[space][k] = 0;
    end
  end
  live_meta.delete();
  live_open.delete();
  live_fence_pending.delete();
  live_measured.delete();
  live_rewarm_cycles.delete();
  live_reads.delete();
  live_atomics.delete();
  live_log_reads = 1'b1;
  live_report_start();
  if (!$value$plusargs("live_fences=%d", live_fence_count)) live_fence_count = 100;
  $display(
      "[%0d] fence_live: %0d host pages on ASID %0d and %0d guest pages on VMID %0d in one ASID domain, %0d cold pages each, memory latency %0d to %0d, slowest drain %0d",
      cycle, live_pages, LIVE_ASID, live_has_guest() ? live_pages : 0, LIVE_VMID, LIVE_COLD_PAGES,
      LIVE_LATENCY_MIN, LIVE_LATENCY_MAX, live_drain_max);
endtask

// Pick a working-set page that this port has not used lately, so that it misses its L1
function automatic int live_pick_page(int port);
  int depth = 2 * ((port % 2 == SIDE_D) ? DTLB_ENTRIES : ITLB_ENTRIES);
  int k = $urandom_range(live_pages - 1);
  for (int tries = 0; tries < 32; tries++) begin
    bit recent = 1'b0;
    foreach (live_port_recent[port][i]) if (live_port_recent[port][i] == k) recent = 1'b1;
    if (!recent) break;
    k = $urandom_range(live_pages - 1);
  end
  live_port_recent[port].push_back(k);
  while (live_port_recent[port].size() > depth) void'(live_port_recent[port].pop_front());
  return k;
endfunction

// Issue one request of the load and remember which page it reads
task automatic live_issue(int core, int side, int space, int page, bit cold);
  live_meta_t meta;
  int id;
  longint unsigned va = cold ? live_cold_va(space, page) : live_va(space, page);
  bit guest = space == LS_GUEST;
  va += 64'h8 * $urandom_range(511);
  issue(core, side, va, live_ad_access(side), guest ? PRIV_U : PRIV_S, guest, id);
  meta.space = space;
  meta.page = page;
  meta.cold = cold;
  meta.warm = live_is_warm();
  meta.leaf = cold ? live_cold_leaf[space][page] : live_leaf[space][page];
  live_meta[id] = meta;
  live_open.push_back(id);
  if (live_measuring) live_measured.push_back(id);
  live_requests++;
endtask

// One port misses once per period, on the working set or now and then on a cold page
task automatic live_port(int core, int side);
  int space = live_is_guest(core) ? LS_GUEST : LS_HOST;
  int port = 2 * core + side;
  live_ports++;
  tick($urandom_range(LIVE_PERIOD - 1));
  while (live_running) begin
    if (live_cold_only || $urandom_range(99) < LIVE_COLD_PCT) begin
      int page = live_cold_next[space];
      live_cold_next[space] = (page + 1) % LIVE_COLD_PAGES;
      live_issue(core, side, space, page, 1'b1);
    end else begin
      live_issue(core, side, space, live_pick_page(port), 1'b0);
    end
    tick(LIVE_PERIOD);
  end
  live_ports--;
endtask

// Mark a page warm once a request accepted after its last covering fence is answered
function automatic void live_note_answer(int id);
  live_meta_t meta = live_meta[id];
  if (meta.cold || reqs[id].fault != `DZ_FAULT_NONE) return;
  if (reqs[id].accept_cycle <= live_cool_cycle[meta.space][meta.page]) return;
  if (!live_warm[meta.space][meta.page]) begin
    live_warm[meta.space][meta.page] = 1'b1;
    live_warm_count[meta.space]++;
  end
endfunction

task automatic live_track();
  while (live_running || live_open.size() > 0 || live_fence_pending.size() > 0) begin
    tick(4);
    for (int i = 0; i < live_fence_pending.size(); i++) begin
      int id = live_fence_pending[i];
      if (fences.exists(id) && fences[id].done) begin
        live_fence_done(id);
        live_fence_pending.delete(i);
        i--;
      end
    end
    for (int i = 0; i < live_open.size(); i++) begin
      int id = live_open[i];
      if (!reqs.exists(id) || reqs[id].answered) begin
        if (reqs.exists(id)) live_note_answer(id);
        live_answered++;
        live_last_answer = cycle;
        live_open.delete(i);
        i--;
      end
    end
  end
endtask

// A fence that covers a page makes it cold until it is read again
function automatic void live_cool(int space, int k, longint unsigned done_cycle);
  live_cool_cycle[space][k] = done_cycle;
  if (live_warm[space][k]) begin
    live_warm[space][k] = 1'b0;
    live_warm_count[space]--;
  end
endfunction

function automatic void live_cool_all(int space, longint unsigned done_cycle);
  for (int k = 0; k < live_pages; k++) live_cool(space, k, done_cycle);
endfunction

function automatic bit live_is_warm();
  bit host_ok = live_warm_count[LS_HOST] * 100 >= LIVE_WARM_PCT * live_pages;
  bit guest_ok = !live_has_guest() || live_warm_count[LS_GUEST] * 100 >= LIVE_WARM_PCT * live_pages;
  return host_ok && guest_ok;
endfunction

// Wait until the load hits the L2 again on most of its working set
task automatic live_wait_warm();
  longint unsigned start = cycle;
  while (!live_is_warm() && cycle - start < LIVE_WARM_LIMIT) tick(4);
  check(live_is_warm(), $sformatf(
        "fence_live: %0d%% of the working set back in the L2 within %0d cycles (host %0d, guest %0d of %0d pages)",
        LIVE_WARM_PCT, LIVE_WARM_LIMIT, live_warm_count[LS_HOST], live_warm_count[LS_GUEST],
        live_pages));
  live_rewarm_cycles.push_back(cycle - start);
endtask

// One of the cores that run an address space
function automatic int live_core_of(int space, int n);
  int half = NUM_CORES / 2;
  if (!live_has_guest()) return n % NUM_CORES;
  return space == LS_GUEST ? half + n % half : n % half;
endfunction

// Touch every working-set page from its own cores, then start every port and the tracker
task automatic live_start();
  int ids[$];
  live_running = 1;
  live_requests = 0;
  live_probes = 0;
  live_probe_va.delete();
  live_probe_guest.delete();
  if (!live_cold_only) begin
    for (int k = 0; k < live_pages; k++) begin
      for (int space = 0; space < (live_has_guest() ? 2 : 1); space++) begin
        live_issue(live_core_of(space, k), SIDE_D, space, k, 1'b0);
        ids.push_back(live_open[$]);
      end
      if (k % 16 == 15) foreach (ids[i]) wait_req(ids[i]);
    end
    foreach (ids[i]) wait_req(ids[i]);
  end
  fork
    live_track();
  join_none
  for (int p = 0; p < 2 * NUM_CORES; p++) begin
    fork
      automatic int port = p;
      live_port(port / 2, port % 2);
    join_none
  end
  if (!live_cold_only) live_wait_warm();
  live_measuring = 1'b1;
  live_ad_mark(0);
  $display("[%0d] fence_live: load running, %0d host and %0d guest pages warm", cycle,
           live_warm_count[LS_HOST], live_warm_count[LS_GUEST]);

  // Run the load alone for a while, so the L2-hit figure has a sample without fences
  if (!live_cold_only) tick(LIVE_PLAIN_CYCLES);
endtask

task automatic live_stop();
  // Let the working set return to the L2 once more, so the last fence's refill can be measured
  if (!live_cold_only) begin
    live_wait_warm();
    tick(LIVE_TAIL_CYCLES);
  end
  live_running = 0;
  live_measuring = 1'b0;
  live_stop_cycle = cycle;
  live_ad_mark(1);
  wait fork;
  wait_idle();
  $display("[%0d] fence_live: load of %0d requests and %0d probes of remapped pages answered",
           cycle, live_requests, live_probes);
endtask

// Remap pages the load uses and make the fence that covers them
function automatic void live_remap_host(int k);
  live_probe_va.push_back(live_va(LS_HOST, k));
  live_probe_guest.push_back(1'b0);
  live_pa[LS_HOST][k] ^= 64'h0000_0001_0000_0000;
  void'(pt_map(PT_SV48, live_root, live_va(LS_HOST, k), live_pa[LS_HOST][k], 0,
               live_ad_bits(PTE_LEAF_RWX), cycle));
endfunction

function automatic void live_remap_vs(int k);
  live_probe_va.push_back(live_va(LS_GUEST, k));
  live_probe_guest.push_back(1'b1);
  live_gpa[k] = live_gpa_other(live_gpa[k]);
  void'(pt_map_guest(live_guest.vsmode, live_guest.vsroot, live_guest.gmode, live_guest.groot,
                     live_va(LS_GUEST, k), live_gpa[k], 0, live_ad_bits(PTE_LEAF_URWX), cycle));
endfunction

function automatic void live_remap_g(int k);
  longint unsigned gpa = live_gpa[k];
  longint unsigned pa = pt_gpa_to_pa(live_guest.gmode, live_guest.groot, gpa);
  live_probe_va.push_back(live_va(LS_GUEST, k));
  live_probe_guest.push_back(1'b1);
  void'(pt_map(live_guest.gmode, live_guest.groot, gpa, pa ^ 64'h0000_0001_0000_0000, 0,
               live_ad_bits(PTE_GSTAGE), cycle));
endfunction

// One fence of a kind, with the remap it publishes; space and page say what it makes cold
function automatic fence_t live_fence(int kind, int core, output int space, output int page);
  int k;
  page = -1;
  if (kind == LK_SINGLE) begin
    if (live_has_guest() && core % 2 == 1) begin
      k = $urandom_range(live_pages - 1);
      live_remap_vs(k);
      space = LS_GUEST;
      page  = k;
      return fence_make(`DZ_FENCE_HVVMA, live_va(LS_GUEST, k), 0, 1, LIVE_GUEST_ASID, 0, LIVE_VMID,
                        0);
    end
    k = $urandom_range(live_pages - 1);
    live_remap_host(k);
    space = LS_HOST;
    page  = k;
    return fence_make(`DZ_FENCE_SFENCE, live_va(LS_HOST, k), 0, 1, LIVE_ASID, 0, 0, 0);
  end
  if (kind == LK_SINGLE_GPA) begin
    k = $urandom_range(live_pages - 1);
    live_remap_g(k);
    space = LS_GUEST;
    page  = k;
    return fence_make(`DZ_FENCE_HGVMA, live_gpa[k], 0, 1, 0, 0, LIVE_VMID, 0);
  end
  if (kind == LK_ASID || kind == LK_ASID_B2B) begin
    for (int n = 0; n < 4; n++) live_remap_host($urandom_range(live_pages - 1));
    space = LS_HOST;
    return fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, LIVE_ASID, 0, 0, 0);
  end
  for (int n = 0; n < 4; n++) live_remap_g($urandom_range(live_pages - 1));
  space = LS_GUEST;
  if (kind == LK_VMID) return fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, LIVE_VMID, 0);
  return fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 0, 1);
endfunction

// Push one fence and remember what it makes cold

function automatic int live_push(int kind, int core);
  int space;
  int page;
  fence_t fence = live_fence(kind, core, space, page);
  int id;
  live_ad_fence(space, page);
  id = fence_push(core, fence);
  live_fence_space[id] = space;
  live_fence_page[id]  = page;
  live_fence_pending.push_back(id);
  return id;
endfunction

// After done, the fenced pages are cold until read again
function automatic void live_fence_done(int id);
  if (live_fence_page[id] >= 0)
    live_cool(live_fence_space[id], live_fence_page[id], fences[id].done_cycle);
  else live_cool_all(live_fence_space[id], fences[id].done_cycle);
endfunction

// Read the remapped pages again from a core of their address space; the scoreboard checks them
task automatic live_probe();
  while (live_probe_va.size() > 0) begin
    longint unsigned va = live_probe_va.pop_front();
    bit guest = live_probe_guest.pop_front();
    int core = live_core_of(guest ? LS_GUEST : LS_HOST, $urandom_range(NUM_CORES - 1));
    int id;
    issue(core, SIDE_D, va, ACC_LOAD, guest ? PRIV_U : PRIV_S, guest, id);
    live_probes++;
  end
endtask

// Record a finished fence, measured from the first cycle its core could issue it
function automatic void live_record(int kind, int id, longint unsigned issue_cycle, int reads);
  fence_rec_t rec = fences[id];
  if (!rec.done) return;
  live_figure[kind].push_back(int'(rec.done_cycle - issue_cycle) - live_drain_max);
  live_after_accept[kind].push_back(int'(rec.done_cycle - rec.accept_cycle) - live_drain_max);
  live_accept_wait[kind].push_back(int'(rec.accept_cycle - issue_cycle));
  live_reads_at_issue[kind].push_back(reads);
  live_fence_ids[kind].push_back(id);
  live_issue_cycles[kind].push_back(issue_cycle);
endfunction

// Fences from every core at once
task automatic live_burst(int kind);
  int ids[MAX_CORES];
  int group[$];
  int reads;
  live_wait_warm();
  reads = live_reads_out;
  for (int c = 0; c < NUM_CORES; c++) ids[c] = live_push(kind, c);
  for (int c = 0; c < NUM_CORES; c++) wait_fence(ids[c]);
  for (int c = 0; c < NUM_CORES; c++) begin
    live_record(kind, ids[c], fences[ids[c]].present_cycle, reads);
  end
  for (int c = 0; c < NUM_CORES; c++) group.push_back(ids[c]);
  live_group_record(kind, group);
  live_probe();
endtask

// One fence alone
task automatic live_single(int kind, int core);
  int reads;
  int id;
  live_wait_warm();
  reads = live_reads_out;
  id = live_push(kind, core);
  wait_fence(id);
  live_record(kind, id, fences[id].present_cycle, reads);
  live_group_record(kind, '{id});
  live_probe();
endtask

// Several fences queued on every core; each is issued once its predecessor is done
task automatic live_back_to_back(int depth);
  int ids[MAX_CORES][$];
  int group[$];
  int reads;
  live_wait_warm();
  reads = live_reads_out;
  for (int n = 0; n < depth; n++)
    for (int c = 0; c < NUM_CORES; c++) ids[c].push_back(live_push(LK_ASID_B2B, c));
  for (int c = 0; c < NUM_CORES; c++) for (int n = 0; n < depth; n++) wait_fence(ids[c][n]);
  for (int c = 0; c < NUM_CORES; c++) begin
    longint unsigned previous_done = 0;
    for (int n = 0; n < depth; n++) begin
      longint unsigned issue_cycle = fences[ids[c][n]].present_cycle;
      if (previous_done > issue_cycle) issue_cycle = previous_done;
      live_record(LK_ASID_B2B, ids[c][n], issue_cycle, reads);
      previous_done = fences[ids[c][n]].done_cycle;
    end
  end
  for (int c = 0; c < NUM_CORES; c++) group = {group, ids[c]};
  live_group_record(LK_ASID_B2B, group);
  live_probe();
endtask

// Report the maximum and the 99th percentile of one kind
function automatic void live_report(int kind, string mode);
  string name = {live_kind_name(kind), mode};
  int count = live_figure[kind].size();
  int reads[$] = live_reads_at_issue[kind];
  int walking = 0;
  foreach (reads[i]) if (reads[i] > 0) walking++;

  // List every fence, so that the figures can be computed again from the log
  foreach (live_fence_ids[kind][i]) begin
    fence_rec_t rec = fences[live_fence_ids[kind][i]];
    $display(
        "[%0d] fence_figure: %s fence %0d core %0d issue %0d accept %0d done %0d drain %0d beyond_drain %0d",
        cycle, name, live_fence_ids[kind][i], rec.core, live_issue_cycles[kind][i],
        rec.accept_cycle, rec.done_cycle, live_drain_max, live_figure[kind][i]);
  end
  $display(
      "[%0d] %s: %0d fences, beyond drain median %0d p99 %0d max %0d, acceptance wait max %0d, from acceptance max %0d, PTE reads in flight at issue of %0d of them",
      cycle, name, count, percentile(live_figure[kind], 50), percentile(live_figure[kind], 99),
      percentile(live_figure[kind], 100), percentile(live_accept_wait[kind], 100),
      percentile(live_after_accept[kind], 100), walking);
  check(count >= live_fence_count, $sformatf(
        "%s: %0d fences measured, at least %0d", name, count, live_fence_count));
  check(walking > 0, $sformatf("%s: walks were in flight at some fence issue", name));
  measure({name, "_beyond_drain_p99"}, percentile(live_figure[kind], 99), live_kind_target(kind),
          "cycles");
  measure({name, "_beyond_drain_max"}, percentile(live_figure[kind], 100), live_kind_target(kind),
          "cycles");
endfunction

// True when a PTE read of the request's leaf overlapped its life, so that it walked or waited on a walk
function automatic bit live_walked(int id);
  live_meta_t meta = live_meta[id];
  req_rec_t r = reqs[id];
  if (!live_reads.exists(meta.leaf)) return 1'b0;
  foreach (live_reads[meta.leaf][i])
    if (live_reads[meta.leaf][i].ar_cycle <= r.rsp_cycle && live_reads[meta.leaf][i].r_cycle >= r.accept_cycle)
      return 1'b1;
  return 1'b0;
endfunction

// Sort the measured requests into L1 hits, L2 hits and walks, and report the L2-hit latency of
// the stated load, which is the requests issued while both working sets were held in the L2. The
// sort uses the latency from acceptance, and the L2-hit figure counts from presentation.
function automatic void live_load_report();
  int l2_latency[2][$];
  int l2_ids[2][$];
  int l1_hits[2];
  int walks[2];
  int cold[2];
  int total[2];
  string label[2];
  label[0] = "all requests";
  label[1] = "requests issued with the working sets in the L2";
  for (int w = 0; w < 2; w++) begin
    l1_hits[w] = 0;
    walks[w] = 0;
    cold[w] = 0;
    total[w] = 0;
  end
  foreach (live_measured[i]) begin
    int id = live_measured[i];
    if (!reqs.exists(id) || !reqs[id].answered) continue;
    for (int w = 0; w < 2; w++) begin
      if (w == 1 && !live_meta[id].warm) continue;
      total[w]++;
      if (live_meta[id].cold) cold[w]++;
      if (latency(id) <= 1) l1_hits[w]++;
      else if (live_walked(id)) walks[w]++;
      else begin
        l2_latency[w].push_back(present_latency(id));
        l2_ids[w].push_back(id);
      end
    end
  end
  for (int w = 0; w < 2; w++)
    $display(
        "[%0d] fence_live: %s: %0d, %0d to cold pages, %0d L1 hits, %0d walked or waited on a walk, %0d L2 hits with latency median %0d p99 %0d max %0d",
        cycle, label[w], total[w], cold[w], l1_hits[w], walks[w], l2_latency[w].size(),
        percentile(l2_latency[w], 50), percentile(l2_latency[w], 99),
        percentile(l2_latency[w], 100));
  latency_compare("fence_live: L2 hits of all requests", l2_ids[0]);
  latency_compare("fence_live: L2 hits of the stated load", l2_ids[1]);
  $display("[%0d] fence_live: %0d waits for the working sets to return to the L2, longest %0d cycles",
           cycle, live_rewarm_cycles.size(), live_rewarm_max());
  check(total[1] > 0 && l2_latency[1].size() * 2 > total[1], $sformatf(
        "fence_live: most misses of the stated load hit the L2 (%0d of %0d)", l2_latency[1].size(),
        total[1]));
  check(l1_hits[1] * 20 <= total[1], $sformatf(
        "fence_live: at most 5%% of the stated load hits its L1 (%0d of %0d)", l1_hits[1], total[1]));
  live_l2_by_kind();
  if (dz_hit_probe_pkg::on()) begin
    live_hit_breakdown();
    live_present_breakdown();
  end
endfunction

function automatic int live_rewarm_max();
  longint unsigned worst = 0;
  foreach (live_rewarm_cycles[i]) if (live_rewarm_cycles[i] > worst) worst = live_rewarm_cycles[i];
  return int'(worst);
endfunction

task automatic live_counters();
  longint unsigned walks;
  longint unsigned fence_count;
  longint unsigned sweeps;
  apb_counter(2, walks);
  apb_counter(5, fence_count);
  apb_counter(6, sweeps);
  $display("[%0d] fence_live: counters report %0d walks started, %0d fences, %0d sweeps", cycle,
           walks, fence_count, sweeps);
  check(walks > 0 && fence_count > 0, "fence_live: walks and fences counted");
  live_ad_report();
endtask

// Kinds of a run: every kind the build has, or the one that +live_kind names
function automatic void live_kinds(ref int kinds[$]);
  string only;
  kinds = '{LK_SINGLE, LK_ASID};
  if (live_has_guest()) kinds = '{LK_SINGLE, LK_SINGLE_GPA, LK_ASID, LK_VMID, LK_GVMA_ALL};
  if ($value$plusargs("live_kind=%s", only)) begin
    int keep[$];
    foreach (kinds[i]) if (live_kind_name(kinds[i]) == only) keep.push_back(kinds[i]);
    check(keep.size() == 1, {"fence_live: +live_kind names a kind of this build: ", only});
    kinds = keep;
  end
endfunction

// Every core fences at once, round after round
task automatic test_perf_fence_burst();
  int kinds[$];
  int rounds;
  live_kinds(kinds);
  live_setup(1'b0);
  rounds = (live_fence_count + NUM_CORES - 1) / NUM_CORES;
  live_start();
  for (int round = 0; round < rounds; round++) begin
    foreach (kinds[i]) begin
      live_burst(kinds[i]);
      tick($urandom_range(160, 60));
    end
    $display("[%0d] perf_fence_burst: round %0d of %0d done", cycle, round + 1, rounds);
  end
  live_stop();
  foreach (kinds[i]) live_report(kinds[i], "_all_cores");
  live_load_report();
  foreach (kinds[i]) live_refill_report(kinds[i], "_all_cores");
  live_guard_report();
  live_response_report();
  live_counters();
endtask

// One fence at a time, kinds interleaved, issuers in turn
task automatic test_perf_fence_serial();
  int kinds[$];
  int issued = 0;
  live_kinds(kinds);
  live_setup(1'b0);
  live_start();
  for (int n = 0; n < live_fence_count; n++) begin
    foreach (kinds[i]) begin
      live_single(kinds[i], issued % NUM_CORES);
      issued++;
      tick($urandom_range(60, 20));
    end
    if (n % 10 == 9)
      $display("[%0d] perf_fence_serial: %0d of %0d fences done", cycle, issued,
               live_fence_count * kinds.size());
  end
  live_stop();
  foreach (kinds[i]) live_report(kinds[i], "_one_core");
  live_load_report();
  foreach (kinds[i]) live_refill_report(kinds[i], "_one_core");
  live_guard_report();
  live_response_report();
  live_counters();
endtask

// Back-to-back ASID-wide fences from every core fill the sweep filters
task automatic test_perf_fence_b2b();
  int depth = NUM_CORES == 1 ? 25 : 4;
  int rounds;
  live_setup(1'b0);
  rounds = (live_fence_count + depth * NUM_CORES - 1) / (depth * NUM_CORES);
  live_start();
  for (int round = 0; round < rounds; round++) begin
    live_back_to_back(depth);
    tick($urandom_range(200, 100));
    $display("[%0d] perf_fence_b2b: round %0d of %0d done", cycle, round + 1, rounds);
  end
  live_stop();
  live_report(LK_ASID_B2B, "");
  live_load_report();
  live_refill_report(LK_ASID_B2B, "");
  live_guard_report();
  live_response_report();
  live_counters();
endtask
