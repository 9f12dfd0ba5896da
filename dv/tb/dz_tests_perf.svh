// Measurements, included in tb_top

// Report one figure against its target
function automatic void measure(string name, int value, int target, string unit);
  $display("tb_top %s: measured %s = %0d %s (target at most %0d) [make test FILTER=top_%s]",
           test_name, name, value, unit, target, test_name);
  check(value >= 0 && value <= target, $sformatf(
        "%s %0d %s within target %0d", name, value, unit, target));
endfunction

// L1 hit latency and back-to-back rate
task automatic test_perf_l1();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_1000_0000;
  int ids[$];
  int id;
  int worst = 0;
  longint unsigned first_present;
  longint unsigned first_accept;
  longint unsigned last_accept;
  void'(pt_map(PT_SV48, root, va, 64'h2_0000_0000, 0, PTE_LEAF_RWX, cycle));
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  translate(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
  translate(0, SIDE_I, va, ACC_FETCH, PRIV_S, 0, id);
  for (int n = 0; n < 64; n++) begin
    issue(0, n % 2, va + 64'h8 * n, n % 2 ? ACC_STORE : ACC_FETCH, PRIV_S, 0, id);
    ids.push_back(id);
  end
  foreach (ids[i]) wait_req(ids[i]);
  foreach (ids[i]) begin
    expect_ok(ids[i], 64'h2_0000_0000, `DZ_SIZE_4K, 0, "L1 hit");
    if (present_latency(ids[i]) > worst) worst = present_latency(ids[i]);
  end
  latency_compare("perf_l1: L1 hits", ids);
  measure("l1_hit_latency_max", worst, 1, "cycles");

  // Count each side's hits from the first one's presentation to the last one's acceptance
  for (int side = 0; side < 2; side++) begin
    first_present = 0;
    first_accept  = 0;
    last_accept   = 0;
    foreach (ids[i])
    if (reqs[ids[i]].side == side) begin
      if (first_accept == 0) begin
        first_present = reqs[ids[i]].present_cycle;
        first_accept  = reqs[ids[i]].accept_cycle;
      end
      last_accept = reqs[ids[i]].accept_cycle;
    end
    $display("[%0d] perf_l1: side %s: 32 hits accepted in %0d cycles from the first acceptance",
             cycle, side == SIDE_I ? "I" : "D", int'(last_accept - first_accept + 1));
    measure(
        side == SIDE_I ? "l1_hit_cycles_for_32_back_to_back_I" :
              "l1_hit_cycles_for_32_back_to_back_D",
        int'(last_accept - first_present + 1), 32, "cycles");
  end
endtask

// Hits keep their latency while four slow misses hold every miss slot
task automatic test_perf_hit_under_miss();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_1000_0000;
  int misses[$];
  int hits[$];
  int answered[$];
  int id;
  int worst = 0;
  slow_memory(200);
  void'(pt_map(PT_SV48, root, va, 64'h2_0000_0000, 0, PTE_LEAF_RWX, cycle));
  for (int k = 1; k <= 4; k++)
    void'(pt_map(
        PT_SV48, root, va + 64'h10_0000 * k, 64'h2_0000_0000 + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    ));
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  translate(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
  for (int k = 1; k <= 4; k++) begin
    issue(0, SIDE_D, va + 64'h10_0000 * k, ACC_LOAD, PRIV_S, 0, id);
    misses.push_back(id);
  end
  tick(20);
  for (int n = 0; n < 32; n++) begin
    issue(0, SIDE_D, va + 64'h8 * n, ACC_LOAD, PRIV_S, 0, id);
    hits.push_back(id);
  end
  foreach (hits[i]) wait_req(hits[i], 100);
  foreach (hits[i])
    if (reqs[hits[i]].answered) begin
      expect_ok(hits[i], 64'h2_0000_0000, `DZ_SIZE_4K, 0, "hit under misses");
      if (present_latency(hits[i]) > worst) worst = present_latency(hits[i]);
      answered.push_back(hits[i]);
    end
  latency_compare("perf_hit_under_miss: L1 hits", answered);
  check(reqs[misses[0]].answered == 0, "the misses were still outstanding during the hits");
  measure("hit_under_four_misses_latency_max", worst, 1, "cycles");
  foreach (misses[i]) wait_req(misses[i]);
  bfm_defaults();
endtask

// Unloaded L2 hit: the D side fills the L2, the I side misses its L1 and hits the L2
task automatic test_perf_l2();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned va = 64'h0000_0000_1000_0000;
  int lat[$];
  int hits[$];
  int id;
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  for (int k = 0; k < 16; k++) begin
    void'(pt_map(
        PT_SV48, root, va + 64'h1000 * k, 64'h2_0000_0000 + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    ));
    translate(0, SIDE_D, va + 64'h1000 * k, ACC_LOAD, PRIV_S, 0, id);
    tick(20);
    translate(0, SIDE_I, va + 64'h1000 * k, ACC_FETCH, PRIV_S, 0, id);
    expect_ok(id, 64'h2_0000_0000 + 64'h1000 * k, `DZ_SIZE_4K, 0, "L2 hit");
    lat.push_back(present_latency(id));
    hits.push_back(id);
  end
  latency_compare("perf_l2: L2 hits", hits);
  lat.sort();
  measure("l2_hit_unloaded_latency_max", lat[lat.size()-1], 8, "cycles");
endtask

// Background load: every port misses once per 20 cycles on L2-resident pages
int load_running = 0;
int load_lat[$];
int load_ids[$];

task automatic load_port(int core, int side, longint unsigned pages[$], int period, int count);
  int id;
  int ids[$];
  for (int n = 0; n < count && load_running; n++) begin
    issue(core, side, pages[n%pages.size()], side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0, id);
    ids.push_back(id);
    tick(period);
  end
  foreach (ids[i]) begin
    wait_req(ids[i]);
    if (reqs[ids[i]].answered) begin
      load_lat.push_back(present_latency(ids[i]));
      load_ids.push_back(ids[i]);
    end
  end
endtask

// Warm pages so that every port later misses its L1 and hits the L2
task automatic warm_pages(longint unsigned root, int per_port, ref longint unsigned pages[32][$]);
  int ids[$];
  int id;
  int ports = 2 * NUM_CORES;
  for (int p = 0; p < ports; p++) begin
    pages[p].delete();
    for (int k = 0; k < per_port; k++) begin
      longint unsigned va = 64'h0000_0000_2000_0000 + 64'h1000 * (p * per_port + k);
      void'(pt_map(
          PT_SV48, root, va, 64'h3_0000_0000 + (va & 64'hfff_f000), 0, PTE_LEAF_RWX, cycle
      ));
      pages[p].push_back(va);
    end
    pages[p].shuffle();
  end

  // The other side of the same core warms a port's pages, so they sit in the L2 of the
  // core's own ASID domain and never in the port's L1
  for (int k = 0; k < per_port; k++) begin
    for (int p = 0; p < ports; p++) begin
      int warm = p ^ 1;
      issue(warm / 2, warm % 2, pages[p][k], warm % 2 ? ACC_LOAD : ACC_FETCH, PRIV_S, 0, id);
      ids.push_back(id);
    end
    if (k % 8 == 7) foreach (ids[i]) wait_req(ids[i]);
  end
  foreach (ids[i]) wait_req(ids[i]);
endtask

task automatic start_load(longint unsigned pages[32][$], int period, int count);
  load_running = 1;
  load_lat.delete();
  load_ids.delete();
  for (int p = 0; p < 2 * NUM_CORES; p++) begin
    fork
      automatic int port = p;
      begin
        tick($urandom_range(period - 1));
        load_port(port / 2, port % 2, pages[port], period, count);
      end
    join_none
  end
endtask

// L2 hit 99th percentile under load from every port
task automatic test_perf_l2_load();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned pages[32][$];
  int per_port = NUM_CORES == 1 ? 256 : 96;
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  warm_pages(root, per_port, pages);
  start_load(pages, 20, per_port);
  wait fork;
  load_running = 0;
  $display("[%0d] perf_l2_load: %0d requests, median %0d, worst %0d", cycle, load_lat.size(),
           percentile(load_lat, 50), percentile(load_lat, 100));
  latency_compare("perf_l2_load: L2 hits", load_ids);
  measure("l2_hit_loaded_latency_p99", percentile(load_lat, 99), 14, "cycles");
endtask

// Walker step overhead: cycles from a PTE's R beat to the next AR of the same walk
task automatic walk_overhead(string name, int expected_reads);
  int worst = -1;
  int total = 0;
  int steps = 0;
  int reads = 0;
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_rec_t last[int];
    foreach (axi_log[s][i]) begin
      axi_rec_t rec = axi_log[s][i];
      if (rec.atomic) continue;
      reads++;
      if (last.exists(rec.id)) begin
        int gap = int'(rec.start_cycle - last[rec.id].end_cycle);
        total += gap;
        steps++;
        if (gap > worst) worst = gap;
      end
      last[rec.id] = rec;
    end
  end
  $display("[%0d] %s: %0d PTE reads, %0d steps, mean step overhead %0d.%02d cycles", cycle, name,
           reads, steps, steps ? total / steps : 0, steps ? (100 * total / steps) % 100 : 0);
  for (int s = 0; s < NUM_SLICES; s++)
    foreach (axi_log[s][i])
      $display(
          "[%0d] %s: slice %0d id %0d %s %h, address at %0d, data at %0d",
          cycle,
          name,
          s,
          axi_log[s][i].id,
          axi_log[s][i].atomic ? "compare" : "read",
          axi_log[s][i].addr,
          axi_log[s][i].start_cycle,
          axi_log[s][i].end_cycle
      );
  check(reads == expected_reads, $sformatf(
        "%s: %0d PTE reads, expected %0d", name, reads, expected_reads));
  measure({name, "_step_overhead_max"}, worst, 4, "cycles");
endtask

task automatic test_perf_walk();
  longint unsigned root = pt_new_root(PT_SV48);
  int id;
  slow_memory(20);
  void'(pt_map(PT_SV48, root, 64'h0000_1234_5678_9000, 64'h2_0000_0000, 0, PTE_LEAF_RWX, cycle));
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  axi_log_on = 1'b1;
  for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
  translate(0, SIDE_D, 64'h0000_1234_5678_9000, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, 64'h2_0000_0000, `DZ_SIZE_4K, 0, "Sv48 walk");
  $display("[%0d] perf_walk: Sv48 walk of 4 reads took %0d cycles, %0d from acceptance", cycle,
           present_latency(id), latency(id));
  walk_overhead("single_stage", 4);
  if (HYP_EN != 0) begin
    guest_t g;
    longint unsigned va = 64'h0000_2345_6789_a000;
    longint unsigned table_gpa[5];

    // Put each VS table and the page in its own 512 GiB of guest memory, so that no
    // G-stage walk shares a table with another and the walk makes all 24 reads
    g.vsmode = PT_SV48;
    g.gmode  = PT_SV48X4;
    g.asid   = 2;
    g.vmid   = 3;
    g.groot  = pt_new_root(PT_SV48X4);
    for (int l = 0; l < 5; l++) begin
      table_gpa[l] = 64'h0000_0080_0000_0000 * (l + 1) + 64'h1000 * l;
      pt_back_guest_page(g.gmode, g.groot, table_gpa[l], cycle);
    end
    g.vsroot = table_gpa[0];
    for (int l = 0; l < 4; l++)
    pt_guest_write(g.gmode, g.groot, table_gpa[l] + 8 * pt_index(PT_SV48, va, 3 - l), pt_make_pte(
                   table_gpa[l+1], l == 3 ? PTE_LEAF_URWX : PTE_V), cycle);
    set_ctx(0, guest_ctx(g));
    for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
    translate(0, SIDE_D, va, ACC_LOAD, PRIV_U, 1, id);
    expect_ok(id, pt_gpa_to_pa(g.gmode, g.groot, table_gpa[4]), `DZ_SIZE_4K, 0,
              "Sv48 over Sv48x4 walk");
    $display("[%0d] perf_walk: nested walk took %0d cycles, %0d from acceptance", cycle,
             present_latency(id), latency(id));
    walk_overhead("nested", 24);
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Fences from every core at once under the L2 load
task automatic fence_burst(string name, fence_t fence_of[MAX_CORES], int target);
  int fids[$];
  int drain_max = 0;
  int worst = 0;
  for (int c = 0; c < NUM_CORES; c++) if (drain_delay[c] > drain_max) drain_max = drain_delay[c];
  for (int c = 0; c < NUM_CORES; c++) fids.push_back(fence_push(c, fence_of[c]));
  foreach (fids[i]) wait_fence(fids[i]);
  foreach (fids[i])
    if (fences[fids[i]].done) begin
      if (fence_latency(fids[i]) > worst) worst = int'(fence_latency(fids[i]));
    end
  $display("[%0d] %s: %0d fences, slowest drain %0d cycles, worst fence %0d cycles", cycle, name,
           fids.size(), drain_max, worst);
  measure({name, "_latency_minus_drain"}, worst - drain_max, target, "cycles");
endtask

task automatic test_perf_fence();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned pages[32][$];
  fence_t fence_of[MAX_CORES];
  int per_port = NUM_CORES == 1 ? 256 : 96;
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  for (int c = 0; c < NUM_CORES; c++) drain_delay[c] = 4 + 2 * c;
  warm_pages(root, per_port, pages);
  start_load(pages, 20, 4 * per_port);
  tick(200);

  // Single address from every core, then ASID-wide, then VMID-wide
  for (int round = 0; round < 3; round++) begin
    for (int c = 0; c < NUM_CORES; c++)
    fence_of[c] =
        fence_make(`DZ_FENCE_SFENCE, 64'h0000_0000_0100_0000 + 64'h1000 * c, 0, 1, 2 + c, 0, 0, 0);
    fence_burst("single_address_fence", fence_of, 32);
    tick(100);
    for (int c = 0; c < NUM_CORES; c++)
    fence_of[c] = fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 2 + c, 0, 0, 0);
    fence_burst("asid_fence", fence_of, 300);
    tick(100);
    if (HYP_EN != 0) begin
      for (int c = 0; c < NUM_CORES; c++)
      fence_of[c] = fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 20 + c, 0);
      fence_burst("vmid_fence", fence_of, 300);
      tick(100);
    end
  end
  load_running = 0;
  wait fork;
  $display("[%0d] perf_fence: load of %0d requests, p99 %0d cycles", cycle, load_lat.size(),
           percentile(load_lat, 99));
  latency_compare("perf_fence: load", load_ids);
endtask
