// Fence measurements on live state, included in tb_top

// Live load shape
localparam int LIVE_ASID = 1;
localparam int LIVE_GUEST_ASID = 2;
localparam int LIVE_VMID = 5;
localparam int LIVE_HOST_PAGES = 1024;
localparam int LIVE_GUEST_PAGES = 512;
localparam int LIVE_PERIOD = 20;

// Measured fence kinds
localparam int LK_SINGLE = 0;
localparam int LK_SINGLE_GPA = 1;
localparam int LK_ASID = 2;
localparam int LK_VMID = 3;
localparam int LK_GVMA_ALL = 4;
localparam int LK_ASID_B2B = 5;
localparam int LK_KINDS = 6;

// Live page tables
longint unsigned live_root;
guest_t live_guest;
longint unsigned live_host_pa[LIVE_HOST_PAGES];
longint unsigned live_guest_gpa[LIVE_GUEST_PAGES];
int live_running = 0;
int live_requests = 0;
int live_drain_max = 0;

// Remapped pages, read again once their fence is done
longint unsigned live_probe_va[$];
bit live_probe_guest[$];
int live_probes = 0;

// Figures per kind: done minus issue minus the slowest drain, and the wait for acceptance
int live_figure[LK_KINDS][$];
int live_accept_wait[LK_KINDS][$];
int live_reads_at_issue[LK_KINDS][$];

// PTE reads in flight, counted on the AXI read channels
int live_reads_out = 0;
always @(posedge clk) begin
  if (rst) begin
    live_reads_out <= 0;
  end else begin
    live_reads_out <= live_reads_out + $countones(m_axi_arvalid & m_axi_arready)
        - $countones(m_axi_rvalid & m_axi_rready);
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

// Spread the pages over several 1 GiB regions, so that walks read different tables
function automatic longint unsigned live_host_va(int k);
  return 64'h0000_0001_0000_0000 + 64'h4000_0000 * (k % 8) + 64'h1000 * (k / 8);
endfunction

function automatic longint unsigned live_guest_va(int k);
  return 64'h0000_0002_0000_0000 + 64'h4000_0000 * (k % 4) + 64'h1000 * (k / 4);
endfunction

// Each guest page has two GPAs, both backed, so the VS leaf can be moved between them
function automatic longint unsigned live_guest_gpa_base(int k);
  return 64'h0000_0001_0000_0000 + 64'h1000 * k;
endfunction

function automatic longint unsigned live_guest_gpa_other(longint unsigned gpa);
  return gpa ^ 64'h8000_0000;
endfunction

// Build the host and guest tables and set every core's context
task automatic live_setup();
  live_root  = pt_new_root(PT_SV48);
  live_guest = guest_new(PT_SV48, PT_SV48X4, LIVE_GUEST_ASID, LIVE_VMID);
  for (int k = 0; k < LIVE_HOST_PAGES; k++) begin
    live_host_pa[k] = 64'h0000_0010_0000_0000 + 64'h1000 * k;
    void'(pt_map(PT_SV48, live_root, live_host_va(k), live_host_pa[k], 0, PTE_LEAF_RWX, cycle));
  end
  if (HYP_EN != 0) begin
    for (int k = 0; k < LIVE_GUEST_PAGES; k++) begin
      longint unsigned gpa = live_guest_gpa_base(k);
      live_guest_gpa[k] = gpa;
      void'(pt_map(live_guest.gmode, live_guest.groot, live_guest_gpa_other(gpa),
                   64'h0000_0020_8000_0000 + 64'h1000 * k, 0, PTE_GSTAGE, cycle));
      void'(guest_map(live_guest, live_guest_va(k), gpa, 0, PTE_LEAF_URWX,
                      64'h0000_0020_0000_0000 + 64'h1000 * k, 0, PTE_GSTAGE));
    end
  end
  for (int c = 0; c < NUM_CORES; c++)
    if (live_is_guest(c)) set_ctx(c, guest_ctx(live_guest));
    else set_ctx(c, ctx_make(pt_atp(PT_SV48, live_root, LIVE_ASID), 0, 0));
  for (int c = 0; c < NUM_CORES; c++) drain_delay[c] = 4 + 2 * c;
  live_drain_max = 0;
  for (int c = 0; c < NUM_CORES; c++)
    if (drain_delay[c] > live_drain_max) live_drain_max = drain_delay[c];

  // Slow memory keeps walks in flight when the fences arrive
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = 50;
    axi_cfg[s].r_latency_max = 70;
  end
  for (int k = 0; k < LK_KINDS; k++) begin
    live_figure[k].delete();
    live_accept_wait[k].delete();
    live_reads_at_issue[k].delete();
  end
  $display("[%0d] fence_live: %0d host pages on ASID %0d, %0d guest pages on VMID %0d, drain %0d",
           cycle, LIVE_HOST_PAGES, LIVE_ASID, HYP_EN != 0 ? LIVE_GUEST_PAGES : 0, LIVE_VMID,
           live_drain_max);
endtask

// One port misses once per period on random pages of its core's address space
task automatic live_port(int core, int side);
  bit guest = live_is_guest(core);
  tick($urandom_range(LIVE_PERIOD - 1));
  while (live_running) begin
    int id;
    longint unsigned va;
    if (guest) va = live_guest_va($urandom_range(LIVE_GUEST_PAGES - 1));
    else va = live_host_va($urandom_range(LIVE_HOST_PAGES - 1));
    va += 64'h8 * $urandom_range(511);
    issue(core, side, va, side == SIDE_I ? ACC_FETCH : ACC_LOAD, guest ? PRIV_U : PRIV_S, guest,
          id);
    live_requests++;
    tick(LIVE_PERIOD);
  end
endtask

task automatic live_start();
  live_running  = 1;
  live_requests = 0;
  live_probes   = 0;
  live_probe_va.delete();
  live_probe_guest.delete();
  for (int p = 0; p < 2 * NUM_CORES; p++) begin
    fork
      automatic int port = p;
      live_port(port / 2, port % 2);
    join_none
  end
endtask

task automatic live_stop();
  live_running = 0;
  wait fork;
  wait_idle();
  $display("[%0d] fence_live: load of %0d requests and %0d probes of remapped pages answered",
           cycle, live_requests, live_probes);
endtask

// Remap pages the load uses and make the fence that covers them
function automatic void live_remap_host(int k);
  live_probe_va.push_back(live_host_va(k));
  live_probe_guest.push_back(1'b0);
  live_host_pa[k] ^= 64'h0000_0001_0000_0000;
  void'(pt_map(PT_SV48, live_root, live_host_va(k), live_host_pa[k], 0, PTE_LEAF_RWX, cycle));
endfunction

function automatic void live_remap_vs(int k);
  live_probe_va.push_back(live_guest_va(k));
  live_probe_guest.push_back(1'b1);
  live_guest_gpa[k] = live_guest_gpa_other(live_guest_gpa[k]);
  void'(pt_map_guest(live_guest.vsmode, live_guest.vsroot, live_guest.gmode, live_guest.groot,
                     live_guest_va(k), live_guest_gpa[k], 0, PTE_LEAF_URWX, cycle));
endfunction

function automatic void live_remap_g(int k);
  longint unsigned gpa = live_guest_gpa[k];
  longint unsigned pa = pt_gpa_to_pa(live_guest.gmode, live_guest.groot, gpa);
  live_probe_va.push_back(live_guest_va(k));
  live_probe_guest.push_back(1'b1);
  void'(pt_map(live_guest.gmode, live_guest.groot, gpa, pa ^ 64'h0000_0001_0000_0000, 0,
               PTE_GSTAGE, cycle));
endfunction

function automatic fence_t live_fence(int kind, int core);
  int k;
  if (kind == LK_SINGLE) begin
    if (HYP_EN != 0 && core % 2 == 1) begin
      k = $urandom_range(LIVE_GUEST_PAGES - 1);
      live_remap_vs(k);
      return fence_make(`DZ_FENCE_HVVMA, live_guest_va(k), 0, 1, LIVE_GUEST_ASID, 0, LIVE_VMID, 0);
    end
    k = $urandom_range(LIVE_HOST_PAGES - 1);
    live_remap_host(k);
    return fence_make(`DZ_FENCE_SFENCE, live_host_va(k), 0, 1, LIVE_ASID, 0, 0, 0);
  end
  if (kind == LK_SINGLE_GPA) begin
    k = $urandom_range(LIVE_GUEST_PAGES - 1);
    live_remap_g(k);
    return fence_make(`DZ_FENCE_HGVMA, live_guest_gpa[k], 0, 1, 0, 0, LIVE_VMID, 0);
  end
  if (kind == LK_ASID || kind == LK_ASID_B2B) begin
    for (int n = 0; n < 4; n++) live_remap_host($urandom_range(LIVE_HOST_PAGES - 1));
    return fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, LIVE_ASID, 0, 0, 0);
  end
  for (int n = 0; n < 4; n++) live_remap_g($urandom_range(LIVE_GUEST_PAGES - 1));
  if (kind == LK_VMID) return fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, LIVE_VMID, 0);
  return fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 0, 1);
endfunction

// Read the remapped pages again from a core of their address space; the scoreboard checks them
task automatic live_probe();
  while (live_probe_va.size() > 0) begin
    longint unsigned va = live_probe_va.pop_front();
    bit guest = live_probe_guest.pop_front();
    int half = NUM_CORES > 1 ? NUM_CORES / 2 : 1;
    int core = guest ? half + $urandom_range(half - 1) : $urandom_range(half - 1);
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
  live_accept_wait[kind].push_back(int'(rec.accept_cycle - issue_cycle));
  live_reads_at_issue[kind].push_back(reads);
endfunction

// Fences from every core at once
task automatic live_burst(int kind);
  int ids[MAX_CORES];
  int reads = live_reads_out;
  for (int c = 0; c < NUM_CORES; c++) ids[c] = fence_push(c, live_fence(kind, c));
  for (int c = 0; c < NUM_CORES; c++) wait_fence(ids[c]);
  for (int c = 0; c < NUM_CORES; c++) live_record(kind, ids[c], fences[ids[c]].present_cycle, reads);
  live_probe();
endtask

// One fence alone
task automatic live_single(int kind, int core);
  int reads = live_reads_out;
  int id = fence_push(core, live_fence(kind, core));
  wait_fence(id);
  live_record(kind, id, fences[id].present_cycle, reads);
  live_probe();
endtask

// Several fences queued on every core; each is issued once its predecessor is done
task automatic live_back_to_back(int depth);
  int ids[MAX_CORES][$];
  int reads = live_reads_out;
  for (int n = 0; n < depth; n++)
    for (int c = 0; c < NUM_CORES; c++) ids[c].push_back(fence_push(c, live_fence(LK_ASID_B2B, c)));
  for (int c = 0; c < NUM_CORES; c++)
    for (int n = 0; n < depth; n++) wait_fence(ids[c][n]);
  for (int c = 0; c < NUM_CORES; c++) begin
    longint unsigned previous_done = 0;
    for (int n = 0; n < depth; n++) begin
      longint unsigned issue_cycle = fences[ids[c][n]].present_cycle;
      if (previous_done > issue_cycle) issue_cycle = previous_done;
      live_record(LK_ASID_B2B, ids[c][n], issue_cycle, reads);
      previous_done = fences[ids[c][n]].done_cycle;
    end
  end
  live_probe();
endtask

// Report the maximum and the 99th percentile of one kind
function automatic void live_report(int kind, string mode);
  string name = {live_kind_name(kind), mode};
  int count = live_figure[kind].size();
  int reads[$] = live_reads_at_issue[kind];
  int walking = 0;
  foreach (reads[i]) if (reads[i] > 0) walking++;
  if (count == 0) return;
  $display(
      "[%0d] %s: %0d fences, beyond drain median %0d p99 %0d max %0d, acceptance wait max %0d, PTE reads in flight at issue in %0d of them",
      cycle, name, count, percentile(live_figure[kind], 50), percentile(live_figure[kind], 99),
      percentile(live_figure[kind], 100), percentile(live_accept_wait[kind], 100), walking);
  check(count >= 100, $sformatf("%s: %0d fences measured, at least 100", name, count));
  check(walking > 0, $sformatf("%s: walks were in flight at some fence issue", name));
  measure({name, "_beyond_drain_p99"}, percentile(live_figure[kind], 99), live_kind_target(kind),
          "cycles");
  measure({name, "_beyond_drain_max"}, percentile(live_figure[kind], 100), live_kind_target(kind),
          "cycles");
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
endtask

// Every core fences at once, round after round
task automatic test_perf_fence_burst();
  int kinds[$] = '{LK_SINGLE, LK_ASID};
  int rounds = (100 + NUM_CORES - 1) / NUM_CORES;
  if (HYP_EN != 0 && NUM_CORES > 1)
    kinds = '{LK_SINGLE, LK_SINGLE_GPA, LK_ASID, LK_VMID, LK_GVMA_ALL};
  live_setup();
  live_start();
  tick(1500);
  for (int round = 0; round < rounds; round++) begin
    foreach (kinds[i]) begin
      live_burst(kinds[i]);
      tick($urandom_range(160, 60));
    end
    if (round % 4 == 3) $display("[%0d] perf_fence_burst: round %0d done", cycle, round);
  end
  live_stop();
  foreach (kinds[i]) live_report(kinds[i], "_all_cores");
  live_counters();
endtask

// One fence at a time, kinds interleaved, issuers in turn
task automatic test_perf_fence_serial();
  int kinds[$] = '{LK_SINGLE, LK_ASID};
  int issued = 0;
  if (HYP_EN != 0 && NUM_CORES > 1)
    kinds = '{LK_SINGLE, LK_SINGLE_GPA, LK_ASID, LK_VMID, LK_GVMA_ALL};
  live_setup();
  live_start();
  tick(1500);
  for (int n = 0; n < 100; n++) begin
    foreach (kinds[i]) begin
      live_single(kinds[i], issued % NUM_CORES);
      issued++;
      tick($urandom_range(60, 20));
    end
    if (n % 20 == 19) $display("[%0d] perf_fence_serial: %0d fences done", cycle, issued);
  end
  live_stop();
  foreach (kinds[i]) live_report(kinds[i], "_one_core");
  live_counters();
endtask

// Back-to-back ASID-wide fences from every core fill the sweep filters
task automatic test_perf_fence_b2b();
  int depth = NUM_CORES == 1 ? 25 : 4;
  int rounds = (100 + depth * NUM_CORES - 1) / (depth * NUM_CORES);
  live_setup();
  live_start();
  tick(1500);
  for (int round = 0; round < rounds; round++) begin
    live_back_to_back(depth);
    tick($urandom_range(200, 100));
    $display("[%0d] perf_fence_b2b: round %0d of %0d done", cycle, round + 1, rounds);
  end
  live_stop();
  live_report(LK_ASID_B2B, "");
  live_counters();
endtask
