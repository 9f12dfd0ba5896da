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
    fence_ids[s] = fence_push(s % NUM_CORES, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, asids[s], 0, 0, 0
                              ));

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
  $display("[%0d] sweep_filter_full: fences accepted from cycle %0d, the fifth at %0d, the last at %0d",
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
      check_map(0, SIDE_D, va + 64'h1000 * p + 64'h10, ACC_LOAD, PRIV_S, 0, new_pa[s][p],
                `DZ_SIZE_4K, 0, $sformatf("space %0d page %0d at the end", s, p));
  end
endtask
