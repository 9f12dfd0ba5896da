// L2 slice tests

// Word layout of the set array at four slices, for fault injection: the tag of the VPN bits above
// the slice and set bits, then ASID, VMID, V, stage-1 Bare, domain and global, then the
// translation, then the parity bits of the two halves. Bits from 128 up sit in the 256x34 macro.
localparam int L2_TAG_W = `DZ_VPN_W - 10;
localparam int L2_TAG_HALF_W = L2_TAG_W + `DZ_ASID_W + `DZ_VMID_W + 3 + `DZ_DOMAIN_W;
localparam int L2_WORD_W = L2_TAG_HALF_W + `DZ_PPN_W + `DZ_PBMT_W + `DZ_PERM_W + `DZ_GPERM_W +
    `DZ_SIZE_W + 2;
localparam int L2_PARITY_TAG = L2_WORD_W - 2;
localparam int L2_MAIN_W = 128;

longint unsigned next_page = 64'h0000_0001_0000_0000;
longint unsigned next_va = 64'h0000_0010_0000_0000;

// Take a fresh physical region
function automatic longint unsigned fresh_pa(longint unsigned bytes);
  longint unsigned base = (next_page + bytes - 1) & ~(bytes - 1);
  next_page = base + bytes;
  return base;
endfunction

// Take a fresh virtual region that starts in this slice; small regions take a 16-page block
// because moving a page into this slice changes its two low VPN bits
function automatic longint unsigned fresh_va(longint unsigned bytes);
  longint unsigned span = (bytes < 64'h1_0000) ? 64'h1_0000 : bytes;
  longint unsigned base = (next_va + span - 1) & ~(span - 1);
  next_va = base + span;
  return here(base);
endfunction

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

// Pick a free port and slot, waiting when all are busy
task automatic free_slot(output int port, output int slot);
  int start = $urandom_range(63);
  forever begin
    for (int n = 0; n < 64; n++) begin
      int key = (start + n) % 64;
      if (!slot_busy[key]) begin
        port = key / 4;
        slot = key % 4;
        return;
      end
    end
    @(posedge clk);
  end
endtask

// Single-stage misses, hits and their latency
task automatic test_basic();
  longint unsigned root48 = pt_new_root(PT_SV48);
  longint unsigned root39 = pt_new_root(PT_SV39);
  ref_ctx_t c48 = make_ctx(pt_atp(PT_SV48, root48, 5), 0, 0);
  ref_ctx_t c39 = make_ctx(pt_atp(PT_SV39, root39, 6), 0, 0);
  longint unsigned va4k = fresh_va(64'h1000);
  longint unsigned va2m = fresh_va(64'h20_0000);
  longint unsigned va1g = fresh_va(64'h4000_0000);
  longint unsigned va_ro = fresh_va(64'h1000);
  longint unsigned va_user = fresh_va(64'h1000);
  longint unsigned va39 = fresh_va(64'h1000);
  int id;
  int reads;
  test_name = "basic";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root48, va4k, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(
      PT_SV48, root48, va2m & ~64'h1f_ffff, fresh_pa(64'h20_0000), 1, PTE_LEAF_RWX, cycle
  ));
  void'(pt_map(
      PT_SV48,
      root48,
      va1g & ~64'h3fff_ffff,
      fresh_pa(
          64'h4000_0000
      ),
      2,
      PTE_LEAF_RWX | PTE_PBMT_NC,
      cycle
  ));
  void'(pt_map(PT_SV48, root48, va_ro, fresh_pa(64'h1000), 0, PTE_V | PTE_R | PTE_A, cycle));
  void'(pt_map(PT_SV48, root48, va_user, fresh_pa(64'h1000), 0, PTE_LEAF_URWX, cycle));
  void'(pt_map(PT_SV39, root39, va39, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));

  // Miss then hit on each page size
  id = send(1, 0, va4k, ACC_LOAD, PRIV_S, 0, c48, 0, 0);
  drain();
  reads = ar_count;
  id = send(1, 1, va4k, ACC_LOAD, PRIV_S, 0, c48, 0, 0);
  drain();
  pass_check(ar_count == reads, "4K hit reads no memory");
  pass_check(answer_latency(id) == 2, $sformatf("4K hit latency %0d", answer_latency(id)));

  id = send(2, 0, va2m + 64'h5000, ACC_STORE, PRIV_S, 0, c48, 0, 0);
  drain();
  reads = ar_count;
  id = send(2, 1, here(va2m + 64'h1_7000), ACC_FETCH, PRIV_S, 0, c48, 0, 0);
  drain();
  pass_check(ar_count == reads, "2M hit reads no memory");
  pass_check(answer_latency(id) == 2, $sformatf("2M hit latency %0d", answer_latency(id)));

  id = send(3, 0, here(va1g + 64'h1234_5000), ACC_LOAD, PRIV_S, 0, c48, 0, 0);
  drain();
  reads = ar_count;
  id = send(3, 1, here(va1g + 64'h2345_6000), ACC_AMO, PRIV_S, 0, c48, 0, 0);
  drain();
  pass_check(ar_count == reads, "1G hit reads no memory");

  // Permission failures on a hit become walks that fault
  id = send(4, 0, va_ro, ACC_LOAD, PRIV_S, 0, c48, 0, 0);
  drain();
  reads = ar_count;
  id = send(4, 1, va_ro, ACC_STORE, PRIV_S, 0, c48, 0, 0);
  drain();
  pass_check(ar_count > reads, "store to a read-only hit walks again");
  pass_check(reqs_all[id].fault == FAULT_PAGE, "store to a read-only page faults");
  id = send(5, 0, va_user, ACC_LOAD, PRIV_U, 0, c48, 0, 0);
  drain();
  id = send(5, 1, va_user, ACC_LOAD, PRIV_S, 0, c48, 0, 0);
  drain();
  pass_check(reqs_all[id].fault == FAULT_PAGE, "supervisor load of a user page without SUM");

  // Another ASID, another format, another domain
  id = send(6, 0, va39, ACC_LOAD, PRIV_S, 0, c39, 1, 0);
  drain();
  reads = ar_count;
  id = send(6, 1, va39, ACC_LOAD, PRIV_S, 0, c39, 2, 0);
  drain();
  pass_check(ar_count > reads, "other domain misses");

  // A nofill request never hits and fills nothing
  reads = ar_count;
  id = send(7, 0, va4k, ACC_LOAD, PRIV_S, 0, c48, 0, 1);
  drain();
  pass_check(ar_count > reads, "nofill request walks");
  pass_check(!reqs_all[id].fill, "nofill response has fill clear");
endtask

// Merged misses whose primary faults in each way
task automatic test_merge_fault();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 9), 0, 0);
  for (int kind = 0; kind < 3; kind++) begin
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned leaf;
    int merges = merge_count;
    int walks = walk_count;
    int primary;
    int waiter;
    if (kind == 0) test_name = "merge_fault_permission";
    else if (kind == 1) test_name = "merge_fault_invalid";
    else test_name = "merge_fault_axi_error";
    $display("tb_l2_slice: running %s", test_name);
    leaf = pt_map(
        PT_SV48,
        root,
        va,
        fresh_pa(
            64'h1000
        ),
        0,
        kind == 0 ? (PTE_V | PTE_R | PTE_A) : PTE_LEAF_RWX,
        cycle
    );
    if (kind == 1) mem_write(leaf, 64'd0, cycle);
    if (kind == 2) mem_set_error(leaf, MEM_RESP_SLVERR);
    primary = send(8, 0, va, ACC_STORE, PRIV_S, 0, c, 0, 0);
    waiter  = send(9, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    drain();
    pass_check(merge_count == merges + 1, "second miss merged");
    pass_check(reqs_all[primary].answered && reqs_all[waiter].answered, "both answered");
    pass_check(reqs_all[primary].fault == (kind == 2 ? FAULT_ACCESS : FAULT_PAGE),
               "primary fault kind");
    if (kind == 0) begin
      pass_check(walk_count == walks + 1, "waiter hits the fill of a faulting primary");
      pass_check(reqs_all[waiter].fault == FAULT_NONE, "waiter load succeeds");
    end else begin
      pass_check(reqs_all[waiter].fault == reqs_all[primary].fault, "waiter faults the same");
    end
    if (kind == 2) mem_set_error(leaf, MEM_RESP_OKAY);
  end
endtask

// Two walks that end in one superpage fill it once
task automatic test_superpage_once();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 11), 0, 0);
  longint unsigned va = fresh_va(64'h20_0000) & ~64'h1f_ffff;
  int held = 0;
  int reads;
  int id;
  test_name = "superpage_once";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va, fresh_pa(64'h20_0000), 1, PTE_LEAF_RWX | PTE_G, cycle));
  id = send(10, 0, here(va + 64'h3000), ACC_LOAD, PRIV_S, 0, c, 0, 0);
  id = send(11, 0, here(va + 64'h8000), ACC_LOAD, PRIV_S, 0, c, 0, 0);
  c.satp = pt_atp(PT_SV48, root, 12);
  id = send(12, 0, here(va + 64'h1_0000), ACC_LOAD, PRIV_S, 0, c, 0, 0);
  drain();
  for (int i = 0; i < 32; i++) begin
    if (dut.u_pipe.u_compare.u_lookup.u_sp_array.valid_reg[i] &&
        dut.u_pipe.u_compare.u_lookup.u_sp_array.vpn_reg[i] == ((va >> 12) & ((64'h1 << `DZ_VPN_W) - 1)))
      held++;
  end
  pass_check(held == 1, $sformatf("superpage held %0d times", held));
  reads = ar_count;
  id = send(13, 0, here(va + 64'h9_0000), ACC_LOAD, PRIV_S, 0, c, 0, 0);
  drain();
  pass_check(ar_count == reads, "superpage hit after the fills");
endtask

// Fills interleaved with lookups of the same and other sets
task automatic test_interleave();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 13), 0, 0);
  longint unsigned pages[$];
  longint unsigned base = fresh_va(64'h1_0000_0000);
  test_name = "fill_lookup_interleave";
  $display("tb_l2_slice: running %s", test_name);
  axi_cfg[SLICE_ID].r_latency_min = 1;
  axi_cfg[SLICE_ID].r_latency_max = 3;
  for (int i = 0; i < 12; i++) begin
    longint unsigned va = here(base + i * 64'h40_0000);
    pages.push_back(va);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  end
  for (int i = 0; i < 8; i++) begin
    longint unsigned va = here(base + 64'h8000 + i * 64'h4000);
    pages.push_back(va);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  end
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < pages.size(); i++) begin
      int port;
      int slot;
      free_slot(port, slot);
      void'(send(port, slot, pages[(i*7+round*3)%pages.size()], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    end
  end
  drain();
  settle_memory();
endtask

// A lookup right behind a fill reads the written way before the macro holds it
task automatic test_fill_bypass();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 17), 0, 0);
  longint unsigned va_q = fresh_va(64'h1000);
  longint unsigned va_p = here(va_q + 64'h40_0000);
  longint unsigned pa_new = fresh_pa(64'h1000);
  longint unsigned leaf_q;
  longint unsigned leaf_p;
  int id_p;
  int guard = 0;
  test_name = "fill_bypass";
  $display("tb_l2_slice: running %s", test_name);
  leaf_q = pt_map(PT_SV48, root, va_q, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle);
  leaf_p = pt_map(PT_SV48, root, va_p, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle);

  // Put the old page in the first way of an empty set, then clear the set
  fence(FENCE_SFENCE, va_q, 0, 1, 17, 0, 0, 0);
  wait_fences();
  void'(send(6, 2, va_q, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  edit_pte(leaf_q, pt_make_pte(pa_new, PTE_LEAF_RWX));
  fence(FENCE_SFENCE, va_q, 0, 1, 17, 0, 0, 0);
  wait_fences();

  // Fill the other page into that way while the old page is looked up every cycle
  id_p = send(6, 3, va_p, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  while (!(arvalid && arready && araddr == leaf_p) && guard < 1000) begin
    @(posedge clk);
    guard++;
  end
  for (int n = 0; n < 32 && !reqs_all[id_p].answered; n++) begin
    void'(send(8 + n % 8, n / 8, va_q, ACC_LOAD, PRIV_S, 0, c, 0, 0));
    @(posedge clk);
  end
  drain();
  for (int id = id_p + 1; id < next_id; id++) begin
    if (reqs_all[id].fill)
      pass_check(reqs_all[id].ppn == (pa_new >> 12), $sformatf("request %0d sees the new page", id
                 ));
  end
endtask

// A fence meets a walk's fill at every cycle offset
task automatic test_fence_race();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 14), 0, 0);
  test_name = "fence_fill_race";
  $display("tb_l2_slice: running %s", test_name);
  for (int offset = 0; offset < 24; offset++) begin
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned pa_new = fresh_pa(64'h1000);
    longint unsigned leaf = pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle);
    int first;
    int second;
    int guard = 0;
    first = send(14, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    while (!(arvalid && arready && araddr == leaf) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(offset);
    edit_pte(leaf, pt_make_pte(pa_new, PTE_LEAF_RWX));
    fence(FENCE_SFENCE, va, 0, 1, 14, 0, 0, 0);
    wait_fences();
    second = send(15, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    drain();
    pass_check(reqs_all[second].ppn == (pa_new >> 12), $sformatf(
               "offset %0d: lookup after the fence sees the new page", offset));
    if (reqs_all[first].fill && reqs_all[first].answer_cycle > fences_all[$].ack_cycle)
      pass_check(reqs_all[first].ppn == (pa_new >> 12), "filled answer after the fence is new");
  end
endtask

// Slow memory keeps every MSHR busy while hits pass
task automatic test_slow_memory();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 15), 0, 0);
  longint unsigned hot[$];
  int retries = retry_count;
  int worst = 0;
  test_name = "slow_memory_hits";
  $display("tb_l2_slice: running %s", test_name);
  for (int i = 0; i < 4; i++) begin
    longint unsigned va = fresh_va(64'h1000);
    hot.push_back(va);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    void'(send(12 + i, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  end
  drain();
  axi_cfg[SLICE_ID].r_latency_min = 300;
  axi_cfg[SLICE_ID].r_latency_max = 300;
  for (int i = 0; i < 24; i++) begin
    longint unsigned va = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    void'(send(i / 2, i % 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  end
  wait_cycles(100);
  for (int i = 0; i < 16; i++) begin
    int id = send(12 + i % 4, 1 + (i / 4) % 3, hot[i%4], ACC_LOAD, PRIV_S, 0, c, 0, 0);
    while (!reqs_all[id].answered) @(posedge clk);
    if (answer_latency(id) > worst) worst = answer_latency(id);
  end
  pass_check(worst == 2, $sformatf("hits behind busy MSHRs take %0d cycles", worst));
  pass_check(retry_count > retries, "misses beyond the MSHRs were retried");
  drain();
  settle_memory();
endtask

// Two ways of one set fail parity in one lookup and are counted as two errors
task automatic test_parity_ways();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 75), 0, 0);
  longint unsigned base = fresh_va(64'h100_0000) & ~64'hff_ffff;
  longint unsigned pages[2];
  int set;
  int events;
  int ways;
  int reads;
  test_name = "parity_ways";
  $display("tb_l2_slice: running %s", test_name);
  for (int i = 0; i < 2; i++) begin
    pages[i] = here(base + i * 64'h40_0000);
    void'(pt_map(PT_SV48, root, pages[i], fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  end
  set = set_of_va(pages[0]);
  pass_check(set_of_va(pages[1]) == set, "pages share one set");
  flush_all();

  // Fill both pages, then flip one parity-covered bit in every way of the set
  for (int i = 0; i < 2; i++) begin
    void'(send(12, 0, pages[i], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
  end
  dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70];
  dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70];
  dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70];
  dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70];

  // Look one page up: one event, two errors, and a walk
  events = parity_count;
  ways = parity_way_count;
  reads = ar_count;
  void'(send(12, 1, pages[0], ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  $display("tb_l2_slice: %s: %0d events, %0d ways", test_name, parity_count - events,
           parity_way_count - ways);
  pass_check(parity_count == events + 1, "one parity event for the lookup");
  pass_check(parity_way_count == ways + 2, "both failing ways counted");
  pass_check(ar_count > reads, "the page is walked again");

  // Look the other page up: its way was cleared by the same lookup, so no new error
  ways = parity_way_count;
  void'(send(12, 2, pages[1], ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(parity_way_count == ways, "a cleared way is not counted again");
endtask

// A parity error invalidates the way and forces a walk
task automatic test_parity();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 16), 0, 0);
  longint unsigned va = fresh_va(64'h1000);
  int set = set_of_va(va);
  int errors = parity_count;
  int reads;
  test_name = "parity";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(send(1, 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70];
  dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70];
  dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70];
  dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70];
  reads = ar_count;
  void'(send(1, 3, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(parity_count > errors, "parity error reported");
  pass_check(ar_count > reads, "parity error forces a walk");
  reads = ar_count;
  void'(send(1, 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(ar_count == reads, "refilled entry hits");
endtask

// Sweeps and full flushes
task automatic test_sweep();
  longint unsigned root_a = pt_new_root(PT_SV48);
  longint unsigned root_b = pt_new_root(PT_SV48);
  ref_ctx_t ca = make_ctx(pt_atp(PT_SV48, root_a, 20), 0, 0);
  ref_ctx_t cb = make_ctx(pt_atp(PT_SV48, root_b, 21), 0, 0);
  longint unsigned va_a = fresh_va(64'h1000);
  longint unsigned va_b = fresh_va(64'h1000);
  longint unsigned leaf_a;
  longint unsigned pa_new = fresh_pa(64'h1000);
  int reads;
  int id;
  test_name = "sweep";
  $display("tb_l2_slice: running %s", test_name);
  leaf_a = pt_map(PT_SV48, root_a, va_a, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle);
  void'(pt_map(PT_SV48, root_b, va_b, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(send(2, 2, va_a, ACC_LOAD, PRIV_S, 0, ca, 0, 0));
  void'(send(2, 3, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0));
  drain();

  // ASID-wide fence sweeps one address space only
  edit_pte(leaf_a, pt_make_pte(pa_new, PTE_LEAF_RWX));
  fence(FENCE_SFENCE, 0, 1, 0, 20, 0, 0, 0);
  wait_fences();
  pass_check(sweep_active, "sweep running");
  id = send(2, 2, va_a, ACC_LOAD, PRIV_S, 0, ca, 0, 0);
  drain();
  pass_check(reqs_all[id].ppn == (pa_new >> 12), "swept ASID walks again");
  reads = ar_count;
  id = send(2, 3, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0);
  drain();
  pass_check(ar_count == reads, "other ASID still hits");

  // Five sweep fences fill the filter and flush
  for (int i = 0; i < 5; i++) fence(FENCE_SFENCE, 0, 1, 0, 30 + i, 0, 0, 0);
  wait_fences();
  reads = ar_count;
  id = send(2, 3, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0);
  drain();
  pass_check(reqs_all[id].fault == FAULT_NONE, "lookup after a flush");

  // Fence of everything
  id = send(2, 3, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0);
  drain();
  fence(FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0);
  wait_fences();
  reads = ar_count;
  id = send(2, 3, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0);
  drain();
  pass_check(ar_count > reads, "full fence clears every entry");
  while (sweep_active) @(posedge clk);
endtask

// Address fences with ranges
task automatic test_fence_range();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 22), 0, 0);
  longint unsigned base = fresh_va(64'h10_0000) & ~64'hf_ffff;
  longint unsigned leaves[$];
  longint unsigned pas[$];
  test_name = "fence_range";
  $display("tb_l2_slice: running %s", test_name);
  for (int i = 0; i < 32; i++) begin
    longint unsigned va = base + 64'h1000 * i;
    leaves.push_back(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  end
  for (int i = 0; i < 32; i++) begin
    longint unsigned va = base + 64'h1000 * i;
    if (here(va) == va) void'(send(3 + i / 16, 2 + (i / 4) % 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
  end
  for (int i = 5; i < 5 + 12; i++) begin
    longint unsigned pa = fresh_pa(64'h1000);
    pas.push_back(pa);
    edit_pte(leaves[i], pt_make_pte(pa, PTE_LEAF_RWX));
  end
  fence(FENCE_SFENCE, base + 64'h5000, 0, 12, 22, 0, 0, 0);
  wait_fences();
  for (int i = 5; i < 5 + 12; i++) begin
    longint unsigned va = base + 64'h1000 * i;
    if (here(va) == va) begin
      int id = send(5, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
      drain();
      pass_check(reqs_all[id].ppn == (pas[i-5] >> 12), $sformatf("page %0d of the range", i));
    end
  end
endtask

// Random traffic with backpressure, errors and PTE edits
task automatic test_random(int count);
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t ctxs[3];
  longint unsigned vas[$];
  longint unsigned leaves[$];
  test_name = "random";
  $display("tb_l2_slice: running %s", test_name);
  axi_cfg[SLICE_ID].ar_ready_pct = 60;
  axi_cfg[SLICE_ID].aw_ready_pct = 50;
  axi_cfg[SLICE_ID].w_ready_pct = 50;
  axi_cfg[SLICE_ID].r_latency_min = 2;
  axi_cfg[SLICE_ID].r_latency_max = 40;
  axi_cfg[SLICE_ID].b_latency_min = 1;
  axi_cfg[SLICE_ID].b_latency_max = 9;
  axi_cfg[SLICE_ID].reorder = 1'b1;
  present_gap_pct = 30;
  for (int i = 0; i < 3; i++) ctxs[i] = make_ctx(pt_atp(PT_SV48, root, 40 + i), 0, 0);
  ctxs[2].sum = 1'b1;
  for (int i = 0; i < 24; i++) begin
    longint unsigned va;
    longint unsigned bits = PTE_V | PTE_R | PTE_W | PTE_X | PTE_U;
    if ($urandom_range(1)) bits |= PTE_A;
    if ($urandom_range(1)) bits |= PTE_D;
    if ($urandom_range(3) == 0) bits |= PTE_G;
    if ($urandom_range(4) == 0) bits &= ~PTE_W;
    if (i % 6 == 5) begin
      va = fresh_va(64'h20_0000) & ~64'h1f_ffff;
      leaves.push_back(pt_map(PT_SV48, root, va, fresh_pa(64'h20_0000), 1, bits, cycle));
    end else begin
      va = fresh_va(64'h1000);
      leaves.push_back(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, bits, cycle));
    end
    vas.push_back(va);
  end
  mem_set_error(leaves[3], MEM_RESP_SLVERR);
  for (int n = 0; n < count; n++) begin
    int port;
    int slot;
    int pick = $urandom_range(vas.size() - 1);
    longint unsigned va = vas[pick];
    if (pick % 6 == 5) va = here(va + (64'h1000 * $urandom_range(511)));
    free_slot(port, slot);
    void'(send(
        port,
        slot,
        va,
        $urandom_range(
            3
        ),
        $urandom_range(
            1
        ),
        0,
        ctxs[$urandom_range(
            2
        )],
        $urandom_range(
            1
        ),
        $urandom_range(
            9) == 0
    ));
    if ($urandom_range(3) == 0) @(posedge clk);
    if ($urandom_range(60) == 0) begin
      int victim = $urandom_range(vas.size() - 1);
      longint unsigned old_pte = mem_read(leaves[victim]);
      edit_pte(leaves[victim], old_pte ^ PTE_W);
      fence(FENCE_SFENCE, vas[victim], 0, 1, 0, 1, 0, 0);
    end
  end
  drain();
  $display("tb_l2_slice: random: %0d requests, %0d retries, %0d merges, %0d dropped after a fence",
           count, retry_count, merge_count, dropped_count);
  mem_set_error(leaves[3], MEM_RESP_OKAY);
  present_gap_pct = 0;
  settle_memory();
endtask

// Reset in mid-traffic, then a request in the first cycle after
task automatic test_reset();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 50), 0, 0);
  longint unsigned va = fresh_va(64'h1000);
  int id;
  test_name = "reset_mid_traffic";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  for (int i = 0; i < 12; i++) begin
    longint unsigned other = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root, other, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    void'(send(i, 0, other, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  end
  fence(FENCE_SFENCE, 0, 1, 0, 3, 0, 0, 0);
  wait_cycles(25);
  do_reset();
  id = send(0, 1, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  drain();
  pass_check(reqs_all[id].answered, "request after reset answered");
endtask

// Watch walk starts, marked completions and sweep reads for the directed race tests
longint unsigned watch_vpn = '1;
int watch_starts = 0;
int watch_nofill_starts = 0;
int marked_finishes = 0;
int watch_set = -1;
longint unsigned sweep_reads_of_set[$];
longint unsigned mark_cycles[$];
always @(posedge clk) begin
  if (!rst) begin
    if (dut.u_miss.start_valid && dut.u_miss.start_ready && dut.u_miss.start_vpn == watch_vpn[`DZ_VPN_W-1:0]) begin
      watch_starts++;
      if (dut.u_miss.start_nofill) watch_nofill_starts++;
    end
    if (dut.finish_valid && dut.finish_marked) marked_finishes++;
    if (dut.sweep_valid && dut.sweep_ready && int'(dut.sweep_set) == watch_set)
      sweep_reads_of_set.push_back(cycle);
    if (dut.mark_valid) mark_cycles.push_back(cycle);
  end
end

// A request held in the slice across a fence walks its own snapshot and fills nothing
task automatic test_epoch_refill();
  longint unsigned root_old = pt_new_root(PT_SV48);
  longint unsigned root_new = pt_new_root(PT_SV48);
  longint unsigned root_busy = pt_new_root(PT_SV48);
  ref_ctx_t c_old = make_ctx(pt_atp(PT_SV48, root_old, 5), 0, 0);
  ref_ctx_t c_new = make_ctx(pt_atp(PT_SV48, root_new, 5), 0, 0);
  ref_ctx_t c_busy = make_ctx(pt_atp(PT_SV48, root_busy, 60), 0, 0);
  test_name = "epoch_refill";
  $display("tb_l2_slice: running %s", test_name);
  for (int variant = 0; variant < 2; variant++) begin
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned pa_old = fresh_pa(64'h1000);
    longint unsigned pa_new = fresh_pa(64'h1000);
    int busy = (variant == 0) ? MSHRS : 4;
    int old_port;
    int old_slot;
    int old_id;
    int new_id;
    int again_id;
    int reads;
    int guard = 0;
    void'(pt_map(PT_SV48, root_old, va, pa_old, 0, PTE_LEAF_RWX, cycle));
    void'(pt_map(PT_SV48, root_new, va, pa_new, 0, PTE_LEAF_RWX, cycle));
    axi_cfg[SLICE_ID].r_latency_min = 100;
    axi_cfg[SLICE_ID].r_latency_max = 100;

    // Keep every MSHR (variant 0) or every walker (variant 1) busy with other pages
    for (int i = 0; i < busy; i++) begin
      longint unsigned other = fresh_va(64'h1000);
      int port;
      int slot;
      void'(pt_map(PT_SV48, root_busy, other, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
      free_slot(port, slot);
      void'(send(port, slot, other, ACC_LOAD, PRIV_S, 0, c_busy, 0, 0));
    end
    wait_cycles(busy + 10);

    // The old address space misses on the page and waits in the slice
    watch_vpn = (va >> 12) & ((64'h1 << `DZ_VPN_W) - 1);
    watch_starts = 0;
    watch_nofill_starts = 0;
    free_slot(old_port, old_slot);
    old_id = send(old_port, old_slot, va, ACC_LOAD, PRIV_S, 0, c_old, 0, 0);
    while (reqs_all[old_id].accept_cycle == 0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(4);
    if (variant == 0) pass_check(reqs_all[old_id].retries > 0, "old request waits for an MSHR");
    else pass_check(watch_starts == 0, "old request waits for a walker");

    // The ASID is recycled for new tables and fenced
    fence(FENCE_SFENCE, 0, 1, 0, 5, 0, 0, 0);
    wait_fences();
    pass_check(!reqs_all[old_id].answered, "old request still held after the fence");

    // The held request walks its own tables without filling
    guard = 0;
    while (!reqs_all[old_id].answered && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    pass_check(reqs_all[old_id].answered, "old request answered");
    pass_check(reqs_all[old_id].ppn == (pa_old >> 12), "old request walks its own snapshot");
    pass_check(!reqs_all[old_id].fill, "old request answers without fill");
    pass_check(
        watch_starts == 1 && watch_nofill_starts == 1, $sformatf(
        "old walk started without fill (%0d starts, %0d nofill)", watch_starts, watch_nofill_starts
        ));
    drain();

    // The new address space must not see the old translation, and its own walk fills
    new_id = send(15, 0, va, ACC_LOAD, PRIV_S, 0, c_new, 0, 0);
    drain();
    pass_check(reqs_all[new_id].ppn == (pa_new >> 12), $sformatf(
               "variant %0d: recycled ASID sees its new tables", variant));
    pass_check(reqs_all[new_id].fill, "current epoch fills");
    reads = ar_count;
    again_id = send(15, 1, va, ACC_LOAD, PRIV_S, 0, c_new, 0, 0);
    drain();
    pass_check(ar_count == reads && reqs_all[again_id].ppn == (pa_new >> 12),
               "current epoch fill hits");
  end
  watch_vpn = '1;
  settle_memory();
endtask

// A marked completion answers nobody; its primary replays without fill and answers once
task automatic test_marked_replay();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 24), 0, 0);
  int marked_total = 0;
  test_name = "marked_replay";
  $display("tb_l2_slice: running %s", test_name);
  axi_cfg[SLICE_ID].r_latency_min = 20;
  axi_cfg[SLICE_ID].r_latency_max = 20;
  for (int offset = 0; offset < 100; offset += 7) begin
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned pa = fresh_pa(64'h1000);
    int primary;
    int waiter;
    int after;
    int marked_before = marked_finishes;
    int walks_before = walk_count;
    int reads;
    int guard = 0;
    void'(pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX & ~PTE_A, cycle));
    watch_vpn = (va >> 12) & ((64'h1 << `DZ_VPN_W) - 1);
    watch_starts = 0;
    watch_nofill_starts = 0;
    primary = send(12, 0, va, ACC_STORE, PRIV_S, 0, c, 0, 0);
    waiter = send(13, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    while (watch_starts == 0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end

    // Fence the page while its walk reads, at a different step each round
    wait_cycles(offset);
    fence(FENCE_SFENCE, va, 0, 1, 24, 0, 0, 0);
    wait_fences();
    drain();
    if (marked_finishes > marked_before) begin
      marked_total++;
      pass_check(watch_starts >= 2 && watch_nofill_starts >= 1, $sformatf(
                 "offset %0d: marked primary walks again without fill (%0d starts, %0d nofill)",
                 offset,
                 watch_starts,
                 watch_nofill_starts
                 ));
      pass_check(!reqs_all[primary].fill, "replayed primary answers without fill");
    end
    pass_check(reqs_all[primary].answered && reqs_all[waiter].answered, "both answered");
    pass_check(reqs_all[primary].fault == FAULT_NONE && reqs_all[primary].ppn == (pa >> 12),
               $sformatf("offset %0d: primary answer is a walk of the tables", offset));
    pass_check(walk_count > walks_before, "walked");

    // Nothing was filled by a marked walk, so a current request walks and fills
    if (marked_finishes > marked_before && !reqs_all[waiter].fill) begin
      reads = ar_count;
      after = send(11, 3, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
      drain();
      pass_check(ar_count > reads, "no fill from a marked walk");
    end
  end
  pass_check(marked_total > 0, $sformatf("%0d marked completions replayed", marked_total));
  $display("tb_l2_slice: marked_replay: %0d rounds with a marked completion", marked_total);
  watch_vpn = '1;
  settle_memory();
endtask

// A fence that enters next to a sweep read of a set still clears or blocks that set
task automatic test_sweep_race();
  longint unsigned root_a = pt_new_root(PT_SV48);
  longint unsigned root_b = pt_new_root(PT_SV48);
  ref_ctx_t ca = make_ctx(pt_atp(PT_SV48, root_a, 1), 0, 0);
  ref_ctx_t cb = make_ctx(pt_atp(PT_SV48, root_b, 2), 0, 0);
  longint unsigned va_b = here(fresh_va(64'h100_0000) + (64'h5a << 14));
  int set_x = set_of_va(va_b);
  bit covered[int];
  test_name = "sweep_race";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root_b, va_b, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  watch_set = set_x;
  for (int lead = -10; lead < 8; lead++) begin
    int trigger = (set_x - ((lead > 0) ? lead : 0) + SETS) % SETS;
    int reads;
    int id;
    int offset;
    int guard = 0;

    // Put the ASID-2 translation in set X and check that it hits
    while (sweep_active) @(posedge clk);
    void'(send(11, 0, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0));
    drain();
    reads = ar_count;
    void'(send(11, 1, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0));
    drain();
    pass_check(ar_count == reads, "ASID-2 translation held in set X");

    // Run an ASID-1 sweep, and fence ASID 2 when the sweep nears set X
    fence(FENCE_SFENCE, 0, 1, 0, 1, 0, 0, 0);
    wait_fences();
    sweep_reads_of_set.delete();
    mark_cycles.delete();
    while (!(dut.sweep_valid && dut.sweep_ready && int'(dut.sweep_set) == trigger) &&
           guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    if (lead < 0) wait_cycles(-lead);
    fence(FENCE_SFENCE, 0, 1, 0, 2, 0, 0, 0);
    wait_fences();

    // The cycle the fence entered, counted from the last sweep read of set X before it
    offset = -1;
    foreach (sweep_reads_of_set[i]) begin
      if (sweep_reads_of_set[i] <= mark_cycles[0])
        offset = int'(mark_cycles[0] - sweep_reads_of_set[i]);
    end
    covered[offset] = 1'b1;
    if (offset < 0)
      $display(
          "tb_l2_slice: sweep_race: lead %0d, fence entered before the read of set %0d", lead, set_x
      );
    else
      $display(
          "tb_l2_slice: sweep_race: lead %0d, fence entered %0d cycles after the read of set %0d",
          lead,
          offset,
          set_x
      );

    // A load after the fence must miss in the L2
    reads = ar_count;
    id = send(11, 2, va_b, ACC_LOAD, PRIV_S, 0, cb, 0, 0);
    drain();
    pass_check(ar_count > reads, $sformatf(
               "lead %0d, fence %0d cycles after the sweep read of set %0d: load misses",
               lead,
               offset,
               set_x
               ));
  end
  for (int offset = 1; offset < 8; offset++) begin
    pass_check(covered.exists(offset), $sformatf("fence entered %0d cycles after the read", offset
               ));
  end
  watch_set = -1;
  while (sweep_active) @(posedge clk);
endtask

// A G-stage leaf without U grants nothing, so its fill must not let a later store hit
task automatic test_gstage_store();
  longint unsigned groot = pt_new_root(PT_SV48X4);
  longint unsigned vsroot = pt_new_guest_root(PT_SV48X4, groot, cycle);
  ref_ctx_t c = make_ctx(0, pt_atp(PT_SV48, vsroot, 5), pt_atp(PT_SV48X4, groot, 6));
  longint unsigned va = fresh_va(64'h1000);
  longint unsigned gpa = pt_alloc_guest(64'h1000, 64'h1000);
  longint unsigned pa = fresh_pa(64'h1000);
  int id;
  test_name = "gstage_store";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map_guest(PT_SV48, vsroot, PT_SV48X4, groot, va, gpa, 0, PTE_LEAF_URWX, cycle));

  // G leaf without U: a load faults
  void'(pt_map(PT_SV48X4, groot, gpa, pa, 0, PTE_GSTAGE & ~PTE_U, cycle));
  id = send(10, 2, va + 64'h10, ACC_LOAD, PRIV_U, 1, c, 0, 0);
  drain();
  pass_check(reqs_all[id].fault == FAULT_GUEST, "load through a G leaf without U faults");

  // G leaf without W: a store faults, whatever the earlier walk filled
  void'(pt_map(PT_SV48X4, groot, gpa, pa, 0, PTE_GSTAGE & ~PTE_W, cycle));
  edit_marks.push_back(cycle);
  id = send(10, 2, va + 64'h10, ACC_STORE, PRIV_U, 1, c, 0, 0);
  drain();
  pass_check(reqs_all[id].fault == FAULT_GUEST, $sformatf(
             "store through a G leaf without W faults (got fault %0d ppn %h)",
             reqs_all[id].fault,
             reqs_all[id].ppn
             ));
  id = send(10, 2, va + 64'h10, ACC_LOAD, PRIV_U, 1, c, 0, 0);
  drain();
  pass_check(reqs_all[id].fault == FAULT_NONE && reqs_all[id].ppn == (pa >> 12),
             "load through a G leaf without W");
endtask

// Empty the L2 of both address spaces and wait for the sweeps
task automatic flush_all();
  fence(FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0);
  fence(FENCE_HGVMA, 0, 1, 0, 0, 1, 0, 1);
  wait_fences();
  while (sweep_active) @(posedge clk);
endtask

// Model answer for a queued request, with what its walk touched
function automatic ref_rsp_t model_answer(int id, ref_trace trace);
  return ref_translate(reqs_all[id].req, reqs_all[id].ctx, build, REF_NOW, trace);
endfunction

// Count lookups where more than one valid way holds the key
int multi_hits = 0;
always @(posedge clk) begin
  if (!rst && dut.u_pipe.u_compare.is_lookup && $countones(dut.u_pipe.u_compare.u_lookup.way_live & dut.u_pipe.u_compare.u_lookup.way_hit) > 1)
    multi_hits++;
end

// G-stage permissions an entry carries for a G-stage leaf's bits
function automatic int gperm_of(longint unsigned bits);
  int gperm = 0;
  if ((bits & PTE_R) != 0) gperm |= 1 << `DZ_GPERM_R;
  if ((bits & PTE_W) != 0) gperm |= 1 << `DZ_GPERM_W_BIT;
  if ((bits & PTE_X) != 0) gperm |= 1 << `DZ_GPERM_X;
  if ((bits & PTE_D) != 0) gperm |= 1 << `DZ_GPERM_D;
  return gperm;
endfunction

// Two-stage hits take, and return, the G-stage permissions of the entry that hit
task automatic test_gstage_hit_perm();
  longint unsigned groot = pt_new_root(PT_SV39X4);
  longint unsigned vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
  ref_ctx_t c = make_ctx(0, pt_atp(PT_SV39, vsroot, 7), pt_atp(PT_SV39X4, groot, 8));
  test_name = "gstage_hit_perm";
  $display("tb_l2_slice: running %s", test_name);
  for (int variant = 0; variant < 2; variant++) begin
    longint unsigned sp_va = fresh_va(64'h20_0000) & ~64'h1f_ffff;
    longint unsigned sp_look = here(sp_va + 64'h5_0000);
    longint unsigned va4 = here((fresh_va(64'h40_0000) & ~64'h3f_ffff) | (sp_look & 64'h3f_c000));
    longint unsigned gpa_sp = pt_alloc_guest(64'h20_0000, 64'h20_0000);
    longint unsigned gpa_4 = pt_alloc_guest(64'h1000, 64'h1000);
    longint unsigned bits_sp = (variant == 0) ? (PTE_GSTAGE & ~PTE_W) : PTE_GSTAGE;
    longint unsigned bits_4 = (variant == 0) ? PTE_GSTAGE : (PTE_GSTAGE & ~PTE_W);
    ref_trace trace = new();
    ref_rsp_t exp;
    int id;
    int reads;

    // Variant 0 denies stores on the superpage, variant 1 on the 4 KiB page
    void'(pt_map_guest(PT_SV39, vsroot, PT_SV39X4, groot, sp_va, gpa_sp, 1, PTE_LEAF_URWX, cycle));
    void'(pt_map(PT_SV39X4, groot, gpa_sp, fresh_pa(64'h20_0000), 1, bits_sp, cycle));
    void'(pt_map_guest(PT_SV39, vsroot, PT_SV39X4, groot, va4, gpa_4, 0, PTE_LEAF_URWX, cycle));
    void'(pt_map(PT_SV39X4, groot, gpa_4, fresh_pa(64'h1000), 0, bits_4, cycle));
    pass_check(set_of_va(va4) == set_of_va(sp_look), "4 KiB page shares the superpage lookup set");

    // Fill the 4 KiB page into the first way of an empty set, then the superpage
    flush_all();
    id = send(10, 0, va4, ACC_LOAD, PRIV_U, 1, c, 0, 0);
    drain();
    id = send(10, 1, sp_look, ACC_LOAD, PRIV_U, 1, c, 0, 0);
    drain();
    exp = model_answer(id, trace);
    pass_check(
        exp.fault == FAULT_NONE && exp.size == `DZ_SIZE_2M && reqs_all[id].size == `DZ_SIZE_2M,
        $sformatf("variant %0d: superpage load gives a 2 MiB entry", variant));
    reads = ar_count;
    id = send(10, 2, sp_look, ACC_LOAD, PRIV_U, 1, c, 0, 0);
    drain();
    pass_check(ar_count == reads, $sformatf(
               "variant %0d: superpage load hit reads no memory", variant));
    pass_check(reqs_all[id].gperm == gperm_of(bits_sp), $sformatf(
               "variant %0d: superpage hit returns G-stage permissions %h, leaf has %h", variant,
               reqs_all[id].gperm, gperm_of(bits_sp)));

    // Load the 4 KiB page again, a set hit next to the superpage entry
    reads = ar_count;
    id = send(10, 3, va4, ACC_LOAD, PRIV_U, 1, c, 0, 0);
    drain();
    pass_check(ar_count == reads, $sformatf("variant %0d: 4 KiB load hit reads no memory", variant));
    pass_check(reqs_all[id].gperm == gperm_of(bits_4), $sformatf(
               "variant %0d: 4 KiB hit returns G-stage permissions %h, leaf has %h", variant,
               reqs_all[id].gperm, gperm_of(bits_4)));

    // Store to the superpage
    reads = ar_count;
    id = send(10, 3, sp_look, ACC_STORE, PRIV_U, 1, c, 0, 0);
    drain();
    exp = model_answer(id, trace);
    pass_check(
        reqs_all[id].fault == exp.fault, $sformatf(
        "variant %0d: superpage store fault %0d, model %0d", variant, reqs_all[id].fault, exp.fault
        ));
    if (exp.fault == FAULT_NONE)
      pass_check(ar_count == reads, $sformatf(
                 "variant %0d: permitted superpage store hits without reads", variant));

    // Store to the 4 KiB page
    reads = ar_count;
    id = send(11, 0, va4, ACC_STORE, PRIV_U, 1, c, 0, 0);
    drain();
    exp = model_answer(id, trace);
    pass_check(
        reqs_all[id].fault == exp.fault, $sformatf(
        "variant %0d: 4 KiB store fault %0d, model %0d", variant, reqs_all[id].fault, exp.fault));
    if (exp.fault == FAULT_NONE)
      pass_check(ar_count == reads, $sformatf(
                 "variant %0d: permitted 4 KiB store hits without reads", variant));
  end
endtask

// A fill takes a free way before it evicts one
task automatic test_set_four_ways();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 73), 0, 0);
  longint unsigned base = fresh_va(64'h100_0000) & ~64'hff_ffff;
  longint unsigned pages[$];
  longint unsigned others[$];
  int reads;
  test_name = "set_four_ways";
  $display("tb_l2_slice: running %s", test_name);
  for (int i = 0; i < 4; i++) begin
    pages.push_back(here(base + i * 64'h40_0000));
    others.push_back(here(base + 64'h4000 + i * 64'h40_0000));
    void'(pt_map(PT_SV48, root, pages[i], fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    void'(pt_map(PT_SV48, root, others[i], fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  end
  flush_all();

  // Fill four pages of one set, with fills of another set between them
  for (int i = 0; i < 4; i++) begin
    void'(send(12, 0, pages[i], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
    if (i < 3) begin
      void'(send(12, 1, others[i], ACC_LOAD, PRIV_S, 0, c, 0, 0));
      drain();
    end
  end

  // Look all four up again
  for (int i = 0; i < 4; i++) begin
    pass_check(set_of_va(pages[i]) == set_of_va(pages[0]), "pages share one set");
    reads = ar_count;
    void'(send(12, 2, pages[i], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
    pass_check(ar_count == reads, $sformatf("page %0d of the set still hits", i));
  end
endtask

// A refill of the same translation reuses its way
task automatic test_refill_same_way();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 74), 0, 0);
  longint unsigned va = fresh_va(64'h1000);
  longint unsigned leaf;
  longint unsigned base;
  longint unsigned pages[$];
  ref_trace trace = new();
  ref_rsp_t exp;
  int id;
  int reads;
  test_name = "refill_same_way";
  $display("tb_l2_slice: running %s", test_name);
  leaf = pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX & ~PTE_D, cycle);
  flush_all();
  multi_hits = 0;

  // A load fills the page with D clear
  id = send(13, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  drain();
  pass_check(reqs_all[id].fill, "load fills");

  // A store walks, sets D under menvcfg.ADUE and fills the same translation again
  reads = ar_count;
  id = send(13, 1, va, ACC_STORE, PRIV_S, 0, c, 0, 0);
  drain();
  exp = model_answer(id, trace);
  pass_check(exp.fault == FAULT_NONE && reqs_all[id].fault == FAULT_NONE && reqs_all[id].fill,
             "store succeeds and fills");
  pass_check(ar_count > reads, "store to a clean entry walks");
  pass_check((mem_read(leaf) & PTE_D) != 0, "walker set D");

  // Both lookups hit one way
  reads = ar_count;
  void'(send(13, 2, va, ACC_STORE, PRIV_S, 0, c, 0, 0));
  drain();
  void'(send(13, 3, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(ar_count == reads, "refilled entry hits");
  pass_check(multi_hits == 0, $sformatf("%0d lookups found the translation in two ways", multi_hits
             ));

  // Fill a set with four clean pages, then dirty them last to first
  // A refill that left its way would evict another page, so every page must hit after each refill.
  base = fresh_va(64'h100_0000) & ~64'hff_ffff;
  for (int i = 0; i < 4; i++) begin
    pages.push_back(here(base + i * 64'h40_0000));
    void'(pt_map(PT_SV48, root, pages[i], fresh_pa(64'h1000), 0, PTE_LEAF_RWX & ~PTE_D, cycle));
  end
  flush_all();
  for (int i = 0; i < 4; i++) begin
    pass_check(set_of_va(pages[i]) == set_of_va(pages[0]), "pages share one set");
    void'(send(13, 0, pages[i], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
  end
  for (int i = 3; i >= 0; i--) begin
    id = send(13, 1, pages[i], ACC_STORE, PRIV_S, 0, c, 0, 0);
    drain();
    pass_check(reqs_all[id].fault == FAULT_NONE && reqs_all[id].fill, $sformatf(
               "store to full-set page %0d fills", i));
    for (int j = 0; j < 4; j++) begin
      reads = ar_count;
      void'(send(13, 2, pages[j], ACC_LOAD, PRIV_S, 0, c, 0, 0));
      drain();
      pass_check(ar_count == reads, $sformatf(
                 "after the refill of page %0d, page %0d still hits", i, j));
    end
  end
  pass_check(multi_hits == 0, $sformatf("%0d lookups found a translation in two ways", multi_hits));
endtask

// A global non-leaf PTE cached by the walker makes the leaves below it global
task automatic test_walk_cache_global();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c1 = make_ctx(pt_atp(PT_SV48, root, 75), 0, 0);
  ref_ctx_t c2 = make_ctx(pt_atp(PT_SV48, root, 76), 0, 0);
  longint unsigned va1 = fresh_va(64'h20_0000);
  longint unsigned va2 = here(va1 + 64'h8000);
  longint unsigned table_pte;
  ref_trace trace = new();
  ref_rsp_t exp;
  int id;
  int reads;
  test_name = "walk_cache_global";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va1, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root, va2, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  table_pte = pt_find(PT_SV48, root, va1, 1);
  pass_check(table_pte != 0 && table_pte == pt_find(PT_SV48, root, va2, 1),
             "both pages under one non-leaf PTE");
  mem_write(table_pte, mem_read(table_pte) | PTE_G, cycle);

  // Walk the first page, then the second through the cached non-leaf PTE
  void'(send(14, 0, va1, ACC_LOAD, PRIV_S, 0, c1, 0, 0));
  drain();
  reads = ar_count;
  id = send(14, 1, va2, ACC_LOAD, PRIV_S, 0, c1, 0, 0);
  drain();
  $display("tb_l2_slice: walk_cache_global: second walk read %0d PTEs", ar_count - reads);
  exp = model_answer(id, trace);
  pass_check(trace.global_map, "model: translation is global");
  pass_check(reqs_all[id].fill && reqs_all[id].global_map == trace.global_map, $sformatf(
             "second walk answers global %0d, model %0d", reqs_all[id].global_map, trace.global_map
             ));

  // Another ASID in the same domain hits the global entry
  reads = ar_count;
  id = send(14, 2, va2, ACC_LOAD, PRIV_S, 0, c2, 0, 0);
  drain();
  pass_check(ar_count == reads, "other ASID hits the global translation without reads");
endtask

// Fences that keep marking one walk raise the starvation flag until the miss is answered
task automatic test_fence_starve();
  localparam int STARVE_LIMIT = 8;
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 27), 0, 0);
  longint unsigned va = fresh_va(64'h1000);
  longint unsigned pa = fresh_pa(64'h1000);
  int fences_before = fences_acked;
  int restarts = 0;
  int starts_seen = 0;
  int id;
  int guard;
  test_name = "fence_starve";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX, cycle));
  axi_cfg[SLICE_ID].r_latency_min = 40;
  axi_cfg[SLICE_ID].r_latency_max = 40;
  watch_vpn = (va >> 12) & ((64'h1 << `DZ_VPN_W) - 1);
  watch_starts = 0;
  id = send(12, 1, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);

  // Fence the address space once during each walk of the miss, as long as the flag is low.
  // Each fence names every address of the ASID and lands while the first PTE read is
  // outstanding, so it restarts that walk once.
  forever begin
    guard = 0;
    while (watch_starts == starts_seen && !reqs_all[id].answered && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    pass_check(guard < 5000, $sformatf("walk %0d started", starts_seen + 1));
    if (reqs_all[id].answered) break;
    starts_seen = watch_starts;
    wait_cycles(8);
    pass_check(fence_starve == (restarts >= STARVE_LIMIT), $sformatf(
               "starvation flag %0d after %0d restarts", fence_starve, restarts));
    if (fence_starve || restarts > STARVE_LIMIT) break;
    fence(FENCE_SFENCE, va, 1, 1, 27, 0, 0, 0);
    restarts++;
    wait_fences();
  end
  $display("tb_l2_slice: fence_starve: %0d restarts, flag %0d", restarts, fence_starve);
  pass_check(restarts == STARVE_LIMIT, "flag raised at the limit");

  // With fences held off, the last walk answers and the flag drops
  guard = 0;
  while (!reqs_all[id].answered && guard < 5000) begin
    pass_check(fence_starve, "flag held until the miss is answered");
    @(posedge clk);
    guard++;
  end
  pass_check(reqs_all[id].answered, "starved miss answered");
  pass_check(reqs_all[id].fault == FAULT_NONE && reqs_all[id].ppn == (pa >> 12),
             "starved miss answers a walk of the tables");
  pass_check(!reqs_all[id].fill, "restarted miss answers without fill");
  pass_check(reqs_all[id].answer_epoch == ((fences_before + restarts) % (1 << `DZ_EPOCH_W)),
             $sformatf("answer epoch %0d counts all %0d fences", reqs_all[id].answer_epoch,
                       fences_before + restarts));
  wait_cycles(2);
  pass_check(!fence_starve, "flag dropped once the miss is answered");

  // Fences flow again and the flag stays low
  fence(FENCE_SFENCE, va, 0, 1, 27, 0, 0, 0);
  wait_fences();
  drain();
  pass_check(!fence_starve, "flag low after the next fence");
  watch_vpn = '1;
  settle_memory();
endtask

// An address fence restarts only walks whose outstanding read returns a leaf in its range
task automatic test_address_marks();
  test_name = "address_marks";
  $display("tb_l2_slice: running %s", test_name);
  axi_cfg[SLICE_ID].r_latency_min = 40;
  axi_cfg[SLICE_ID].r_latency_max = 40;
  for (int variant = 0; variant < 5; variant++) begin
    longint unsigned root = pt_new_root(PT_SV48);
    int asid = 40 + variant;
    ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, asid), 0, 0);
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned pa = fresh_pa(64'h1000);
    longint unsigned fenced;
    int reads_before;
    int reads_wanted;
    int id;
    int guard = 0;
    bit restart_expected;
    void'(pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX, cycle));

    // Variant 0: a level-2 read is out, and the fence names another 1 GiB region.
    // Variant 1: the root read is out, and the fence names another 1 GiB region.
    // Variant 2: a level-2 read is out, and the fence names the walk's own page.
    // Variant 3: the leaf read is out, and the fence names the walk's own page.
    // Variant 4: the leaf read is out, and the fence names a page in another 16-page block.
    // Only variant 3 returns a leaf in the range while the fence is recorded.
    case (variant)
      2, 3: fenced = va;
      4: fenced = va ^ 64'h10_0000;
      default: fenced = va ^ 64'h4000_0000;
    endcase
    case (variant)
      1: reads_wanted = 1;
      3, 4: reads_wanted = 4;
      default: reads_wanted = 2;
    endcase
    restart_expected = variant == 3;
    watch_vpn = (va >> 12) & ((64'h1 << `DZ_VPN_W) - 1);
    watch_starts = 0;
    reads_before = ar_count;
    id = send(12, 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
    while (ar_count - reads_before < reads_wanted && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    pass_check(guard < 2000, $sformatf("variant %0d: walk reached read %0d", variant, reads_wanted));
    fence(FENCE_SFENCE, fenced, 0, 1, asid, 0, 0, 0);
    wait_fences();
    drain();
    pass_check(reqs_all[id].fault == FAULT_NONE && reqs_all[id].ppn == (pa >> 12), $sformatf(
               "variant %0d: answer is a walk of the tables", variant));
    pass_check(watch_starts == (restart_expected ? 2 : 1), $sformatf(
               "variant %0d: %0d walk starts, restart expected %0d", variant, watch_starts,
               restart_expected));
  end
  watch_vpn = '1;
  settle_memory();
endtask

// Staleness of a miss held in the slice, restated from the specification: the slice keeps the
// last 32 fences, and a miss sent at most eight fences behind the slice that waited in its
// ingress entry while 24 fences entered may be older than its 5-bit epoch shows
localparam int HELD_HISTORY = 32;
localparam int HELD_CORES = 8;

// Check that the aligned 16-page blocks of a fence range meet a page
function automatic bit held_blocks_meet(ref_fence_t f, longint unsigned base,
                                        longint unsigned span);
  longint unsigned pages = (f.pages == 0) ? 1 : f.pages;
  longint unsigned first = (f.addr & ~64'hfff) & ~64'hffff;
  longint unsigned last = ((f.addr & ~64'hfff) + (pages - 1) * 64'h1000) | 64'hffff;
  return (base <= last) && (base + span - 1 >= first);
endfunction

// Check that a fence names the address space of a request
function automatic bit held_space(ref_fence_t f, int id, bit global_leaf);
  ref_ctx_t c = reqs_all[id].ctx;
  bit virt = reqs_all[id].req.virt;
  int unsigned asid = atp_asid(virt ? c.vsatp : c.satp);
  bit asid_hit = f.asid_all || (!global_leaf && (f.asid == asid));
  case (f.ftype)
    FENCE_SFENCE: return !virt && asid_hit;
    FENCE_HVVMA: return virt && (f.vmid == atp_vmid(c.hgatp)) && asid_hit;
    FENCE_HGVMA: return virt && (f.vmid_all || (f.vmid == atp_vmid(c.hgatp)));
    default: return 0;
  endcase
endfunction

// Decide whether a held miss may fill, from the fences sent since its request epoch. wide is set
// when the miss is stale before its walk starts, so that the walk fills no walk cache either.
function automatic bit held_stale(int id, int first, int ingress_fences, output bit wide);
  ref_trace trace = new();
  longint unsigned base;
  longint unsigned span;
  void'(model_answer(id, trace));
  base = trace.s1_known ? trace.s1_base : (reqs_all[id].req.va & ~64'hfff);
  span = trace.s1_known ? trace.s1_span : 64'h1000;
  wide = (ingress_fences + HELD_CORES >= 32) || (fences_all.size() - first > HELD_HISTORY);
  for (int i = first; i < fences_all.size(); i++) begin
    if (fences_all[i].fence.addr_all && held_space(fences_all[i].fence, id, 1'b0)) wide = 1'b1;
  end
  if (wide) return 1'b1;
  for (int i = first; i < fences_all.size(); i++) begin
    ref_fence_t f = fences_all[i].fence;
    if (!f.addr_all && f.ftype != FENCE_HGVMA && held_space(f, id, trace.global_map) &&
        held_blocks_meet(f, base, span)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Hold a miss in an MSHR (walkers busy) or in its ingress entry (MSHRs busy) while fences
// enter, then check its fill against the model and whether the next request hits
task automatic held_case(string what, bit virt, int priv, ref_ctx_t c, longint unsigned va,
                         ref_fence_t list[$], bit in_ingress, longint unsigned root_busy,
                         ref_ctx_t c_busy);
  int busy = in_ingress ? MSHRS : 4;
  int port;
  int slot;
  int id;
  int again;
  int first;
  int reads;
  int guard = 0;
  bit wide;
  bit stale;
  string how;
  axi_cfg[SLICE_ID].r_latency_min = 300;
  axi_cfg[SLICE_ID].r_latency_max = 300;
  for (int i = 0; i < busy; i++) begin
    longint unsigned other = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root_busy, other, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    free_slot(port, slot);
    void'(send(port, slot, other, ACC_LOAD, PRIV_S, 0, c_busy, 0, 0));
  end
  wait_cycles(busy + 10);

  // Send the miss and check that it waits
  watch_vpn = (va >> 12) & ((64'h1 << `DZ_VPN_W) - 1);
  watch_starts = 0;
  watch_nofill_starts = 0;
  free_slot(port, slot);
  id = send(port, slot, va, ACC_LOAD, priv, virt, c, 0, 0);
  while (reqs_all[id].accept_cycle == 0 && guard < 1000) begin
    @(posedge clk);
    guard++;
  end
  wait_cycles(4);
  if (in_ingress) pass_check(reqs_all[id].retries > 0, {what, ": miss waits for an MSHR"});
  else pass_check(watch_starts == 0, {what, ": miss waits for a walker"});

  // Send the fences, no more than six outstanding, and let their sweeps end
  first = fences_all.size();
  foreach (list[i]) begin
    fence(list[i].ftype, list[i].addr, list[i].addr_all, list[i].pages, list[i].asid,
          list[i].asid_all, list[i].vmid, list[i].vmid_all);
    if (i % 6 == 5) wait_fences();
  end
  wait_fences();
  while (sweep_active) @(posedge clk);
  pass_check(!reqs_all[id].answered, {what, ": miss still held after the fences"});
  stale = held_stale(id, first, in_ingress ? list.size() : 0, wide);

  // Let the miss walk, and compare its fill with the model
  guard = 0;
  while (!reqs_all[id].answered && guard < 40000) begin
    @(posedge clk);
    guard++;
  end
  pass_check(reqs_all[id].answered && reqs_all[id].fault == FAULT_NONE, {what, ": miss answered"});
  pass_check(reqs_all[id].fill == !stale, $sformatf(
             "%s: held miss fill %0d, model %0d", what, reqs_all[id].fill, !stale));
  pass_check(watch_starts == 1 && watch_nofill_starts == int'(wide), $sformatf(
             "%s: %0d walk starts, %0d without fill, model %0d", what, watch_starts,
             watch_nofill_starts, wide));
  drain();

  // The next request of the address space hits exactly when the held miss filled
  reads = ar_count;
  free_slot(port, slot);
  again = send(port, slot, va, ACC_LOAD, priv, virt, c, 0, 0);
  drain();
  how = (ar_count == reads) ? "hits" : "walks";
  pass_check((ar_count == reads) == !stale, $sformatf("%s: next request %s", what, how));
  pass_check(reqs_all[again].ppn == reqs_all[id].ppn, {what, ": next request answers the page"});
  $display("tb_l2_slice: held_fences: %s, %0d fences, model %s", what, list.size(),
           stale ? "stale" : "fills");
  watch_vpn = '1;
  settle_memory();
endtask

// Build a fence descriptor
function automatic ref_fence_t held_fence(int ftype, longint unsigned addr, bit addr_all,
                                          int pages, int asid, bit asid_all, int vmid,
                                          bit vmid_all);
  ref_fence_t f;
  f.ftype = ftype;
  f.addr = addr;
  f.addr_all = addr_all;
  f.pages = pages;
  f.asid = asid;
  f.asid_all = asid_all;
  f.vmid = vmid;
  f.vmid_all = vmid_all;
  return f;
endfunction

// Misses held across fences fill unless a fence covers them
task automatic test_held_fences();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 80), 0, 0);
  longint unsigned root_busy = pt_new_root(PT_SV48);
  ref_ctx_t c_busy = make_ctx(pt_atp(PT_SV48, root_busy, 81), 0, 0);
  longint unsigned groot = pt_new_root(PT_SV48X4);
  longint unsigned vsroot = pt_new_guest_root(PT_SV48X4, groot, cycle);
  ref_ctx_t cv = make_ctx(0, pt_atp(PT_SV48, vsroot, 84), pt_atp(PT_SV48X4, groot, 85));
  ref_fence_t list[$];
  test_name = "held_fences";
  $display("tb_l2_slice: running %s", test_name);
  for (int variant = 0; variant < 11; variant++) begin
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned gpa = pt_alloc_guest(64'h1000, 64'h1000);
    longint unsigned pa = fresh_pa(64'h1000);
    bit virt = variant >= 9;
    bit in_ingress = 1'b0;
    string what;
    list.delete();
    if (virt) begin
      void'(pt_map_guest(PT_SV48, vsroot, PT_SV48X4, groot, va, gpa, 0, PTE_LEAF_URWX, cycle));
      void'(pt_map(PT_SV48X4, groot, gpa, pa, 0, PTE_GSTAGE, cycle));
    end else begin
      void'(pt_map(PT_SV48, root, va, pa, 0, PTE_LEAF_RWX, cycle));
    end
    case (variant)
      0: begin
        what = "fences of other address spaces";
        list.push_back(held_fence(FENCE_SFENCE, 0, 1, 0, 82, 0, 0, 0));
        list.push_back(held_fence(FENCE_HVVMA, 0, 1, 0, 0, 1, 85, 0));
        list.push_back(held_fence(FENCE_HGVMA, 0, 1, 0, 0, 0, 85, 0));
      end
      1: begin
        what = "address fence of another page";
        list.push_back(held_fence(FENCE_SFENCE, va + 64'h20_0000, 0, 1, 80, 0, 0, 0));
        list.push_back(held_fence(FENCE_SFENCE, va + 64'h1_0000, 0, 2, 80, 0, 0, 0));
      end
      2: begin
        what = "address fence of its 16-page block";
        list.push_back(held_fence(FENCE_SFENCE, va ^ 64'h8000, 0, 1, 80, 0, 0, 0));
      end
      3: begin
        what = "range that ends in its block";
        list.push_back(held_fence(FENCE_SFENCE, (va & ~64'hffff) - 64'h3000, 0, 4, 0, 1, 0, 0));
      end
      4: begin
        what = "fence of its own address space";
        list.push_back(held_fence(FENCE_SFENCE, 0, 1, 0, 80, 0, 0, 0));
      end
      5, 6: begin
        what = (variant == 5) ? "history full" : "one fence beyond the history";
        for (int i = 0; i < HELD_HISTORY + variant - 5; i++) begin
          list.push_back(held_fence(FENCE_SFENCE, 0, 1, 0, 82 + i % 2, 0, 0, 0));
        end
      end
      7, 8: begin
        what = (variant == 7) ? "ingress wait below the epoch range" :
            "ingress wait at the epoch range";
        in_ingress = 1'b1;
        for (int i = 0; i < 32 - HELD_CORES + variant - 8; i++) begin
          list.push_back(held_fence(FENCE_SFENCE, 0, 1, 0, 82 + i % 2, 0, 0, 0));
        end
      end
      9: begin
        what = "address HFENCE.GVMA of its guest page";
        list.push_back(held_fence(FENCE_HGVMA, gpa, 0, 1, 0, 0, 85, 0));
        list.push_back(held_fence(FENCE_HVVMA, va + 64'h40_0000, 0, 1, 84, 0, 85, 0));
      end
      default: begin
        what = "HFENCE.GVMA of its VMID";
        list.push_back(held_fence(FENCE_HGVMA, 0, 1, 0, 0, 0, 85, 0));
      end
    endcase
    held_case(what, virt, virt ? PRIV_U : PRIV_S, virt ? cv : c, va, list, in_ingress, root_busy,
              c_busy);
  end
endtask

// A miss that waited for an MSHR takes one before every miss that arrives after it
// Fresh misses are timed to reach the compare stage just as each MSHR frees, ahead of the waiting
// miss. Expected from the interface specification: once a miss has waited, freed MSHRs go to the
// waiting misses oldest first (section Where requests meet), and a miss waits for at most Q = 9
// walks of W = 28 (L + 4) cycles before its walk starts (section Response time under fences).
task automatic test_refused_order();
  int BOUND_QUEUE = 9;
  int BOUND_WALK_ACCESSES = 28;
  int BOUND_ACCESS_OVERHEAD = 4;
  int LATENCY = 40;
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 21), 0, 0);
  longint unsigned bound = BOUND_QUEUE * BOUND_WALK_ACCESSES * (LATENCY + BOUND_ACCESS_OVERHEAD);
  longint unsigned deadline;
  longint unsigned wait_cycles_seen;
  int target;
  int later[$];
  int overtaken = 0;
  int guard = 0;
  bit busy;
  test_name = "refused_order";
  $display("tb_l2_slice: running %s", test_name);
  axi_cfg[SLICE_ID].r_latency_min = LATENCY;
  axi_cfg[SLICE_ID].r_latency_max = LATENCY;

  // Occupy every MSHR with walks of distinct pages
  for (int i = 0; i < MSHRS; i++) begin
    longint unsigned va = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    void'(send(i / 2, i % 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  end
  do begin
    @(posedge clk);
    guard++;
    busy = 1'b1;
    for (int i = 0; i < MSHRS; i++) if (dut.u_miss.u_mshr.state_reg[i] == 0) busy = 1'b0;
  end while (!busy && guard < 1000);
  pass_check(busy, "every MSHR busy");

  // Send one miss that finds them all busy
  begin
    longint unsigned va = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    target = send(15, 3, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  end
  guard = 0;
  while (reqs_all[target].retries == 0 && guard < 1000) begin
    @(posedge clk);
    guard++;
  end
  pass_check(reqs_all[target].retries > 0, "the miss was refused an MSHR");
  deadline = first_accept[target] + bound;
  $display("tb_l2_slice: %s refused at cycle %0d, bound %0d cycles", test_name, cycle, bound);

  // Keep timed fresh misses ready until it is answered or its bound has passed
  while (!reqs_all[target].answered && cycle < deadline) begin
    if (timed_q.size() < 4) begin
      int port = -1;
      int slot = -1;

      // Take a slot of ports 8 to 14 whose ingress entry no request holds or waits for
      for (int key = 32; key < 60 && port < 0; key++) begin
        bit taken = slot_busy[key] || entry_owner[(key / 4) * 2 + key % 2] >= 0;
        foreach (timed_q[i]) if (entry_of(timed_q[i]) == (key / 4) * 2 + key % 2) taken = 1'b1;
        if (!taken) begin
          port = key / 4;
          slot = key % 4;
        end
      end
      if (port >= 0) begin
        int id;
        longint unsigned va = fresh_va(64'h1000);
        void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
        id = send(port, slot, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
        void'(send_q.pop_back());
        timed_q.push_back(id);
        later.push_back(id);
      end
    end
    @(posedge clk);
  end
  while (timed_q.size() > 0) send_q.push_back(timed_q.pop_front());
  wait_cycles_seen = reqs_all[target].answered ?
      reqs_all[target].answer_cycle - first_accept[target] : cycle - first_accept[target];
  $display("tb_l2_slice: %s %0d later misses sent, answered %0d after %0d cycles", test_name,
           later.size(), reqs_all[target].answered, wait_cycles_seen);
  pass_check(reqs_all[target].answered && wait_cycles_seen <= bound, $sformatf(
             "refused miss answered within %0d cycles (%0d)", bound, wait_cycles_seen));
  foreach (later[i]) begin
    if (alloc_at.exists(later[i]) &&
        (!alloc_at.exists(target) || alloc_at[later[i]] < alloc_at[target]))
      overtaken++;
  end
  pass_check(overtaken == 0, $sformatf(
             "no miss sent after the refusal took an MSHR before it (%0d did)", overtaken));
  drain();
  settle_memory();
endtask

// Same set, other tag, and outside the regions fresh_va hands out
localparam longint unsigned SET_ALIAS = 64'h20_0000_0000;

// Fence and fill events seen in the pipeline
longint unsigned fill_enter_cycle = 0;
longint unsigned fence_enter_cycle = 0;
bit fence_held = 1'b0;
int fence_ops = 0;
int parity_set_seen = -1;
always @(posedge clk) begin
  if (!rst) begin
    if (dut.u_pipe.s_done_valid && dut.u_pipe.s_done_ready) fill_enter_cycle <= cycle;
    if (dut.u_pipe.m_mark_valid) fence_enter_cycle <= cycle;
    if (dut.u_pipe.step_valid && dut.u_pipe.write_valid) fence_held <= 1'b1;
    if (dut.u_pipe.u_compare.is_fence) fence_ops++;
    if (event_parity) parity_set_seen = int'(event_parity_set);
  end
end

// Look a page up and return 1 when the lookup read memory
task automatic lookup_walks(int port, int slot, longint unsigned va, bit virt, int priv,
                            ref_ctx_t c, int domain, output bit walked, output int id);
  int reads = ar_count;
  id = send(port, slot, va, ACC_LOAD, priv, virt, c, domain, 0);
  drain();
  walked = ar_count != reads;
endtask

// Whether a fence covers a translation, from the reference model
function automatic bit model_covers(ref_fence_t f, longint unsigned va, bit virt, int priv,
                                    ref_ctx_t c);
  ref_req_t req;
  ref_trace trace = new();
  req.va = va;
  req.access = ACC_LOAD;
  req.priv = priv;
  req.virt = virt;
  void'(ref_translate(req, c, build, REF_NOW, trace));
  return ref_fence_covers(f, req, c, build, trace);
endfunction

function automatic ref_fence_t make_fence(int ftype, longint unsigned addr, int pages, int asid,
                                          bit asid_all, int vmid);
  ref_fence_t f;
  f.ftype = ftype;
  f.addr = addr;
  f.addr_all = 1'b0;
  f.pages = pages;
  f.asid = asid;
  f.asid_all = asid_all;
  f.vmid = vmid;
  f.vmid_all = 1'b0;
  return f;
endfunction

// A single-page fence meets a fill of another page at every cycle offset
// The fill's page lies in another 16-page block, so its walk is never marked and must fill. Its
// set is another set in variant 0 and the fenced set in variant 1.
task automatic test_fence_fill_offsets();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 18), 0, 0);
  test_name = "fence_fill_offsets";
  $display("tb_l2_slice: running %s", test_name);
  for (int variant = 0; variant < 2; variant++) begin
    bit saw_before = 1'b0;
    bit saw_stage2 = 1'b0;
    bit saw_held = 1'b0;
    bit saw_after = 1'b0;
    for (int offset = 0; offset < 22; offset++) begin
      longint unsigned va_p = fresh_va(64'h1000);
      longint unsigned va_q = here(va_p + SET_ALIAS + ((variant == 0) ? 64'h8000 : 64'h0));
      longint unsigned pa_new = fresh_pa(64'h1000);
      longint unsigned pa_q = fresh_pa(64'h1000);
      longint unsigned leaf_p = pt_map(PT_SV48, root, va_p, fresh_pa(64'h1000), 0, PTE_LEAF_RWX,
                                       cycle);
      longint unsigned leaf_q = pt_map(PT_SV48, root, va_q, pa_q, 0, PTE_LEAF_RWX, cycle);
      longint signed distance;
      int guard = 0;
      int id_q;
      int id;
      int errors;
      bit walked;
      pass_check((set_of_va(va_q) == set_of_va(va_p)) == (variant == 1), "fill set of the variant");

      // Cache the old page, then remap it
      void'(send(14, 0, va_p, ACC_LOAD, PRIV_S, 0, c, 0, 0));
      drain();
      edit_pte(leaf_p, pt_make_pte(pa_new, PTE_LEAF_RWX));

      // Start the other page's walk and fence the old page an offset after its leaf read
      fence_held = 1'b0;
      errors = parity_way_count;
      id_q = send(14, 1, va_q, ACC_LOAD, PRIV_S, 0, c, 0, 0);
      while (!(arvalid && arready && araddr == leaf_q) && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      wait_cycles(offset);
      fence(FENCE_SFENCE, va_p, 0, 1, 18, 0, 0, 0);
      wait_fences();
      drain();
      distance = longint'(fence_enter_cycle) - longint'(fill_enter_cycle);
      if (distance < 0) saw_before = 1'b1;
      if (distance == 1) saw_stage2 = 1'b1;
      if (distance == 3 && fence_held) saw_held = 1'b1;
      if (distance > 3 || (distance == 3 && !fence_held)) saw_after = 1'b1;
      pass_check(distance != 0 && distance != 2, $sformatf(
                 "variant %0d offset %0d: fence enters %0d cycles after the fill", variant, offset,
                 distance));
      pass_check(parity_way_count == errors, $sformatf(
                 "variant %0d offset %0d: the fence read finds no parity error", variant, offset));

      // The fenced page walks to its new mapping, the filled page hits
      lookup_walks(15, 0, va_p, 0, PRIV_S, c, 0, walked, id);
      pass_check(walked && reqs_all[id].ppn == (pa_new >> 12), $sformatf(
                 "variant %0d offset %0d: fenced page walks to its new mapping", variant, offset));
      lookup_walks(15, 1, va_q, 0, PRIV_S, c, 0, walked, id);
      pass_check(!walked && reqs_all[id].ppn == (pa_q >> 12), $sformatf(
                 "variant %0d offset %0d: page filled beside the fence hits", variant, offset));
    end
    $display("tb_l2_slice: %s variant %0d: before %0d, in its stage 2 %0d, held %0d, after %0d",
             test_name, variant, saw_before, saw_stage2, saw_held, saw_after);
    pass_check(saw_before && saw_stage2 && saw_held && saw_after, $sformatf(
               "variant %0d: the offsets reach every order of fence and fill", variant));
  end
endtask

// A single-page fence clears its own way and leaves other pages, ASIDs and global entries
task automatic test_fence_exact_ways();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned root_global = pt_new_root(PT_SV48);
  ref_ctx_t ca = make_ctx(pt_atp(PT_SV48, root, 31), 0, 0);
  ref_ctx_t cb = make_ctx(pt_atp(PT_SV48, root, 32), 0, 0);
  ref_ctx_t cg = make_ctx(pt_atp(PT_SV48, root_global, 33), 0, 0);
  longint unsigned va_p = fresh_va(64'h1000);
  longint unsigned va_other = here(va_p + SET_ALIAS);
  longint unsigned va_alias = va_p ^ 64'h1000;
  longint unsigned vas[4];
  ref_ctx_t ctxs[4];
  int domains[4];
  string names[4];
  ref_fence_t f;
  bit walked;
  int id;
  test_name = "fence_exact_ways";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va_p, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root, va_other, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root_global, va_p, fresh_pa(64'h1000), 0, PTE_LEAF_RWX | PTE_G, cycle));
  vas = '{va_p, va_p, va_other, va_p};
  ctxs = '{ca, cb, ca, cg};
  domains = '{0, 0, 0, 1};
  names = '{"own entry", "other ASID", "other page", "global entry"};
  pass_check(set_of_va(va_other) == set_of_va(va_p), "four entries share one set");
  flush_all();

  // Fill the four ways of the set, the global entry in another ASID domain
  for (int i = 0; i < 4; i++) begin
    void'(send(13, i, vas[i], ACC_LOAD, PRIV_S, 0, ctxs[i], domains[i], 0));
    drain();
  end
  for (int i = 0; i < 4; i++) begin
    lookup_walks(13, i, vas[i], 0, PRIV_S, ctxs[i], domains[i], walked, id);
    pass_check(!walked, $sformatf("%s hits before the fences", names[i]));
  end

  // Fence the page of the same set index in another slice, then the page itself
  pass_check(set_of_va(va_alias) == set_of_va(va_p) && here(va_alias) != va_alias,
             "alias page has the set index in another slice");
  for (int step = 0; step < 2; step++) begin
    longint unsigned target = (step == 0) ? va_alias : va_p;
    f = make_fence(FENCE_SFENCE, target, 1, 31, 1'b0, 0);
    fence(FENCE_SFENCE, target, 0, 1, 31, 0, 0, 0);
    wait_fences();
    for (int i = 0; i < 4; i++) begin
      bit covered = model_covers(f, vas[i], 0, PRIV_S, ctxs[i]);
      lookup_walks(13, i, vas[i], 0, PRIV_S, ctxs[i], domains[i], walked, id);
      pass_check(walked == covered, $sformatf("fence of %s: %s %s", (step == 0) ? "the alias" :
                 "the page", names[i], covered ? "walks again" : "still hits"));
    end
  end
endtask

// A single-page HFENCE.VVMA clears only the V=1 entry of its VMID
task automatic test_fence_exact_vvma();
  longint unsigned groot = pt_new_root(PT_SV39X4);
  longint unsigned vsroot = pt_new_guest_root(PT_SV39X4, groot, cycle);
  longint unsigned root = pt_new_root(PT_SV39);
  ref_ctx_t c5 = make_ctx(0, pt_atp(PT_SV39, vsroot, 9), pt_atp(PT_SV39X4, groot, 5));
  ref_ctx_t c6 = make_ctx(0, pt_atp(PT_SV39, vsroot, 9), pt_atp(PT_SV39X4, groot, 6));
  ref_ctx_t c0 = make_ctx(pt_atp(PT_SV39, root, 9), 0, 0);
  longint unsigned va_p = fresh_va(64'h1000);
  longint unsigned va_other = here(va_p + SET_ALIAS);
  longint unsigned vas[4];
  ref_ctx_t ctxs[4];
  bit virts[4];
  string names[4];
  ref_fence_t f = make_fence(FENCE_HVVMA, va_p, 1, 9, 1'b0, 5);
  bit walked;
  int id;
  test_name = "fence_exact_vvma";
  $display("tb_l2_slice: running %s", test_name);
  for (int i = 0; i < 2; i++) begin
    longint unsigned va = (i == 0) ? va_p : va_other;
    longint unsigned gpa = pt_alloc_guest(64'h1000, 64'h1000);
    void'(pt_map_guest(PT_SV39, vsroot, PT_SV39X4, groot, va, gpa, 0, PTE_LEAF_URWX, cycle));
    void'(pt_map(PT_SV39X4, groot, gpa, fresh_pa(64'h1000), 0, PTE_GSTAGE, cycle));
  end
  void'(pt_map(PT_SV39, root, va_p, fresh_pa(64'h1000), 0, PTE_LEAF_URWX, cycle));
  vas = '{va_p, va_p, va_other, va_p};
  ctxs = '{c5, c6, c5, c0};
  virts = '{1'b1, 1'b1, 1'b1, 1'b0};
  names = '{"own VMID", "other VMID", "other page", "V=0 entry"};
  flush_all();
  for (int i = 0; i < 4; i++) begin
    void'(send(11, i, vas[i], ACC_LOAD, PRIV_U, virts[i], ctxs[i], 0, 0));
    drain();
  end
  for (int i = 0; i < 4; i++) begin
    lookup_walks(11, i, vas[i], virts[i], PRIV_U, ctxs[i], 0, walked, id);
    pass_check(!walked, $sformatf("%s hits before the fence", names[i]));
  end
  fence(FENCE_HVVMA, va_p, 0, 1, 9, 0, 5, 0);
  wait_fences();
  for (int i = 0; i < 4; i++) begin
    bit covered = model_covers(f, vas[i], virts[i], PRIV_U, ctxs[i]);
    lookup_walks(11, i, vas[i], virts[i], PRIV_U, ctxs[i], 0, walked, id);
    pass_check(walked == covered, $sformatf("%s %s", names[i], covered ? "walks again" :
               "still hits"));
  end
endtask

// Flip a parity-covered bit of the way that holds a page in a set
task automatic break_way(int set, longint unsigned va);
  logic [L2_TAG_W-1:0] tag = L2_TAG_W'((va >> 12) >> 10);
  int found = 0;
  if (dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][L2_TAG_W-1:0] == tag) begin
    dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70];
    found++;
  end
  if (dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][L2_TAG_W-1:0] == tag) begin
    dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70];
    found++;
  end
  if (dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][L2_TAG_W-1:0] == tag) begin
    dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70];
    found++;
  end
  if (dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][L2_TAG_W-1:0] == tag) begin
    dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70];
    found++;
  end
  pass_check(found == 1, $sformatf("one way of set %0d holds the page to break", set));
endtask

// A single-page fence clears a way that fails parity in its read, and logs it
task automatic test_fence_parity();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 34), 0, 0);
  longint unsigned va_p = fresh_va(64'h1000);
  longint unsigned vas[3];
  string names[3];
  int set = set_of_va(va_p);
  int events;
  int ways;
  bit walked;
  int id;
  test_name = "fence_parity";
  $display("tb_l2_slice: running %s", test_name);
  vas = '{va_p, here(va_p + SET_ALIAS), here(va_p + 2 * SET_ALIAS)};
  names = '{"fenced page", "page with a parity error", "intact page"};
  for (int i = 0; i < 3; i++) begin
    void'(pt_map(PT_SV48, root, vas[i], fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  end
  flush_all();
  for (int i = 0; i < 3; i++) begin
    void'(send(9, i, vas[i], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
  end
  break_way(set, vas[1]);

  // The fence read finds one failing way, the only lookup of the set until the checks below
  events = parity_count;
  ways = parity_way_count;
  parity_set_seen = -1;
  fence(FENCE_SFENCE, va_p, 0, 1, 34, 0, 0, 0);
  wait_fences();
  repeat (3) @(posedge clk);
  pass_check(parity_count == events + 1 && parity_way_count == ways + 1, $sformatf(
             "fence read logs one parity event of one way (%0d events, %0d ways)",
             parity_count - events, parity_way_count - ways));
  pass_check(parity_set_seen == set, $sformatf("parity log names set %0d, got %0d", set,
                                               parity_set_seen));
  for (int i = 0; i < 3; i++) begin
    ways = parity_way_count;
    lookup_walks(9, i, vas[i], 0, PRIV_S, c, 0, walked, id);
    pass_check(walked == (i < 2), $sformatf("%s %s", names[i], (i < 2) ? "walks again" :
               "still hits"));
    pass_check(parity_way_count == ways, $sformatf("%s finds no parity error", names[i]));
  end
endtask

// A 3-page range across a 16-page block boundary clears its sets in one step
task automatic test_fence_range_blocks();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 35), 0, 0);
  longint unsigned base = fresh_va(64'h3_0000) & ~64'hffff;
  longint unsigned first = base + 64'he000;
  longint unsigned vas[$];
  bit range_sets[int];
  ref_fence_t f = make_fence(FENCE_SFENCE, first, 3, 35, 1'b0, 0);
  int ops;
  bit walked;
  int id;
  test_name = "fence_range_blocks";
  $display("tb_l2_slice: running %s", test_name);

  // Take this slice's pages of three blocks, and a page of the same set for each of the first two
  for (int i = 0; i < 48; i++) begin
    longint unsigned va = base + 64'h1000 * i;
    if (here(va) == va) begin
      vas.push_back(va);
      if (i < 32) vas.push_back(here(va + SET_ALIAS));
    end
  end
  foreach (vas[i]) void'(pt_map(PT_SV48, root, vas[i], fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));

  // Find the sets that hold this slice's pages of the blocks of the first and last page
  for (int block = 0; block < 2; block++) begin
    longint unsigned block_base = ((block == 0) ? first : first + 64'h2000) & ~64'hffff;
    for (int p = 0; p < 16; p++) begin
      longint unsigned va = block_base + 64'h1000 * p;
      if (here(va) == va) range_sets[set_of_va(va)] = 1'b1;
    end
  end
  pass_check(range_sets.size() == 8, $sformatf("two blocks hold %0d sets here", range_sets.size()));
  flush_all();
  foreach (vas[i]) begin
    void'(send(7, i % 4, vas[i], ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
  end

  // Fence three pages, the last in the next block, and count its pipeline operations
  ops = fence_ops;
  fence(FENCE_SFENCE, first, 0, 3, 35, 0, 0, 0);
  wait_fences();
  pass_check(fence_ops == ops + 1, $sformatf("range takes %0d fence operations", fence_ops - ops));
  foreach (vas[i]) begin
    bit cleared = range_sets.exists(set_of_va(vas[i]));
    if (model_covers(f, vas[i], 0, PRIV_S, c))
      pass_check(cleared, $sformatf("covered page %h lies in a cleared set", vas[i]));
    lookup_walks(7, i % 4, vas[i], 0, PRIV_S, c, 0, walked, id);
    pass_check(walked == cleared, $sformatf("page %h in set %0d %s", vas[i], set_of_va(vas[i]),
               cleared ? "walks again" : "still hits"));
  end
endtask

// Flip one bit of a set's word in every way
task automatic flip_word_bit(int set, int bit_index);
  dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][bit_index] = !dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][bit_index];
  dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][bit_index] = !dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][bit_index];
  dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][bit_index] = !dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][bit_index];
  dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][bit_index] = !dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][bit_index];
endtask

// 4 KiB entries with every VPN bit above bit 37 set, a fault in the new tag bits, and parity
// errors on the bits of the 256x34 macro
task automatic test_high_tag();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 44), 0, 0);
  longint unsigned va_high = here(64'hFFFF_FFFF_FFFF_F000);
  longint unsigned va_low = va_high & 64'h0000_7FFF_FFFF_FFFF;
  longint unsigned pa_high = fresh_pa(64'h1000);
  longint unsigned pa_low = fresh_pa(64'h1000);
  int set = set_of_va(va_high);
  int tag_bits[3] = '{L2_TAG_W - 9, L2_TAG_W - 5, L2_TAG_W - 1};
  int events;
  bit walked;
  int id;
  test_name = "high_tag";
  $display("tb_l2_slice: running %s", test_name);
  pass_check(L2_WORD_W == 133 && L2_WORD_W > L2_MAIN_W, $sformatf("word of %0d bits", L2_WORD_W));
  pass_check(
      (((va_high >> 12) & ((64'h1 << `DZ_VPN_W) - 1)) >> 38) == ((64'h1 << (`DZ_VPN_W - 38)) - 1),
      "high page sets every VPN bit above bit 37");
  pass_check(set_of_va(va_low) == set, "high and low pages share one set");
  void'(pt_map(PT_SV48, root, va_high, pa_high, 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root, va_low, pa_low, 0, PTE_LEAF_RWX, cycle));
  flush_all();

  // Fill both, then both hit with their own pages
  for (int i = 0; i < 2; i++) begin
    void'(send(10, i, (i == 0) ? va_high : va_low, ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
  end
  for (int i = 0; i < 2; i++) begin
    lookup_walks(10, 2 + i, (i == 0) ? va_high : va_low, 0, PRIV_S, c, 0, walked, id);
    pass_check(!walked, $sformatf("%s page hits", (i == 0) ? "high" : "low"));
    pass_check(reqs_all[id].ppn == (((i == 0) ? pa_high : pa_low) >> 12), $sformatf(
               "%s page answers its own frame", (i == 0) ? "high" : "low"));
  end

  // Move the entry to another page through one new tag bit, parity kept: the lookup misses
  foreach (tag_bits[t]) begin
    flush_all();
    void'(send(10, 0, va_high, ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
    flip_word_bit(set, tag_bits[t]);
    flip_word_bit(set, L2_PARITY_TAG);

    // Let the pipeline checker's record of each way's tag follow the change, which no parity
    // check can see
    dut.u_pipe.u_l2_pipe_chk.shadow_tag[set*4+0] = dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][L2_TAG_HALF_W-1:0];
    dut.u_pipe.u_l2_pipe_chk.shadow_tag[set*4+1] = dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][L2_TAG_HALF_W-1:0];
    dut.u_pipe.u_l2_pipe_chk.shadow_tag[set*4+2] = dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][L2_TAG_HALF_W-1:0];
    dut.u_pipe.u_l2_pipe_chk.shadow_tag[set*4+3] = dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][L2_TAG_HALF_W-1:0];
    events = parity_count;
    lookup_walks(10, 1, va_high, 0, PRIV_S, c, 0, walked, id);
    pass_check(walked, $sformatf("tag bit %0d flipped: the page misses", tag_bits[t]));
    pass_check(parity_count == events, $sformatf(
               "tag bit %0d flipped with its parity: no error", tag_bits[t]));
  end

  // Flip each bit of the 256x34 macro alone: a parity error and a walk
  for (int b = L2_MAIN_W; b < L2_WORD_W; b++) begin
    flush_all();
    void'(send(10, 0, va_high, ACC_LOAD, PRIV_S, 0, c, 0, 0));
    drain();
    flip_word_bit(set, b);
    events = parity_count;
    lookup_walks(10, 1, va_high, 0, PRIV_S, c, 0, walked, id);
    pass_check(walked, $sformatf("bit %0d flipped: the page is walked again", b));
    pass_check(parity_count == events + 1, $sformatf("bit %0d flipped: one parity error", b));
    lookup_walks(10, 2, va_high, 0, PRIV_S, c, 0, walked, id);
    pass_check(!walked, $sformatf("bit %0d flipped: the refilled page hits", b));
  end
endtask

// Single-page, range and ASID fences at the top of the space, over 4 KiB entries and superpages
task automatic test_top_fences();
  longint unsigned root_4k = pt_new_root(PT_SV48);
  longint unsigned root_2m = pt_new_root(PT_SV48);
  longint unsigned root_512g = pt_new_root(PT_SV48);
  ref_ctx_t c_4k = make_ctx(pt_atp(PT_SV48, root_4k, 50), 0, 0);
  ref_ctx_t c_2m = make_ctx(pt_atp(PT_SV48, root_2m, 51), 0, 0);
  ref_ctx_t c_512g = make_ctx(pt_atp(PT_SV48, root_512g, 52), 0, 0);
  longint unsigned top = 64'hFFFF_FFFF_FFFF_F000;
  longint unsigned vas[5];
  ref_ctx_t ctxs[5];
  ref_fence_t fences[7];
  bit exact[7];
  bit walked;
  int id;
  test_name = "top_fences";
  $display("tb_l2_slice: running %s", test_name);
  vas  = '{here(top), here(top - 64'h2_0000), here(top), here(top), here(64'hFFFF_FF80_0000_0000)};
  ctxs = '{c_4k, c_4k, c_2m, c_512g, c_512g};
  void'(pt_map(PT_SV48, root_4k, vas[0], fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root_4k, vas[1], fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(
      PT_SV48, root_2m, top & ~64'h1F_FFFF, fresh_pa(64'h20_0000), 1, PTE_LEAF_RWX, cycle
  ));
  void'(pt_map(
      PT_SV48, root_512g, 64'hFFFF_FF80_0000_0000, 64'h80_0000_0000, 3, PTE_LEAF_RWX, cycle
  ));

  // The top page, a range ending at it, the page below the 512G page, a range of the top two
  // pages, a range that wraps past the top, the whole of one ASID, and a range of 32 pages ending
  // at the top, which becomes a sweep
  fences[0] = make_fence(FENCE_SFENCE, top, 1, 0, 1'b1, 0);
  fences[1] = make_fence(FENCE_SFENCE, top - 64'h3000, 4, 50, 1'b0, 0);
  fences[2] = make_fence(FENCE_SFENCE, 64'hFFFF_FF7F_FFFF_F000, 1, 0, 1'b1, 0);
  fences[3] = make_fence(FENCE_SFENCE, top - 64'h1000, 2, 52, 1'b0, 0);
  fences[4] = make_fence(FENCE_SFENCE, top, 3, 0, 1'b1, 0);
  fences[5] = make_fence(FENCE_SFENCE, 0, 0, 50, 1'b0, 0);
  fences[5].addr_all = 1'b1;
  fences[6] = make_fence(FENCE_SFENCE, top - 64'h1F000, 32, 50, 1'b0, 0);
  exact = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0};
  flush_all();
  foreach (fences[n]) begin
    bit covered;

    // Let the sweep of the fence before end, since its filter blocks hits until then
    while (sweep_active) @(posedge clk);
    for (int i = 0; i < 5; i++) begin
      void'(send(11, i % 4, vas[i], ACC_LOAD, PRIV_S, 0, ctxs[i], 0, 0));
      drain();
    end
    for (int i = 0; i < 5; i++) begin
      lookup_walks(11, i % 4, vas[i], 0, PRIV_S, ctxs[i], 0, walked, id);
      pass_check(!walked, $sformatf(
                 "fence %0d: page %h of ASID %0d hits before it", n, vas[i], atp_asid(ctxs[i].satp)
                 ));
    end
    fence(fences[n].ftype, fences[n].addr, fences[n].addr_all, fences[n].pages, fences[n].asid,
          fences[n].asid_all, fences[n].vmid, 1'b0);
    wait_fences();
    for (int i = 0; i < 5; i++) begin
      covered = model_covers(fences[n], vas[i], 0, PRIV_S, ctxs[i]);

      // The wrapping range covers the top page, which the 2M and 512G pages hold. The model's
      // range does not wrap, so the test marks those three translations itself.
      if (n == 4 && i >= 2) covered = 1'b1;
      lookup_walks(11, i % 4, vas[i], 0, PRIV_S, ctxs[i], 0, walked, id);

      // The last page lies in the 512G page that the lookup before it has just filled again
      if (i == 4)
        pass_check(!walked, $sformatf("fence %0d: page %h hits the 512G page filled again", n,
                                      vas[i]));
      else if (exact[n])
        pass_check(walked == covered, $sformatf(
                   "fence %0d: page %h of ASID %0d %s",
                   n,
                   vas[i],
                   atp_asid(
                       ctxs[i].satp
                   ),
                   covered ? "walks again" : "still hits"
                   ));
      else if (covered)
        pass_check(
            walked, $sformatf(
            "fence %0d: covered page %h of ASID %0d walks again", n, vas[i], atp_asid(ctxs[i].satp)
            ));
    end
  end
  while (sweep_active) @(posedge clk);
endtask

// Misses to pages that differ only in VPN bit 40 each walk, and equal pages merge
// The slice does not check the canonical form, which the L1 answers, so the second page is sent
// here although Sv48 never reaches it. Neither page is mapped, and both walks fault.
task automatic test_high_merge();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 60), 0, 0);
  longint unsigned va_first = fresh_va(64'h1000);
  longint unsigned va_second = va_first | (64'h1 << 52);
  int merges = merge_count;
  int walks = walk_count;
  int ids[2];
  test_name = "high_merge";
  $display("tb_l2_slice: running %s", test_name);
  pass_check(((va_first ^ va_second) >> 12) == (64'h1 << 40), "pages differ in VPN bit 40 only");
  axi_cfg[SLICE_ID].r_latency_min = 100;
  axi_cfg[SLICE_ID].r_latency_max = 100;
  ids[0] = send(3, 0, va_first, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  ids[1] = send(3, 1, va_second, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  drain();
  pass_check(merge_count == merges, $sformatf("%0d merges of different pages", merge_count - merges
             ));
  pass_check(walk_count == walks + 2, $sformatf("%0d walks for two pages", walk_count - walks));
  foreach (ids[i]) pass_check(reqs_all[ids[i]].fault == FAULT_PAGE, "unmapped page faults");

  // The same page twice merges
  merges = merge_count;
  void'(send(4, 0, va_second, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  void'(send(4, 1, va_second, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(merge_count == merges + 1, $sformatf("%0d merges of one page", merge_count - merges));
  settle_memory();
endtask

// Probe lookups of a held miss

int alloc_count = 0;
int freed_count = 0;
int done_take_count = 0;
always @(posedge clk) begin
  if (!rst) begin
    if (dut.u_pipe.alloc_valid) alloc_count++;
    if (mshr_freed) freed_count++;
    if (dut.u_pipe.s_done_valid && dut.u_pipe.s_done_ready) done_take_count++;
  end
end

// Send a probe, the held miss of a port, and wait for its answer
task automatic probe_wait(int port, longint unsigned va, int access, ref_ctx_t c, bit nofill,
                          output int id);
  int guard = 0;
  id = send(port, 0, va, access, PRIV_S, 0, c, 0, nofill, -1, 1);
  while (!reqs_all[id].answered && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  pass_check(reqs_all[id].answered, $sformatf("probe %0d answered", id));
endtask

// Count the valid ways of a set
function automatic int valid_ways(int set);
  return $countones(dut.u_pipe.u_compare.u_lookup.u_valid.valid_reg[set*4+:4]);
endfunction

// Probes that hit a 4 KiB way and a superpage, answered like hits
task automatic test_probe_hit();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 50), 0, 0);
  longint unsigned va4k = fresh_va(64'h1000);
  longint unsigned va2m = fresh_va(64'h20_0000);
  int id;
  int reads;
  int allocs;
  test_name = "probe_hit";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va4k, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(
      PT_SV48, root, va2m & ~64'h1f_ffff, fresh_pa(64'h20_0000), 1, PTE_LEAF_RWX, cycle
  ));

  // Fill both pages with ordinary misses
  void'(send(3, 0, va4k, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  void'(send(3, 1, here(va2m + 64'h3000), ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();

  // Probe each page: a translation with fill, no memory read, no MSHR
  reads  = ar_count;
  allocs = alloc_count;
  probe_wait(4, va4k, ACC_STORE, c, 0, id);
  pass_check(!reqs_all[id].absent && reqs_all[id].size == 0, "4 KiB probe hits");
  probe_wait(4, here(va2m + 64'h1_5000), ACC_FETCH, c, 0, id);
  pass_check(!reqs_all[id].absent && reqs_all[id].size == 2, "2 MiB probe hits the superpage");
  drain();
  pass_check(ar_count == reads, "probe hits read no memory");
  pass_check(alloc_count == allocs, "probe hits take no MSHR");
endtask

// Probes the slice cannot answer from its arrays come back absent and start nothing
task automatic test_probe_miss();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 51), 0, 0);
  longint unsigned va = fresh_va(64'h1000);
  longint unsigned va_ro = fresh_va(64'h1000);
  longint unsigned va_clean = fresh_va(64'h1000);
  int id;
  int reads;
  int walks;
  int allocs;
  test_name = "probe_miss";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root, va_ro, fresh_pa(64'h1000), 0, PTE_V | PTE_R | PTE_A, cycle));
  void'(pt_map(
      PT_SV48, root, va_clean, fresh_pa(64'h1000), 0, PTE_V | PTE_R | PTE_W | PTE_A, cycle
  ));

  // A page the slice never saw
  reads  = ar_count;
  walks  = walk_count;
  allocs = alloc_count;
  probe_wait(5, va, ACC_LOAD, c, 0, id);
  wait_cycles(20);
  pass_check(reqs_all[id].absent, "probe of an uncached page is absent");
  pass_check(ar_count == reads && walk_count == walks, "absent probe starts no walk");
  pass_check(alloc_count == allocs, "absent probe takes no MSHR");
  for (int i = 0; i < MSHRS; i++) begin
    pass_check(dut.u_miss.u_mshr.state_reg[i] == 0, $sformatf("MSHR %0d still free", i));
  end

  // The ordinary miss then walks and fills, and the next probe hits
  void'(send(5, 1, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(ar_count > reads, "ordinary miss walks after the absent probe");
  probe_wait(5, va, ACC_LOAD, c, 0, id);
  pass_check(!reqs_all[id].absent, "probe hits the page the miss filled");

  // A hit whose permission check fails
  void'(send(6, 0, va_ro, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  reads  = ar_count;
  allocs = alloc_count;
  probe_wait(6, va_ro, ACC_STORE, c, 0, id);
  pass_check(reqs_all[id].absent, "probe store to a read-only hit is absent");
  probe_wait(6, va_ro, ACC_LOAD, c, 0, id);
  pass_check(!reqs_all[id].absent, "probe load of the read-only hit hits");
  pass_check(ar_count == reads && alloc_count == allocs, "failed permission starts no walk");

  // A hit whose dirty check fails, until a store walk sets D
  void'(send(6, 1, va_clean, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  reads  = ar_count;
  allocs = alloc_count;
  probe_wait(7, va_clean, ACC_STORE, c, 0, id);
  pass_check(reqs_all[id].absent, "probe store to a clean hit is absent");
  pass_check(ar_count == reads && alloc_count == allocs, "failed dirty check starts no walk");
  void'(send(7, 1, va_clean, ACC_STORE, PRIV_S, 0, c, 0, 0));
  drain();
  probe_wait(7, va_clean, ACC_STORE, c, 0, id);
  pass_check(!reqs_all[id].absent, "probe store hits once the walk set D");

  // A nofill probe never hits
  reads  = ar_count;
  allocs = alloc_count;
  probe_wait(8, va, ACC_LOAD, c, 1, id);
  pass_check(reqs_all[id].absent, "nofill probe is absent");
  drain();
  pass_check(ar_count == reads && alloc_count == allocs, "nofill probe starts no walk");
endtask

// With every MSHR busy and a miss refused, a probe is answered at once and never refused
task automatic test_probe_busy();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 52), 0, 0);
  longint unsigned hot = fresh_va(64'h1000);
  longint unsigned cold = fresh_va(64'h1000);
  logic [`DZ_PORT_W:0] refused_before[4*8];
  logic [4*8-1:0] refused_valid_before;
  int freed;
  int takes;
  int allocs;
  int id;
  int refused_id[2];
  int guard = 0;
  bit busy;
  test_name = "probe_busy";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, hot, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root, cold, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(send(12, 0, hot, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();

  // Hold every MSHR with slow walks and have two more misses refused
  axi_cfg[SLICE_ID].r_latency_min = 300;
  axi_cfg[SLICE_ID].r_latency_max = 300;
  for (int i = 0; i < MSHRS; i++) begin
    longint unsigned va = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    void'(send(i / 2, i % 2, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  end
  for (int i = 0; i < 2; i++) begin
    longint unsigned va = fresh_va(64'h1000);
    void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
    refused_id[i] = send(8, i, va, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  end
  do begin
    @(posedge clk);
    guard++;
    busy = reqs_all[refused_id[0]].retries > 0 && reqs_all[refused_id[1]].retries > 0;
  end while (!busy && guard < 200);
  pass_check(busy, "two misses refused with every MSHR busy");
  pass_check(dut.u_miss.u_mshr.refused_valid_reg[1:0] == 2'b11, "refused list holds both");

  // Probe a cached and an uncached page while nothing frees
  for (int i = 0; i < 4 * 8; i++) refused_before[i] = dut.u_miss.u_mshr.refused_reg[i];
  refused_valid_before = dut.u_miss.u_mshr.refused_valid_reg;
  freed = freed_count;
  takes = done_take_count;
  allocs = alloc_count;
  probe_wait(12, hot, ACC_LOAD, c, 0, id);
  pass_check(!reqs_all[id].absent, "probe of a cached page hits behind busy MSHRs");
  probe_wait(13, cold, ACC_LOAD, c, 0, id);
  pass_check(reqs_all[id].absent, "probe of an uncached page is absent behind busy MSHRs");
  wait_cycles(3);
  pass_check(done_take_count == takes, "no walk ended while the probes passed");
  pass_check(freed_count == freed, "probes pulse no MSHR freed");
  pass_check(alloc_count == allocs, "probes take no MSHR");
  pass_check(dut.u_miss.u_mshr.refused_valid_reg == refused_valid_before,
             "refused list keeps its length");
  for (int i = 0; i < 4 * 8; i++) begin
    if (refused_valid_before[i])
      pass_check(dut.u_miss.u_mshr.refused_reg[i] == refused_before[i], $sformatf(
                 "refused list keeps entry %0d", i));
  end
  drain();
  settle_memory();
endtask

// A probe of a way that a pending sweep covers is absent until the sweep has passed its set
task automatic test_probe_sweep();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 53), 0, 0);
  longint unsigned base = fresh_va(64'h100_0000);
  longint unsigned va;
  int set;
  int id;
  int reads;
  int allocs;
  test_name = "probe_sweep";
  $display("tb_l2_slice: running %s", test_name);
  while (sweep_active) @(posedge clk);

  // Take the set the next sweep reads last
  set = (int'(dut.u_sweep.check_set_reg) + SETS - 1) % SETS;
  va  = here(base + 64'h4000 * set);
  pass_check(set_of_va(va) == set, "page in the set swept last");
  void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(send(9, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  probe_wait(9, va, ACC_LOAD, c, 0, id);
  pass_check(!reqs_all[id].absent, "probe hits before the sweep");

  // Sweep the address space and probe before the sweep reaches the set
  fence(FENCE_SFENCE, 0, 1, 0, 53, 0, 0, 0);
  wait_fences();
  pass_check(sweep_active, "sweep running");
  pass_check(valid_ways(set) > 0, "the way is still valid in its set");
  reads  = ar_count;
  allocs = alloc_count;
  probe_wait(9, va, ACC_LOAD, c, 0, id);
  pass_check(reqs_all[id].absent, "probe blocked by the sweep filter is absent");
  pass_check(ar_count == reads && alloc_count == allocs, "blocked probe starts no walk");
  pass_check(sweep_active && valid_ways(set) > 0, "the sweep had not reached the set");
  while (sweep_active) @(posedge clk);
  pass_check(valid_ways(set) == 0, "the sweep cleared the way");
  drain();
endtask

// A probe meeting a parity error is absent, and the way is cleared and counted
task automatic test_probe_parity();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 54), 0, 0);
  longint unsigned va = fresh_va(64'h1000);
  int set = set_of_va(va);
  int events;
  int ways;
  int reads;
  int allocs;
  int id;
  test_name = "probe_parity";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  flush_all();
  void'(send(10, 0, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(valid_ways(set) == 1, "one way of the set valid");
  for (int w = 0; w < 4; w++) begin
    case (w)
      0:
      dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[0].u_ram.g_model.mem[set][70];
      1:
      dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[1].u_ram.g_model.mem[set][70];
      2:
      dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[2].u_ram.g_model.mem[set][70];
      default:
      dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70] = !dut.u_pipe.gen_way_ram[3].u_ram.g_model.mem[set][70];
    endcase
  end
  events = parity_count;
  ways   = parity_way_count;
  reads  = ar_count;
  allocs = alloc_count;
  probe_wait(10, va, ACC_LOAD, c, 0, id);
  wait_cycles(4);
  pass_check(reqs_all[id].absent, "probe meeting a parity error is absent");
  pass_check(parity_count == events + 1 && parity_way_count == ways + 1,
             "the probe's parity error is counted once");
  pass_check(valid_ways(set) == 0, "the probe cleared the failing way");
  pass_check(ar_count == reads && alloc_count == allocs, "the probe started no walk");

  // The next lookup misses without a second error and walks
  void'(send(10, 1, va, ACC_LOAD, PRIV_S, 0, c, 0, 0));
  drain();
  pass_check(parity_count == events + 1, "a cleared way is not counted again");
  pass_check(ar_count > reads, "the ordinary miss walks");
endtask

// A probe and an ordinary miss of one page, back to back in both orders
task automatic test_probe_same_page();
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 55), 0, 0);
  longint unsigned va_a = fresh_va(64'h1000);
  longint unsigned va_b = fresh_va(64'h1000);
  int miss_id;
  int probe_id;
  int walks;
  int allocs;
  int merges;
  test_name = "probe_same_page";
  $display("tb_l2_slice: running %s", test_name);
  void'(pt_map(PT_SV48, root, va_a, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root, va_b, fresh_pa(64'h1000), 0, PTE_LEAF_RWX, cycle));

  // Miss first: the probe finds the walk's MSHR and merges onto nothing
  walks = walk_count;
  allocs = alloc_count;
  merges = merge_count;
  miss_id = send(11, 0, va_a, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  probe_id = send(12, 0, va_a, ACC_LOAD, PRIV_S, 0, c, 0, 0, -1, 1);
  drain();
  pass_check(first_accept[probe_id] == first_accept[miss_id] + 1,
             "probe taken right after the miss");
  pass_check(reqs_all[probe_id].absent, "probe behind a walk of its page is absent");
  pass_check(!reqs_all[miss_id].absent && reqs_all[miss_id].fill, "the miss walks and fills");
  pass_check(walk_count == walks + 1 && alloc_count == allocs + 1 && merge_count == merges,
             "one walk, one MSHR and no merge");

  // Probe first: absent, and the miss behind it walks as usual
  walks = walk_count;
  allocs = alloc_count;
  probe_id = send(12, 0, va_b, ACC_LOAD, PRIV_S, 0, c, 0, 0, -1, 1);
  miss_id = send(11, 1, va_b, ACC_LOAD, PRIV_S, 0, c, 0, 0);
  drain();
  pass_check(first_accept[miss_id] == first_accept[probe_id] + 1,
             "miss taken right after the probe");
  pass_check(reqs_all[probe_id].absent, "probe ahead of the miss is absent");
  pass_check(walk_count == walks + 1 && alloc_count == allocs + 1, "the miss alone walks");

  // Both pages now hit
  probe_id = send(12, 0, va_a, ACC_LOAD, PRIV_S, 0, c, 0, 0, -1, 1);
  drain();
  pass_check(!reqs_all[probe_id].absent, "probe hits the first page");
  probe_id = send(12, 0, va_b, ACC_LOAD, PRIV_S, 0, c, 0, 0, -1, 1);
  drain();
  pass_check(!reqs_all[probe_id].absent, "probe hits the second page");
endtask

// Probes mixed into random traffic with backpressure, errors and fences
task automatic test_probe_random(int count);
  longint unsigned root = pt_new_root(PT_SV48);
  ref_ctx_t c = make_ctx(pt_atp(PT_SV48, root, 56), 0, 0);
  longint unsigned vas[$];
  longint unsigned leaves[$];
  int probes = 0;
  int absent = 0;
  int first = next_id;
  test_name = "probe_random";
  $display("tb_l2_slice: running %s", test_name);
  axi_cfg[SLICE_ID].ar_ready_pct = 60;
  axi_cfg[SLICE_ID].r_latency_min = 2;
  axi_cfg[SLICE_ID].r_latency_max = 60;
  axi_cfg[SLICE_ID].reorder = 1'b1;
  present_gap_pct = 20;
  for (int i = 0; i < 16; i++) begin
    longint unsigned va = fresh_va(64'h1000);
    longint unsigned bits = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A;
    if ($urandom_range(1)) bits |= PTE_D;
    leaves.push_back(pt_map(PT_SV48, root, va, fresh_pa(64'h1000), 0, bits, cycle));
    vas.push_back(va);
  end
  for (int n = 0; n < count; n++) begin
    int port;
    int slot;
    longint unsigned va = vas[$urandom_range(vas.size()-1)];
    int access = $urandom_range(3);
    if ($urandom_range(2) == 0) begin
      port = 8 + $urandom_range(7);
      if (!probe_live.exists(port) && !probe_queued(port)) begin
        void'(send(port, 0, va, access, PRIV_S, 0, c, 0, $urandom_range(15) == 0, -1, 1));
        probes++;
      end
    end else begin
      free_slot(port, slot);
      void'(send(port, slot, va, access, PRIV_S, 0, c, 0, 0));
    end
    if ($urandom_range(3) == 0) @(posedge clk);
    if ($urandom_range(80) == 0) begin
      int victim = $urandom_range(vas.size() - 1);
      edit_pte(leaves[victim], mem_read(leaves[victim]) ^ PTE_W);
      fence(FENCE_SFENCE, vas[victim], 0, 1, 0, 1, 0, 0);
    end
  end
  drain();
  for (int id = first; id < next_id; id++)
    if (reqs_all[id].probe && reqs_all[id].absent) absent++;
  $display("tb_l2_slice: probe_random: %0d requests, %0d probes, %0d absent", count, probes,
           absent);
  pass_check(absent > 0 && absent < probes, "random probes both hit and come back absent");
  present_gap_pct = 0;
  settle_memory();
endtask

// Return 1 when a probe of a port waits to be presented
function automatic bit probe_queued(int port);
  foreach (send_q[i]) if (reqs_all[send_q[i]].probe && reqs_all[send_q[i]].port == port) return 1;
  if (cur_id >= 0 && reqs_all[cur_id].probe && reqs_all[cur_id].port == port) return 1;
  return 0;
endfunction

task automatic run_tests(string only);
  if (only == "" || only == "basic") test_basic();
  if (only == "" || only == "merge_fault") test_merge_fault();
  if (only == "" || only == "superpage_once") test_superpage_once();
  if (only == "" || only == "interleave") test_interleave();
  if (only == "" || only == "fill_bypass") test_fill_bypass();
  if (only == "" || only == "fence_race") test_fence_race();
  if (only == "" || only == "slow_memory") test_slow_memory();
  if (only == "" || only == "refused_order") test_refused_order();
  if (only == "" || only == "parity") test_parity();
  if (only == "" || only == "parity_ways") test_parity_ways();
  if (only == "" || only == "sweep") test_sweep();
  if (only == "" || only == "fence_range") test_fence_range();
  if (only == "" || only == "fence_fill_offsets") test_fence_fill_offsets();
  if (only == "" || only == "fence_exact_ways") test_fence_exact_ways();
  if (only == "" || only == "fence_exact_vvma") test_fence_exact_vvma();
  if (only == "" || only == "fence_parity") test_fence_parity();
  if (only == "" || only == "fence_range_blocks") test_fence_range_blocks();
  if (only == "" || only == "epoch_refill") test_epoch_refill();
  if (only == "" || only == "marked_replay") test_marked_replay();
  if (only == "" || only == "fence_starve") test_fence_starve();
  if (only == "" || only == "address_marks") test_address_marks();
  if (only == "" || only == "held_fences") test_held_fences();
  if (only == "" || only == "sweep_race") test_sweep_race();
  if (only == "" || only == "gstage_store") test_gstage_store();
  if (only == "" || only == "gstage_hit_perm") test_gstage_hit_perm();
  if (only == "" || only == "set_four_ways") test_set_four_ways();
  if (only == "" || only == "refill_same_way") test_refill_same_way();
  if (only == "" || only == "walk_cache_global") test_walk_cache_global();
  if (only == "" || only == "sp_256t") test_sp_256t();
  if (only == "" || only == "sp_random") test_sp_random(1500);
  if (only == "" || only == "history_256t") test_history_256t(300);
  if (only == "" || only == "high_tag") test_high_tag();
  if (only == "" || only == "top_fences") test_top_fences();
  if (only == "" || only == "high_merge") test_high_merge();
  if (only == "" || only == "probe" || only == "probe_hit") test_probe_hit();
  if (only == "" || only == "probe" || only == "probe_miss") test_probe_miss();
  if (only == "" || only == "probe" || only == "probe_busy") test_probe_busy();
  if (only == "" || only == "probe" || only == "probe_sweep") test_probe_sweep();
  if (only == "" || only == "probe" || only == "probe_parity") test_probe_parity();
  if (only == "" || only == "probe" || only == "probe_same_page") test_probe_same_page();
  if (only == "" || only == "probe" || only == "probe_random") test_probe_random(400);
  if (only == "" || only == "random") test_random(600);
  if (only == "" || only == "reset") test_reset();
endtask
