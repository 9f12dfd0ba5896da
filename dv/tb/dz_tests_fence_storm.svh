// Single-page fence storm beside L2 hits, included in tb_top

// One mapping of a storm page, from the cycle it was written
typedef struct {
  longint unsigned at;
  longint unsigned ppn;
} storm_map_t;

// Misses taken beside a side step, logged by the storm probe of each slice
bit storm_log_on = 1'b0;
int storm_refused[MAX_SLICES];
int storm_side_misses[MAX_SLICES];
int storm_wrapped[MAX_SLICES];
longint unsigned storm_wrapped_first[MAX_SLICES];

// Storm probe. It counts the misses that each slice's pipeline refuses an MSHR (s_retry_valid of
// dz_l2_pipe). In the compare stage (dz_l2_compare) it counts the misses that take the miss
// handler's write port beside a side step (is_fence and alloc_write), and among them those whose
// 5-bit epoch distance in the fence history (u_history.distance) reads zero. It prints the
// history's old-entry and stale marks of each such miss.
`ifdef DZ_TEST_fence_storm
for (genvar s = 0; s < NUM_SLICES; s++) begin : g_storm_probe
  always @(posedge clk) begin
    if (storm_log_on && !rst && u_dut.g_slice[s].u_slice.u_pipe.s_retry_valid) storm_refused[s]++;
    if (storm_log_on && !rst && u_dut.g_slice[s].u_slice.u_pipe.u_compare.is_fence &&
        u_dut.g_slice[s].u_slice.u_pipe.u_compare.alloc_write) begin
      storm_side_misses[s]++;
      if (u_dut.g_slice[s].u_slice.u_pipe.u_compare.u_history.distance == 0) begin
        if (storm_wrapped[s] == 0) storm_wrapped_first[s] = cycle;
        storm_wrapped[s]++;
        $display(
            "[%0d] fence_storm: slice %0d takes a miss of entry %0d beside a side step at epoch distance 0, old entry %0d, stale %0d",
            cycle, s, u_dut.g_slice[s].u_slice.u_pipe.u_compare.u_history.miss_entry,
            u_dut.g_slice[s].u_slice.u_pipe.u_compare.u_history.ingress_old,
            u_dut.g_slice[s].u_slice.u_pipe.u_compare.u_history.miss_stale);
      end
    end
  end
end
`endif

// Check an answer against the mappings its page may give
// From the done pulse of a fence of the page on, the answer must be a mapping that the page held at
// or after that fence's acceptance.
function automatic bit storm_answer_ok(int id, storm_map_t maps[$], int page_fences[$],
                                       output longint unsigned from);
  longint unsigned rsp = reqs[id].rsp_cycle;
  from = 0;
  foreach (page_fences[i]) begin
    int fid = page_fences[i];
    if (fences[fid].done && fences[fid].done_cycle <= rsp && fences[fid].accept_cycle > from)
      from = fences[fid].accept_cycle;
  end
  if (reqs[id].fault != `DZ_FAULT_NONE || reqs[id].size != `DZ_SIZE_4K || reqs[id].pbmt != 0 ||
      reqs[id].gpa != 0 || reqs[id].implicit)
    return 1'b0;
  foreach (maps[m]) begin
    bit last_before = (m + 1 == maps.size()) || (maps[m+1].at > from);
    if (maps[m].at > rsp) break;
    if ((maps[m].at >= from || last_before) && reqs[id].ppn == maps[m].ppn) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_fence_storm();
  localparam int PAGES = 24;
  localparam int BLOCK = 64;
  localparam int ASID = 'h7000;
  longint unsigned root = pt_new_root(PT_SV39);
  longint unsigned base = 64'h0000_0000_4000_0000;
  longint unsigned pa_base = 64'h0000_0002_0000_0000;
  int slots[$];
  longint unsigned page_va[PAGES];
  storm_map_t maps[PAGES][$];
  int page_fences[PAGES][$];
  int generation[PAGES];
  int loads[MAX_CORES][$];
  int fence_of[MAX_CORES];
  int page_of[int];
  int ids[$];
  int fids[$];
  int storm_cycles = 5000;
  int wrapped_min = 0;
  int answered = 0;
  int stale = 0;
  int wrapped_total = 0;
  int side_total = 0;
  int load_latency[$];
  int fetch_latency[$];
  int fence_latency_all[$];
  bit error;

  void'($value$plusargs("storm_cycles=%d", storm_cycles));
  void'($value$plusargs("storm_wrapped_min=%d", wrapped_min));
  $display("[%0d] fence_storm: %0d cores, %0d slices, %0d cycles of traffic", cycle, NUM_CORES,
           NUM_SLICES, storm_cycles);

  // Give every core ASID domain 0
  for (int c = 0; c < NUM_CORES; c++) begin
    u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4 * c), 32'h0, 4'hf, error);
    check(!error, $sformatf("fence_storm: DOMAIN of core %0d written", c));
  end

  // Draw 24 pages of one 64-page block and map them
  for (int k = 0; k < BLOCK; k++) slots.push_back(k);
  slots.shuffle();
  for (int k = 0; k < PAGES; k++) begin
    storm_map_t map;
    page_va[k] = base + 64'h1000 * longint'(slots[k]);
    generation[k] = 0;
    map.at = cycle;
    map.ppn = (pa_base >> 12) + 64'h100 * longint'(k);
    void'(pt_map(PT_SV39, root, page_va[k], map.ppn << 12, 0, PTE_LEAF_RWX, cycle));
    maps[k].push_back(map);
  end

  // Report the pages of each slice
  for (int s = 0; s < NUM_SLICES; s++) begin
    int count = 0;
    for (int k = 0; k < PAGES; k++) if (slice_of(page_va[k]) == s) count++;
    $display("[%0d] fence_storm: %0d of the %0d pages hash to slice %0d", cycle, count, PAGES, s);
  end

  // Put every core on the one address space
  for (int c = 0; c < NUM_CORES; c++) begin
    set_ctx(c, ctx_make(pt_atp(PT_SV39, root, ASID), 0, 0));
    fence_of[c] = -1;
  end

  // Answer reads in 1 to 4 cycles
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = 1;
    axi_cfg[s].r_latency_max = 4;
  end

  // Start the probe
  for (int s = 0; s < MAX_SLICES; s++) begin
    storm_refused[s] = 0;
    storm_side_misses[s] = 0;
    storm_wrapped[s] = 0;
    storm_wrapped_first[s] = 0;
  end
  storm_log_on = 1'b1;

  // Run the storm, one pass per cycle
  for (int n = 0; n < storm_cycles; n++) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      int id;

      // Acknowledge each drain request within 2 cycles
      drain_delay[c] = $urandom_range(2, 1);

      // Keep two loads outstanding on the D side
      for (int i = loads[c].size() - 1; i >= 0; i--)
      if (reqs[loads[c][i]].answered) loads[c].delete(i);
      while (loads[c].size() < 2) begin
        int k = $urandom_range(PAGES - 1);
        id = req_push(c, SIDE_D, page_va[k] + 64'h8 * $urandom_range(511), ACC_LOAD, PRIV_S, 0);
        if (id < 0) break;
        loads[c].push_back(id);
        page_of[id] = k;
        ids.push_back(id);
      end

      // Fetch from the page of one of them with probability 1/3
      if (loads[c].size() > 0 && $urandom_range(2) == 0) begin
        int k = page_of[loads[c][$urandom_range(loads[c].size()-1)]];
        id = req_push(c, SIDE_I, page_va[k] + 64'h8 * $urandom_range(511), ACC_FETCH, PRIV_S, 0);
        if (id >= 0) begin
          page_of[id] = k;
          ids.push_back(id);
        end
      end

      // With no fence of its own in the block, remap a page and fence it with probability 1/6
      if ((fence_of[c] < 0 || fences[fence_of[c]].done) && $urandom_range(5) == 0) begin
        int k = $urandom_range(PAGES - 1);
        storm_map_t map;
        generation[k]++;
        map.at  = cycle;
        map.ppn = (pa_base >> 12) + 64'h100 * longint'(k) + longint'(generation[k] % 256);
        void'(pt_map(PT_SV39, root, page_va[k], map.ppn << 12, 0, PTE_LEAF_RWX, cycle));
        maps[k].push_back(map);
        fence_of[c] =
            fence_push(c, fence_make(`DZ_FENCE_SFENCE, page_va[k], 0, 1, ASID, 0, 0, 0));
        page_fences[k].push_back(fence_of[c]);
        fids.push_back(fence_of[c]);
      end
    end

    // Report progress
    if (n % 500 == 499)
      $display("[%0d] fence_storm: %0d cycles, %0d requests, %0d outstanding, %0d fences", cycle,
               n + 1, ids.size(), outstanding_reqs(), fids.size());
    tick();
  end

  // Let everything finish
  foreach (ids[i]) wait_req(ids[i]);
  foreach (fids[i]) wait_fence(fids[i]);
  storm_log_on = 1'b0;
  for (int c = 0; c < NUM_CORES; c++) drain_delay[c] = 4;

  // Every request answered once, and no answer older than a fence done before it
  foreach (ids[i]) begin
    int id = ids[i];
    int k = page_of[id];
    longint unsigned from;
    if (!reqs[id].answered) continue;
    answered++;
    if (reqs[id].side == SIDE_D) load_latency.push_back(present_latency(id));
    else fetch_latency.push_back(present_latency(id));
    if (!storm_answer_ok(id, maps[k], page_fences[k], from)) begin
      stale++;
      if (stale <= 10)
        check(1'b0, $sformatf(
              "fence_storm: core %0d side %0d page %h answered at %0d with %s, not a mapping held from cycle %0d on",
              reqs[id].core,
              reqs[id].side,
              page_va[k],
              reqs[id].rsp_cycle,
              rsp_string(
                  id
              ),
              from
              ));
    end
  end
  check(answered == ids.size(), $sformatf(
        "fence_storm: %0d of %0d requests answered", answered, ids.size()));
  check(stale == 0, $sformatf(
        "fence_storm: %0d answers carry a mapping that a fence done before them removed", stale));

  // Report latencies from presentation
  foreach (fids[i]) if (fences[fids[i]].done) fence_latency_all.push_back(fence_latency(fids[i]));
  $display(
      "[%0d] fence_storm: loads median %0d p99 %0d cycles, fetches median %0d p99 %0d, fences from acceptance to done median %0d p99 %0d",
      cycle, percentile(load_latency, 50), percentile(load_latency, 99),
      percentile(fetch_latency, 50), percentile(fetch_latency, 99),
      percentile(fence_latency_all, 50), percentile(fence_latency_all, 99));

  // Report the misses taken beside side steps
  for (int s = 0; s < NUM_SLICES; s++) begin
    side_total += storm_side_misses[s];
    wrapped_total += storm_wrapped[s];
    $display(
        "[%0d] fence_storm: slice %0d refused %0d misses an MSHR and took %0d misses beside side steps, %0d at epoch distance 0 (first at %0d)",
        cycle, s, storm_refused[s], storm_side_misses[s], storm_wrapped[s],
        storm_wrapped_first[s]);
  end
  $display(
      "[%0d] fence_storm: %0d requests, %0d fences, %0d misses beside side steps, %0d of them at epoch distance 0",
      cycle, ids.size(), fids.size(), side_total, wrapped_total);
  check(wrapped_total >= wrapped_min, $sformatf(
        "fence_storm: at least %0d misses beside a side step at epoch distance 0, seen %0d",
        wrapped_min,
        wrapped_total
        ));
  bfm_defaults();
endtask
