// Wide fences that outnumber the sweep filter, included in tb_top

// Back-to-back ASID-wide fences of distinct address spaces from every core, each space remapped
// before the fences, then every page checked against its new mapping as each fence completes
task automatic test_sweep_filter_full();
  localparam int SPACES = 8;
  localparam int PAGES = 12;
  longint unsigned va = 64'h0000_0000_7c00_0000;
  longint unsigned roots[SPACES];
  int asids[SPACES];
  int fence_ids[SPACES];
  int ids[$];
  int id;
  longint unsigned old_pa[SPACES][PAGES];
  longint unsigned new_pa[SPACES][PAGES];
  longint unsigned first_accept;
  longint unsigned fifth_accept;

  // Map every space and fill the TLBs from it
  for (int s = 0; s < SPACES; s++) begin
    roots[s] = pt_new_root(PT_SV39);
    asids[s] = corner_id();
    for (int p = 0; p < PAGES; p++) begin
      old_pa[s][p] = 64'h2_0000_0000 + 64'h10_0000 * s + 64'h1000 * p;
      new_pa[s][p] = 64'h2_8000_0000 + 64'h10_0000 * s + 64'h1000 * p;
      void'(pt_map(PT_SV39, roots[s], va + 64'h1000 * p, old_pa[s][p], 0, PTE_LEAF_RWX, cycle));
    end
  end
  $display("[%0d] sweep_filter_full: filling %0d spaces of %0d pages", cycle, SPACES, PAGES);
  for (int s = 0; s < SPACES; s++) begin
    set_ctx(0, ctx_make(pt_atp(PT_SV39, roots[s], asids[s]), 0, 0));
    for (int p = 0; p < PAGES; p++)
    check_map(0, SIDE_D, va + 64'h1000 * p, ACC_LOAD, PRIV_S, 0, old_pa[s][p], `DZ_SIZE_4K, 0,
              $sformatf("space %0d page %0d before the fences", s, p));
  end

  // Remap every page, then fence each space by ASID, the fences spread over the cores
  for (int s = 0; s < SPACES; s++)
    for (int p = 0; p < PAGES; p++)
      void'(pt_map(PT_SV39, roots[s], va + 64'h1000 * p, new_pa[s][p], 0, PTE_LEAF_RWX, cycle));
  $display("[%0d] sweep_filter_full: %0d ASID-wide fences back to back", cycle, SPACES);
  for (int s = 0; s < SPACES; s++)
    fence_ids[s] =
        fence_push(s % NUM_CORES, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, asids[s], 0, 0, 0));

  // Read each space as soon as its fence is done, while the later fences still run
  for (int s = 0; s < SPACES; s++) begin
    wait_fence(fence_ids[s]);
    set_ctx(0, ctx_make(pt_atp(PT_SV39, roots[s], asids[s]), 0, 0));
    ids.delete();
    for (int p = 0; p < PAGES; p++) begin
      issue(0, SIDE_D, va + 64'h1000 * p + 64'h8, ACC_LOAD, PRIV_S, 0, id);
      ids.push_back(id);
    end
    foreach (ids[p]) begin
      wait_req(ids[p]);
      expect_ok(ids[p], new_pa[s][p], `DZ_SIZE_4K, 0, $sformatf(
                "space %0d page %0d after its fence", s, p));
      expect_model(ids[p], $sformatf("space %0d page %0d after its fence (model)", s, p));
    end
  end
  wait_idle();

  // Check the stimulus: a fifth fence came within one sweep of the first, so the four filter
  // entries could not all have retired
  first_accept = fences[fence_ids[0]].accept_cycle;
  fifth_accept = fences[fence_ids[4]].accept_cycle;
  $display(
      "[%0d] sweep_filter_full: fences accepted from cycle %0d, the fifth at %0d, the last at %0d",
      cycle, first_accept, fifth_accept, fences[fence_ids[SPACES-1]].accept_cycle);
  check(fifth_accept - first_accept < (64'h1 << SET_BITS), $sformatf(
        "fifth fence accepted %0d cycles after the first, within one sweep of %0d sets",
        fifth_accept - first_accept,
        1 << SET_BITS
        ));

  // Every space again, from the TLBs or from walks
  for (int s = 0; s < SPACES; s++) begin
    set_ctx(0, ctx_make(pt_atp(PT_SV39, roots[s], asids[s]), 0, 0));
    for (int p = 0; p < PAGES; p++)
    check_map(0, SIDE_D, va + 64'h1000 * p + 64'h10, ACC_LOAD, PRIV_S, 0, new_pa[s][p], `DZ_SIZE_4K,
              0, $sformatf("space %0d page %0d at the end", s, p));
  end
endtask

// Sweep fences from every core at once, more than the filter holds, with slow memory and a load on
// every port, so that sweep installs meet a full filter in every slice
localparam int SFI_SPACES = 8;
localparam int SFI_PAGES = 16;
localparam int SFI_ROUNDS = 3;
localparam int SFI_TARGET = 300;
localparam longint unsigned SFI_VA = 64'h0000_0000_5a00_0000;

longint unsigned sfi_roots[SFI_SPACES];
int sfi_asids[SFI_SPACES];
longint unsigned sfi_pa[SFI_SPACES][SFI_PAGES];
int sfi_home[MAX_CORES];
bit sfi_running = 1'b0;
int sfi_load_requests = 0;
int sfi_probes = 0;

// Load held on a core while it probes a space other than its own
bit sfi_hold[MAX_CORES];
bit sfi_probing[MAX_CORES];

function automatic longint unsigned sfi_page_va(int page);
  return SFI_VA + 64'h1000 * page;
endfunction

function automatic longint unsigned sfi_page_pa(int space, int page, int round);
  return 64'h3_0000_0000 + 64'h1000_0000 * round + 64'h10_0000 * space + 64'h1000 * page;
endfunction

// Run a core in one of the test's address spaces
task automatic sfi_set_space(int core, int space);
  set_ctx(core, ctx_make(pt_atp(PT_SV39, sfi_roots[space], sfi_asids[space]), 0, 0));
endtask

// Load one port with the pages of its core's address space until the test stops it
task automatic sfi_port(int core, int side);
  int id;
  tick($urandom_range(7));
  while (sfi_running) begin
    int page = $urandom_range(SFI_PAGES - 1);
    while (sfi_hold[core] && sfi_running) tick();
    if (!sfi_running) break;
    issue(core, side, sfi_page_va(page) + 64'h40 * side, side == SIDE_I ? ACC_FETCH : ACC_LOAD,
          PRIV_S, 0, id);
    sfi_load_requests++;
    tick($urandom_range(6, 2));
  end
endtask

// Once a fence is done, read every page of its space from the issuing core and expect the new
// mapping. A core that runs another space switches to the fenced one for the probe, with its load
// held, and back. Probes of one core take turns, so a probe can start a little after its done.
task automatic sfi_after_fence(int fence_id, int space, int round);
  int core = space % NUM_CORES;
  int home = sfi_home[core];
  int ids[$];
  int id;
  longint unsigned done_cycle;
  longint unsigned start;
  wait_fence(fence_id);
  done_cycle = fences[fence_id].done_cycle;

  // Take the core's probe turn
  while (sfi_probing[core]) tick();
  sfi_probing[core] = 1'b1;
  start = cycle;
  if (space != home) begin
    sfi_hold[core] = 1'b1;
    sfi_set_space(core, space);
  end

  // Read every page of the fenced space
  for (int p = 0; p < SFI_PAGES; p++) begin
    issue(core, SIDE_D, sfi_page_va(p) + 64'h8, ACC_LOAD, PRIV_S, 0, id);
    ids.push_back(id);
  end
  foreach (ids[p]) begin
    wait_req(ids[p]);
    expect_ok(ids[p], sfi_pa[space][p], `DZ_SIZE_4K, 0, $sformatf(
              "round %0d space %0d page %0d right after fence %0d", round, space, p, fence_id));
    expect_model(
        ids[p], $sformatf(
        "round %0d space %0d page %0d right after fence %0d (model)", round, space, p, fence_id));
  end

  // Return the core to its own space and release the load
  if (space != home) begin
    sfi_set_space(core, home);
    sfi_hold[core] = 1'b0;
  end
  sfi_probing[core] = 1'b0;
  sfi_probes++;
  $display(
      "[%0d] sweep_filter_install_full: round %0d space %0d read on core %0d after fence %0d, done at %0d, probe from %0d%s",
      cycle, round, space, core, fence_id, done_cycle, start,
      space != home ? " with the context switched" : "");
endtask

task automatic test_sweep_filter_install_full();
  int depth = (2 * NUM_CORES > SFI_SPACES ? 2 * NUM_CORES : SFI_SPACES) / NUM_CORES;
  int drain_max = 0;
  int slices_hit[int];
  int fence_ids[$];
  int fence_space[$];
  int figure_max = 0;
  int installs_full;
  int flushes_full;
  int installs;
  int flushes;

  // Slow memory and distinct drain times
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = 50;
    axi_cfg[s].r_latency_max = 70;
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    drain_delay[c] = 4 + 2 * c;
    if (drain_delay[c] > drain_max) drain_max = drain_delay[c];
  end

  // Map every space; its pages reach every slice
  for (int s = 0; s < SFI_SPACES; s++) begin
    sfi_roots[s] = pt_new_root(PT_SV39);
    sfi_asids[s] = corner_id();
    for (int p = 0; p < SFI_PAGES; p++) begin
      sfi_pa[s][p] = sfi_page_pa(s, p, 0);
      void'(pt_map(PT_SV39, sfi_roots[s], sfi_page_va(p), sfi_pa[s][p], 0, PTE_LEAF_RWX, cycle));
    end
  end
  for (int p = 0; p < SFI_PAGES; p++) slices_hit[slice_of(sfi_page_va(p))] = 1;
  check(slices_hit.num() == NUM_SLICES, $sformatf(
        "sweep_filter_install_full: the pages reach %0d of %0d slices", slices_hit.num(), NUM_SLICES
        ));

  // Fill the L2 and the L1s from every space, each from the core that fences it first
  $display(
      "[%0d] sweep_filter_install_full: filling %0d spaces of %0d pages, %0d fences per core per round",
      cycle, SFI_SPACES, SFI_PAGES, depth);
  for (int s = 0; s < SFI_SPACES; s++) begin
    int core = s % NUM_CORES;
    sfi_set_space(core, s);
    sfi_home[core] = s;
    for (int p = 0; p < SFI_PAGES; p++) begin
      check_map(core, SIDE_D, sfi_page_va(p), ACC_LOAD, PRIV_S, 0, sfi_pa[s][p], `DZ_SIZE_4K, 0,
                $sformatf("space %0d page %0d before the fences", s, p));
      check_map(core, SIDE_I, sfi_page_va(p), ACC_FETCH, PRIV_S, 0, sfi_pa[s][p], `DZ_SIZE_4K, 0,
                $sformatf("space %0d page %0d fetched before the fences", s, p));
    end
  end
  dz_probe_pkg::filter_clear();
  dz_probe_pkg::filter_count_on = 1'b1;
  for (int c = 0; c < NUM_CORES; c++) begin
    sfi_hold[c] = 1'b0;
    sfi_probing[c] = 1'b0;
  end
  sfi_probes = 0;

  for (int round = 1; round <= SFI_ROUNDS; round++) begin
    // Remap every page of every space
    for (int s = 0; s < SFI_SPACES; s++)
    for (int p = 0; p < SFI_PAGES; p++) begin
      sfi_pa[s][p] = sfi_page_pa(s, p, round);
      void'(pt_map(PT_SV39, sfi_roots[s], sfi_page_va(p), sfi_pa[s][p], 0, PTE_LEAF_RWX, cycle));
    end

    // Start the load on every port
    sfi_running = 1'b1;
    for (int port = 0; port < 2 * NUM_CORES; port++) begin
      fork
        automatic int core = port / 2;
        automatic int side = port % 2;
        sfi_port(core, side);
      join_none
    end
    tick(100);

    // Queue the fences on every core at once, every space at least once
    fence_ids.delete();
    fence_space.delete();
    $display("[%0d] sweep_filter_install_full: round %0d, %0d ASID-wide fences from %0d cores",
             cycle, round, depth * NUM_CORES, NUM_CORES);
    for (int n = 0; n < depth; n++)
    for (int c = 0; c < NUM_CORES; c++) begin
      int space = (n * NUM_CORES + c) % SFI_SPACES;
      fence_space.push_back(space);
      fence_ids.push_back(fence_push(
                          c, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, sfi_asids[space], 0, 0, 0)));
    end
    foreach (fence_ids[i]) begin
      fork
        automatic int id = fence_ids[i];
        automatic int space = fence_space[i];
        automatic int r = round;
        sfi_after_fence(id, space, r);
      join_none
    end
    foreach (fence_ids[i]) wait_fence(fence_ids[i]);

    // Stop the load and let the reads after each fence finish
    tick(200);
    sfi_running = 1'b0;
    wait fork;
    wait_idle();

    // Each fence counted from the first cycle its core could present it, less the slowest drain.
    // A core that waits for a done pulse can present its next fence in the cycle of the pulse.
    for (int c = 0; c < NUM_CORES; c++) begin
      longint unsigned previous_done = 0;
      foreach (fence_ids[i]) begin
        fence_rec_t rec = fences[fence_ids[i]];
        longint unsigned start;
        int figure;
        if (rec.core != c) continue;
        start  = rec.present_cycle > previous_done ? rec.present_cycle : previous_done;
        figure = int'(rec.done_cycle - start) - drain_max;
        if (figure > figure_max) figure_max = figure;
        check(figure <= SFI_TARGET, $sformatf(
              "round %0d fence %0d of core %0d: %0d cycles beyond the slowest drain, target %0d",
              round,
              fence_ids[i],
              c,
              figure,
              SFI_TARGET
              ));
        previous_done = rec.done_cycle;
      end
    end

    // Every space from every side at its new mapping
    for (int s = 0; s < SFI_SPACES; s++) begin
      int core = s % NUM_CORES;
      if (sfi_home[core] != s) begin
        sfi_set_space(core, s);
        sfi_home[core] = s;
      end
      for (int p = 0; p < SFI_PAGES; p++) begin
        int id;
        translate(core, SIDE_I, sfi_page_va(p) + 64'h10, ACC_FETCH, PRIV_S, 0, id);
        expect_ok(id, sfi_pa[s][p], `DZ_SIZE_4K, 0, $sformatf(
                  "round %0d space %0d page %0d fetched after the fences", round, s, p));
        expect_model(id, $sformatf(
                     "round %0d space %0d page %0d fetched after the fences (model)", round, s, p));
        translate(core, SIDE_D, sfi_page_va(p) + 64'h18, ACC_LOAD, PRIV_S, 0, id);
        expect_ok(id, sfi_pa[s][p], `DZ_SIZE_4K, 0, $sformatf(
                  "round %0d space %0d page %0d loaded after the fences", round, s, p));
      end
    end
    check(sfi_probes == round * fence_ids.size(), $sformatf(
          "sweep_filter_install_full: round %0d, %0d fenced spaces read right after their fences, expected %0d",
          round,
          sfi_probes - (round - 1) * fence_ids.size(),
          fence_ids.size()
          ));
    $display(
        "[%0d] sweep_filter_install_full: round %0d done, %0d load requests so far, longest fence %0d cycles beyond drain",
        cycle, round, sfi_load_requests, figure_max);
  end

  // Report the filter events of every slice and require installs attempted while full
  installs = dz_probe_pkg::filter_total(dz_probe_pkg::filter_installs);
  installs_full = dz_probe_pkg::filter_total(dz_probe_pkg::filter_installs_full);
  flushes = dz_probe_pkg::filter_total(dz_probe_pkg::filter_flushes);
  flushes_full = dz_probe_pkg::filter_total(dz_probe_pkg::filter_flushes_full);
  foreach (dz_probe_pkg::filter_full_cycles[path])
    $display(
        "[%0d] sweep_filter_install_full: %s: %0d installs, %0d flushes, %0d sweeps met a full filter, %0d cycles full",
        cycle,
        path,
        dz_probe_pkg::filter_installs[path],
        dz_probe_pkg::filter_flushes[path],
        dz_probe_pkg::filter_flushes_full[path],
        dz_probe_pkg::filter_full_cycles[path]
    );
  $display(
      "[%0d] sweep_filter_install_full: %0d installs, %0d flushes, %0d sweep installs attempted while the filter was full, %0d installed while full",
      cycle, installs, flushes, flushes_full, installs_full);
  check(flushes_full > 0, $sformatf(
        "sweep_filter_install_full: %0d sweep installs attempted while a filter was full, at least 1",
        flushes_full
        ));
  check(dz_probe_pkg::filter_engines(dz_probe_pkg::filter_flushes_full) == NUM_SLICES, $sformatf(
        "sweep_filter_install_full: %0d of %0d slices had a sweep meet a full filter",
        dz_probe_pkg::filter_engines(
            dz_probe_pkg::filter_flushes_full
        ),
        NUM_SLICES
        ));
  check(installs_full == 0, $sformatf(
        "sweep_filter_install_full: %0d entries installed into a full filter, none expected",
        installs_full
        ));
  $display(
      "[%0d] sweep_filter_install_full: %0d load requests, longest fence %0d cycles beyond drain",
      cycle, sfi_load_requests, figure_max);
endtask
