// HFENCE tests without two-stage translation, included in tb_top

// Walk and PTE-read counters, read together
task automatic walk_counts(output longint unsigned walks, output longint unsigned reads);
  apb_counter(`DZ_CNT_WALKS, walks);
  apb_counter(`DZ_CNT_PTE_READS, reads);
endtask

// Fetch pages the L2 holds from the ITLB of core 0 and check that none is walked again
task automatic probe_held(string what, longint unsigned va[$], longint unsigned pa[$]);
  int id;
  longint unsigned walks_before;
  longint unsigned reads_before;
  longint unsigned walks_after;
  longint unsigned reads_after;
  walk_counts(walks_before, reads_before);
  foreach (va[i]) begin
    translate(0, SIDE_I, va[i], ACC_FETCH, PRIV_S, 0, id);
    expect_ok(id, pa[i], `DZ_SIZE_4K, 0, {what, ": fetch of a held page"});
  end
  walk_counts(walks_after, reads_after);
  $display("[%0d] hfence_no_hyp: %s, %0d fetches, %0d walks, %0d PTE reads", cycle, what, va.size(),
           walks_after - walks_before, reads_after - reads_before);
  check(walks_after == walks_before && reads_after == reads_before, $sformatf(
        "%s: %0d walks and %0d PTE reads for pages the L2 held, expected none", what,
        walks_after - walks_before, reads_after - reads_before));
endtask

// Issue fences from both cores at once and wait for every done pulse
task automatic fence_both(fence_t fence, int count);
  int ids[$];
  for (int k = 0; k < count; k++) ids.push_back(fence_push(k % NUM_CORES, fence));
  foreach (ids[k]) wait_fence(ids[k]);
endtask

// HFENCE.VVMA and HFENCE.GVMA of every kind leave the V=0 translations of the L2 in place
task automatic test_hfence_no_hyp();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned base = 64'h0000_0000_4400_0000;
  longint unsigned pa_base = 64'h7_2000_0000;
  longint unsigned va[8][$];
  longint unsigned pa[8][$];
  longint unsigned new_pa;
  int id;
  if (HYP_EN != 0) begin
    check(1'b0, "hfence_no_hyp needs a build with HYP_EN=0");
    return;
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));

  // Map eight groups of pages and load them into the L2 from the DTLB of core 0
  for (int g = 0; g < 8; g++) begin
    for (int k = 0; k < 8; k++) begin
      va[g].push_back(base + 64'h10_0000 * g + 64'h1000 * k);
      pa[g].push_back(pa_base + 64'h10_0000 * g + 64'h1000 * k);
      void'(pt_map(PT_SV48, root, va[g][k], pa[g][k], 0, PTE_LEAF_RWX, cycle));
    end
  end
  foreach (va[g]) begin
    foreach (va[g][k]) begin
      translate(0, SIDE_D, va[g][k], ACC_LOAD, PRIV_S, 0, id);
      expect_ok(id, pa[g][k], `DZ_SIZE_4K, 0, "hfence_no_hyp: load");
    end
  end

  // Check that ITLB misses are served by the L2 fills of the DTLB
  probe_held("no fence", va[0], pa[0]);

  // Fence one page, an ASID, a guest-physical page, one VMID and every VMID
  do_fence(0, fence_make(`DZ_FENCE_HVVMA, va[1][2], 0, 1, 1, 0, 0, 0), id);
  probe_held("HFENCE.VVMA address", va[1], pa[1]);
  do_fence(0, fence_make(`DZ_FENCE_HVVMA, 0, 1, 0, 1, 0, 0, 0), id);
  probe_held("HFENCE.VVMA ASID", va[2], pa[2]);
  do_fence(0, fence_make(`DZ_FENCE_HGVMA, va[3][0], 0, 4, 0, 0, 0, 0), id);
  probe_held("HFENCE.GVMA address", va[3], pa[3]);
  fence_both(fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 5, 0), 6);
  probe_held("six HFENCE.GVMA of one VMID", va[4], pa[4]);
  do_fence(0, fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 0, 0, 1), id);
  probe_held("HFENCE.GVMA all", va[5], pa[5]);
  do_fence(1, fence_make(`DZ_FENCE_HVVMA, 0, 1, 0, 0, 1, 0, 1), id);
  probe_held("HFENCE.VVMA all", va[6], pa[6]);

  // Remap one page and check that an SFENCE.VMA still removes it
  new_pa = pa[7][3] + 64'h80_0000;
  void'(pt_map(PT_SV48, root, va[7][3], new_pa, 0, PTE_LEAF_RWX, cycle));
  do_fence(0, fence_make(`DZ_FENCE_SFENCE, va[7][3], 0, 1, 1, 0, 0, 0), id);
  translate(0, SIDE_I, va[7][3], ACC_FETCH, PRIV_S, 0, id);
  expect_ok(id, new_pa, `DZ_SIZE_4K, 0, "hfence_no_hyp: SFENCE.VMA after the HFENCEs");
endtask
