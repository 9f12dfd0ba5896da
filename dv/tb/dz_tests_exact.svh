// Exact fence tests, included in tb_top

// Slice whose sets the exact tests fill
localparam int EXACT_SLICE = 0;

// Page k of one set of the exact slice
function automatic longint unsigned exact_page(int set, int k);
  return 64'h0000_0000_5000_0000 + (conflict_vpn(EXACT_SLICE, set, k) << 12);
endfunction

// Give every core ASID domain 0, fixed memory latency and the memory log
task automatic exact_begin(string name);
  bit error;
  int fid;
  $display("[%0d] %s: %0d cores, %0d slices", cycle, name, NUM_CORES, NUM_SLICES);
  for (int c = 0; c < NUM_CORES; c++) begin
    u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4 * c), 32'h0, 4'hf, error);
    check(!error, $sformatf("%s: DOMAIN of core %0d written", name, c));
  end
  do_fence(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);
  precise_memory(20, 1'b0);
  precise_log_start();
endtask

// A lookup that must hit the L2: the model's answer, at most 8 cycles and no PTE read
task automatic exact_l2_hit(int core, int side, longint unsigned va, string what);
  int id;
  int reads;
  translate(core, side, va + 64'h18, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0, id);
  expect_model(id, what);
  reads = precise_reads(reqs[id].accept_cycle, reqs[id].rsp_cycle);
  check(latency(id) <= 8 && reads == 0, $sformatf(
        "%s: core %0d side %0d hits the L2 (latency %0d, %0d PTE reads)",
        what,
        core,
        side,
        latency(
            id
        ),
        reads
        ));
endtask

// A lookup that must hit the L1: the model's answer in the cycle after acceptance
task automatic exact_l1_hit(int core, int side, longint unsigned va, int priv, bit virt,
                            string what);
  int id;
  translate(core, side, va + 64'h20, side == SIDE_I ? ACC_FETCH : ACC_LOAD, priv, virt, id);
  expect_model(id, what);
  check(latency(id) == 1, $sformatf(
        "%s: core %0d side %0d hits its L1 (latency %0d)", what, core, side, latency(id)));
endtask

// A lookup that must walk again and return a new mapping
task automatic exact_walked(int core, int side, longint unsigned va, longint unsigned leaf,
                            longint unsigned pa, int size, int priv, bit virt, string what);
  int id;
  int reads;
  translate(core, side, va + 64'h28, side == SIDE_I ? ACC_FETCH : ACC_LOAD, priv, virt, id);
  expect_ok(id, pa, size, 0, what);
  expect_model(id, what);
  reads = precise_reads_of(leaf, reqs[id].accept_cycle, reqs[id].rsp_cycle);
  check(reads > 0, $sformatf(
        "%s: core %0d side %0d read the leaf PTE again (%0d reads)", what, core, side, reads));
endtask

// Check that the pages of one derived set displace each other: five pages in four ways
task automatic exact_set_shared(longint unsigned root, int set, longint unsigned pa, string name);
  longint unsigned leaf[5];
  int walked = 0;
  int id;
  for (int k = 0; k < 5; k++) begin
    leaf[k] =
        pt_map(PT_SV48, root, exact_page(set, k), pa + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle);
    check(slice_of(exact_page(set, k)) == EXACT_SLICE % NUM_SLICES, $sformatf(
          "%s: page %h is in slice %0d", name, exact_page(set, k), EXACT_SLICE % NUM_SLICES));
    translate(0, SIDE_D, exact_page(set, k), ACC_LOAD, PRIV_S, 0, id);
    expect_ok(id, pa + 64'h1000 * k, `DZ_SIZE_4K, 0, {name, ": set check fill"});
  end
  for (int k = 0; k < 5; k++) begin
    translate(0, SIDE_I, exact_page(set, k), ACC_FETCH, PRIV_S, 0, id);
    expect_ok(id, pa + 64'h1000 * k, `DZ_SIZE_4K, 0, {name, ": set check fetch"});
    if (precise_reads_of(leaf[k], reqs[id].accept_cycle, reqs[id].rsp_cycle) > 0) walked++;
  end
  $display("[%0d] %s: five pages of set %0d, %0d walked again from the I side", cycle, name, set,
           walked);
  check(walked > 0, $sformatf(
        "%s: five pages of set %0d do not fit its four ways (%0d walked again)", name, set, walked
        ));
endtask

// One set of four ways: the fenced page, another page, another ASID's page and a global page
task automatic test_exact_set_ways();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned root_other = pt_new_root(PT_SV48);
  int asid = 1;
  int asid_other = 2;
  int set = 40;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  longint unsigned fenced = exact_page(set, 1);
  longint unsigned other = exact_page(set, 2);
  longint unsigned global_page = exact_page(set, 3);
  longint unsigned pa = 64'h0000_0003_4000_0000;
  longint unsigned pa_new = pa + 64'h0010_0000;
  longint unsigned leaf;
  ctx_t ctx_main = ctx_make(pt_atp(PT_SV48, root, asid), 0, 0);
  ctx_t ctx_other = ctx_make(pt_atp(PT_SV48, root_other, asid_other), 0, 0);
  int id;
  int fid;
  exact_begin("exact_set_ways");
  set_ctx(0, ctx_main);
  exact_set_shared(root, set + 1, pa + 64'h0020_0000, "exact_set_ways");

  // Fill the four ways from core 0's D side
  leaf = pt_map(PT_SV48, root, fenced, pa, 0, PTE_LEAF_RWX, cycle);
  void'(pt_map(PT_SV48, root, other, pa + 64'h1000, 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root, global_page, pa + 64'h2000, 0, PTE_LEAF_RWX | PTE_G, cycle));
  void'(pt_map(PT_SV48, root_other, fenced, pa + 64'h3000, 0, PTE_LEAF_RWX, cycle));
  check_map(0, SIDE_D, fenced, ACC_LOAD, PRIV_S, 0, pa, `DZ_SIZE_4K, 0, "fill fenced page");
  check_map(0, SIDE_D, other, ACC_LOAD, PRIV_S, 0, pa + 64'h1000, `DZ_SIZE_4K, 0,
            "fill other page");
  check_map(0, SIDE_D, global_page, ACC_LOAD, PRIV_S, 0, pa + 64'h2000, `DZ_SIZE_4K, 0,
            "fill global page");
  set_ctx(0, ctx_other);
  check_map(0, SIDE_D, fenced, ACC_LOAD, PRIV_S, 0, pa + 64'h3000, `DZ_SIZE_4K, 0,
            "fill other ASID's page");
  set_ctx(0, ctx_main);
  $display("[%0d] exact_set_ways: slice %0d set %0d holds %h (ASID %0d and %0d), %h, global %h",
           cycle, EXACT_SLICE % NUM_SLICES, set, fenced, asid, asid_other, other, global_page);

  // Remap the page and fence it for its ASID only
  void'(pt_map(PT_SV48, root, fenced, pa_new, 0, PTE_LEAF_RWX, cycle));
  if (fencer != 0) set_ctx(fencer, ctx_main);
  do_fence(fencer, fence_make(`DZ_FENCE_SFENCE, fenced, 0, 1, asid, 0, 0, 0), fid);
  $display("[%0d] exact_set_ways: fence accepted %0d, done %0d", cycle, fences[fid].accept_cycle,
           fences[fid].done_cycle);

  // The three other ways still hit the L2 from L1s that never held them
  for (int n = 0; n < (NUM_CORES > 1 ? 2 : 1); n++) begin
    int core = n;
    int side = n == 0 ? SIDE_I : SIDE_D;
    set_ctx(core, ctx_main);
    exact_l2_hit(core, side, other, "other page of the set after the fence");
    exact_l2_hit(core, side, global_page, "global page of the set after the fence");
    set_ctx(core, ctx_other);
    exact_l2_hit(core, side, fenced, "other ASID's page of the set after the fence");
    set_ctx(core, ctx_main);
    if (n == 0)
      exact_walked(core, side, fenced, leaf, pa_new, `DZ_SIZE_4K, PRIV_S, 0,
                   "fenced page after the fence");
    else exact_l2_hit(core, side, fenced, "fenced page refilled by the first lookup");
  end
  check_map(0, SIDE_D, fenced, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0,
            "fenced page from the D side that held it");
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Fence and fill race. With other_set clear the walked page is the fenced page; with it set the
// walk fills another set of the same slice while a held page is fenced
task automatic exact_race(string what, bit other_set, int span_before, int span_after);
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = other_set ? 4 : 3;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  ctx_t ctx = ctx_make(pt_atp(PT_SV48, root, asid), 0, 0);
  longint unsigned fenced = exact_page(90, 1);
  longint unsigned fenced_leaf = 0;
  longint unsigned fenced_pa;
  longint unsigned pa_base = other_set ? 64'h0000_0003_c000_0000 : 64'h0000_0003_a000_0000;
  longint unsigned walk_base = 64'h0000_0000_5c00_0000 + 64'h0020_0000 * other_set;
  int delta = -1;
  int attempts = 0;
  int limit = 4 * (span_before + span_after + 1);
  bit covered[int];
  int missing = 0;
  int id;
  $display("[%0d] exact_fill_offsets: %s, fence at %0d to %0d cycles of the fill's last R beat",
           cycle, what, -span_before, span_after);
  set_ctx(0, ctx);
  if (fencer != 0) set_ctx(fencer, ctx);

  // Warm the walk caches of the walked region, and fill the held page
  void'(pt_map(
      PT_SV48, root, walk_base + 64'h1f_f000, pa_base + 64'h0ff_f000, 0, PTE_LEAF_RWX, cycle
  ));
  check_map(0, SIDE_D, walk_base + 64'h1f_f000, ACC_LOAD, PRIV_S, 0, pa_base + 64'h0ff_f000,
            `DZ_SIZE_4K, 0, {what, ": warm walk"});
  if (other_set) begin
    fenced_pa   = pa_base + 64'h0100_0000;
    fenced_leaf = pt_map(PT_SV48, root, fenced, fenced_pa, 0, PTE_LEAF_RWX, cycle);
    check_map(0, SIDE_D, fenced, ACC_LOAD, PRIV_S, 0, fenced_pa, `DZ_SIZE_4K, 0, {
              what, ": held page fill"});
  end

  // Step -1 calibrates the cycles from acceptance to the walk's last R beat
  for (int step = -1; step <= span_before + span_after && attempts < limit; step++) begin
    int offset = step - span_before;
    longint unsigned va = other_set ? exact_page(
        91, attempts + 2
    ) : walk_base + 64'h1000 * attempts;
    longint unsigned pa_old = pa_base + 64'h2000 * attempts;
    longint unsigned pa_new = pa_old + 64'h1000;
    longint unsigned leaf;
    longint unsigned r_cycle = 0;
    longint unsigned fenced_next = fenced_pa + 64'h0001_0000;
    int fid = -1;
    attempts++;
    leaf = pt_map(PT_SV48, root, va, pa_old, 0, PTE_LEAF_RWX, cycle);
    if (other_set)
      check(slice_of(va) == slice_of(fenced), $sformatf(
            "%s: filled page %h shares the slice of %h", what, va, fenced));
    issue(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
    while (!reqs[id].accepted) tick();

    // Remap, then present the fence so that it is accepted at the target cycle
    if (step >= 0) begin
      longint target = longint'(reqs[id].accept_cycle) + longint'(delta) + longint'(offset);
      while (longint'(cycle) + 1 < target) tick();
      if (other_set) begin
        void'(pt_map(PT_SV48, root, fenced, fenced_next, 0, PTE_LEAF_RWX, cycle));
        fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, fenced, 0, 1, asid, 0, 0, 0));
      end else begin
        void'(pt_map(PT_SV48, root, va, pa_new, 0, PTE_LEAF_RWX, cycle));
        fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, va, 0, 1, asid, 0, 0, 0));
      end
    end
    wait_req(id);
    if (fid >= 0) wait_fence(fid);
    r_cycle = 0;
    for (int s = 0; s < NUM_SLICES && r_cycle == 0; s++)
    foreach (axi_log[s][i])
    if (!axi_log[s][i].atomic && axi_log[s][i].addr == leaf && r_cycle == 0 &&
      axi_log[s][i].start_cycle >= reqs[id].accept_cycle && axi_log[s][i].end_cycle != 0)
      r_cycle = axi_log[s][i].end_cycle;
    if (step < 0) begin
      check(r_cycle != 0, {what, ": calibration walk read its leaf"});
      delta = int'(r_cycle - reqs[id].accept_cycle);
      expect_ok(id, pa_old, `DZ_SIZE_4K, 0, {what, ": calibration walk"});
      $display("[%0d] exact_fill_offsets: leaf R beat %0d cycles after acceptance", cycle, delta);
      continue;
    end

    // Count the offset reached, and retry it with the timing corrected when it was missed
    if (r_cycle != 0 && fences[fid].done) begin
      int actual = int'(fences[fid].accept_cycle) - int'(r_cycle);
      covered[actual] = 1'b1;
      if (actual != offset) begin
        delta += offset - actual;
        step--;
      end
    end
    if (other_set) begin
      string at = $sformatf(
          "%s, fence %0d cycles from the fill's leaf R beat",
          what,
          int'(fences[fid].accept_cycle) - int'(r_cycle)
      );
      expect_model(id, {at, ": the filled page"});
      fenced_pa = fenced_next;
      exact_walked(0, SIDE_I, fenced, fenced_leaf, fenced_pa, `DZ_SIZE_4K, PRIV_S, 0, {
                   at, ": fenced page"});
      check_map(0, SIDE_D, fenced, ACC_LOAD, PRIV_S, 0, fenced_pa, `DZ_SIZE_4K, 0, {
                at, ": fenced page from the D side"});
      if (fencer != 0)
        check_map(fencer, SIDE_D, fenced, ACC_LOAD, PRIV_S, 0, fenced_pa, `DZ_SIZE_4K, 0, {
                  at, ": fenced page from the issuing core"});
    end else begin
      string at = $sformatf(
          "%s, fence %0d cycles from the leaf R beat",
          what,
          int'(fences[fid].accept_cycle) - int'(r_cycle)
      );
      if (reqs[id].ppn != pa_old >> 12)
        expect_ok(id, pa_new, `DZ_SIZE_4K, 0, {at, ": in-flight answer is one of the mappings"});
      check_map(0, SIDE_I, va, ACC_FETCH, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
                at, ": I side after done"});
      check_map(0, SIDE_D, va, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
                at, ": D side after done"});
      if (fencer != 0)
        check_map(fencer, SIDE_D, va, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
                  at, ": issuing core after done"});
    end
  end
  for (int offset = -span_before; offset <= span_after; offset++)
    if (!covered.exists(offset)) missing++;
  check(missing == 0, $sformatf(
        "%s: fence accepted at every offset from %0d to %0d of the leaf R beat, %0d missing",
        what,
        -span_before,
        span_after,
        missing
        ));
  $display("[%0d] exact_fill_offsets: %s, %0d offsets in %0d walks", cycle, what, covered.num(),
           attempts);
endtask

task automatic test_exact_fill_offsets();
  int span = 16;
  void'($value$plusargs("exact_span=%d", span));
  exact_begin("exact_fill_offsets");
  exact_race("fenced page filled across the fence", 1'b0, span, span);
  exact_race("fill to another set of the slice across a single-page fence", 1'b1, span, span);
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Parity errors planted into one L2 way RAM word between two clock edges
int exact_flip_slice = -1;
int exact_flip_way = -1;
int exact_flip_set = 0;

// The probe reaches into the way RAM models, so it is compiled only with its test
`ifdef DZ_TEST_exact_parity
for (genvar s = 0; s < NUM_SLICES; s++) begin : g_exact_parity
  if (PARITY_EN != 0) begin : g_on
    initial
      forever begin
        @(negedge clk);
        if (exact_flip_slice == s && exact_flip_way >= 0) begin
          case (exact_flip_way)
            0:
            u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[0].u_ram.g_model.mem[exact_flip_set][70] =
          !u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[0].u_ram.g_model.mem[exact_flip_set][70];
            1:
            u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[1].u_ram.g_model.mem[exact_flip_set][70] =
          !u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[1].u_ram.g_model.mem[exact_flip_set][70];
            2:
            u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[2].u_ram.g_model.mem[exact_flip_set][70] =
          !u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[2].u_ram.g_model.mem[exact_flip_set][70];
            default:
            u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[3].u_ram.g_model.mem[exact_flip_set][70] =
          !u_dut.g_slice[s].u_slice.u_pipe.gen_way_ram[3].u_ram.g_model.mem[exact_flip_set][70];
          endcase
          exact_flip_way = -1;
        end
      end
  end
end
`endif

// Flip one parity-covered bit of a way of a set, as the slice unit test does
task automatic exact_flip(int slice, int way, int set);
  exact_flip_slice = slice;
  exact_flip_set   = set;
  exact_flip_way   = way;
  while (exact_flip_way >= 0) tick();
endtask

// A parity error in the fenced set during a single-page fence, in each way in turn
task automatic test_exact_parity();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 1;
  int slice = EXACT_SLICE % NUM_SLICES;
  int rounds_other_walked = 0;
  int rise_total = 0;
  logic [31:0] count_start;
  logic [31:0] count_end;
  logic [31:0] count_before;
  logic [31:0] count_fence;
  logic [31:0] count_after;
  logic [31:0] log_value;
  bit error;
  int fid;
  exact_begin("exact_parity");
  if (PARITY_EN == 0) begin
    check(1'b0, "exact_parity needs a build with parity");
    return;
  end
  set_ctx(0, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  exact_set_shared(root, 119, 64'h0000_0003_5f00_0000, "exact_parity");
  u_apb.read(`DZ_REG_PARITY_COUNT, count_start, error);

  // Check the injection on a lookup: one page in a set whose four ways are all corrupted
  begin
    longint unsigned page = exact_page(118, 1);
    longint unsigned leaf = pt_map(
        PT_SV48, root, page, 64'h0000_0003_5e00_0000, 0, PTE_LEAF_RWX, cycle
    );
    check_map(0, SIDE_D, page, ACC_LOAD, PRIV_S, 0, 64'h0000_0003_5e00_0000, `DZ_SIZE_4K, 0,
              "injection check: fill");
    u_apb.read(`DZ_REG_PARITY_COUNT, count_before, error);
    for (int way = 0; way < 4; way++) exact_flip(slice, way, 118);
    exact_walked(0, SIDE_I, page, leaf, 64'h0000_0003_5e00_0000, `DZ_SIZE_4K, PRIV_S, 0,
                 "injection check: lookup of a corrupted way");
    u_apb.read(`DZ_REG_PARITY_COUNT, count_after, error);
    $display("[%0d] exact_parity: injection check, PARITY_COUNT %0d -> %0d", cycle, count_before,
             count_after);
    check(count_after == count_before + 1, $sformatf(
          "injection check: a lookup counts the corrupted way once (PARITY_COUNT %0d -> %0d)",
          count_before,
          count_after
          ));
    rise_total += int'(count_after - count_before);
  end
  for (int way = 0; way < 4; way++) begin
    int set = 120 + way;
    longint unsigned pa = 64'h0000_0003_6000_0000 + 64'h0010_0000 * way;
    longint unsigned page[4];
    longint unsigned leaf[4];
    int others_walked = 0;
    int id;
    string what = $sformatf("parity error in way %0d of set %0d", way, set);

    // Fill the set with the fenced page (0) and three others
    for (int k = 0; k < 4; k++) begin
      page[k] = exact_page(set, k + 1);
      leaf[k] = pt_map(PT_SV48, root, page[k], pa + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle);
      check_map(0, SIDE_D, page[k], ACC_LOAD, PRIV_S, 0, pa + 64'h1000 * k, `DZ_SIZE_4K, 0, {
                what, ": fill"});
    end
    u_apb.write(`DZ_REG_PARITY_LOG, 32'h8000_0000, 4'h8, error);
    check(!error, {what, ": PARITY_LOG cleared"});
    u_apb.read(`DZ_REG_PARITY_COUNT, count_before, error);

    // Corrupt the way, remap the fenced page and fence it
    exact_flip(slice, way, set);
    void'(pt_map(PT_SV48, root, page[0], pa + 64'h8000, 0, PTE_LEAF_RWX, cycle));
    do_fence(0, fence_make(`DZ_FENCE_SFENCE, page[0], 0, 1, asid, 0, 0, 0), fid);
    tick(2);
    u_apb.read(`DZ_REG_PARITY_COUNT, count_fence, error);
    u_apb.read(`DZ_REG_PARITY_LOG, log_value, error);
    $display("[%0d] exact_parity: %s: PARITY_COUNT %0d -> %0d at done, PARITY_LOG %h", cycle,
             what, count_before, count_fence, log_value);

    // Every page answers correctly; the fenced page and at most one other page walk
    exact_walked(0, SIDE_I, page[0], leaf[0], pa + 64'h8000, `DZ_SIZE_4K, PRIV_S, 0, {
                 what, ": fenced page"});
    for (int k = 1; k < 4; k++) begin
      translate(0, SIDE_I, page[k] + 64'h30, ACC_FETCH, PRIV_S, 0, id);
      expect_ok(id, pa + 64'h1000 * k, `DZ_SIZE_4K, 0, {what, ": other page"});
      expect_model(id, {what, ": other page"});
      if (precise_reads_of(leaf[k], reqs[id].accept_cycle, reqs[id].rsp_cycle) > 0)
        others_walked++;
      else
        check(latency(id) <= 8, $sformatf(
              "%s: page %h hits the L2 (latency %0d)", what, page[k], latency(id)));
    end
    u_apb.read(`DZ_REG_PARITY_COUNT, count_after, error);
    $display(
        "[%0d] exact_parity: %s: %0d of the three other pages walked again, PARITY_COUNT %0d",
        cycle, what, others_walked, count_after);
    check(
        others_walked <= 1, $sformatf(
        "%s: only the failing way is dropped (%0d other pages walked again)", what, others_walked
        ));
    if (others_walked == 1) begin
      rounds_other_walked++;
      check(count_fence == count_before + 1, $sformatf(
            "%s: the fence's read counts the error (PARITY_COUNT %0d -> %0d)",
            what,
            count_before,
            count_fence
            ));
      check(
          log_value[31] && log_value[7:0] == set && log_value[9:8] == way &&
          log_value[13:12] == slice,
          $sformatf(
          "%s: PARITY_LOG %h names slice %0d set %0d way %0d", what, log_value, slice, set, way));
      check(
          count_after == count_fence, $sformatf(
          "%s: the error is counted once (PARITY_COUNT %0d after the lookups)", what, count_after
          ));
    end else begin
      logic [31:0] log_after;
      check(count_after <= count_before + 1, $sformatf(
            "%s: the fenced page's way is counted at most once (PARITY_COUNT %0d -> %0d)",
            what,
            count_before,
            count_after
            ));

      // The fence may drop the fenced page's way with or without counting it, but a counted
      // error is logged with it, and nothing is logged without a count
      u_apb.read(`DZ_REG_PARITY_LOG, log_after, error);
      check(log_value[31] == (count_fence != count_before), $sformatf(
            "%s: PARITY_LOG %h at done agrees with PARITY_COUNT %0d -> %0d",
            what,
            log_value,
            count_before,
            count_fence
            ));
      check(log_after[31] == (count_after != count_before), $sformatf(
            "%s: PARITY_LOG %h after the lookups agrees with PARITY_COUNT %0d -> %0d",
            what,
            log_after,
            count_before,
            count_after
            ));
      if (log_after[31])
        check(
            log_after[7:0] == set && log_after[9:8] == way && log_after[13:12] == slice,
            $sformatf(
            "%s: PARITY_LOG %h names slice %0d set %0d way %0d", what, log_after, slice, set, way
            ));
      $display("[%0d] exact_parity: %s: the fenced page's way, PARITY_LOG %h after the lookups",
               cycle, what, log_after);
    end
    rise_total += int'(count_after - count_before);
  end

  // Check that no error was counted outside the checked windows
  u_apb.read(`DZ_REG_PARITY_COUNT, count_end, error);
  $display("[%0d] exact_parity: PARITY_COUNT %0d -> %0d over the test, %0d in the checked windows",
           cycle, count_start, count_end, rise_total);
  check(count_end - count_start == 32'(rise_total) && rise_total <= 5, $sformatf(
        "exact_parity: PARITY_COUNT rose by %0d over the test, %0d in the checked windows, at most 5",
        count_end - count_start,
        rise_total
        ));
  check(rounds_other_walked == 3, $sformatf(
        "one of the four ways holds the fenced page, the error dropped another page in %0d rounds",
        rounds_other_walked
        ));
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Pages of one address space on every core and both sides
task automatic exact_load_all(longint unsigned pages[$], int priv, bit virt, string what);
  int id;
  for (int c = 0; c < NUM_CORES; c++)
    foreach (pages[i])
      for (int side = 0; side < 2; side++) begin
        translate(c, side, pages[i], side == SIDE_I ? ACC_FETCH : ACC_LOAD, priv, virt, id);
        expect_model(id, what);
      end
endtask

// A single-page fence keeps the rest of the page's 16-page block in the L1s; a 3-page range
// across a block boundary keeps the pages outside both blocks
task automatic test_exact_l1_block();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned root_big = pt_new_root(PT_SV48);
  ctx_t ctx_main = ctx_make(pt_atp(PT_SV48, root, 1), 0, 0);
  ctx_t ctx_big = ctx_make(pt_atp(PT_SV48, root_big, 2), 0, 0);
  longint unsigned block = 64'h0000_0000_7004_0000;
  longint unsigned fenced = block + 64'h5000;
  longint unsigned big = fenced & ~64'h1f_ffff;
  longint unsigned pa = 64'h0000_0003_7000_0000;
  longint unsigned pa_big = 64'h0000_0003_8000_0000;
  longint unsigned fenced_leaf;
  longint unsigned big_leaf;
  longint unsigned pages[$];
  longint unsigned kept[$];
  longint unsigned probe[$];
  longint unsigned range_base = 64'h0000_0000_7100_0000;
  int fid;
  exact_begin("exact_l1_block");

  // Sixteen pages of one block in ASID 1 and a 2 MiB page over them in ASID 2, on every L1
  for (int k = 0; k < 16; k++) begin
    longint unsigned leaf = pt_map(
        PT_SV48, root, block + 64'h1000 * k, pa + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    );
    if (k == 5) fenced_leaf = leaf;
    pages.push_back(block + 64'h1000 * k);
    if (k != 5) kept.push_back(block + 64'h1000 * k);
  end
  big_leaf = pt_map(PT_SV48, root_big, big, pa_big, 1, PTE_LEAF_RWX, cycle);
  probe.push_back(fenced);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_big);
  exact_load_all(probe, PRIV_S, 0, "2 MiB page fill");
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int side = 0; side < 2; side++)
    exact_l1_hit(c, side, fenced, PRIV_S, 0, "2 MiB page before the fence");
    set_ctx(c, ctx_main);
  end
  exact_load_all(pages, PRIV_S, 0, "block fill");
  for (int c = 0; c < NUM_CORES; c++)
    foreach (kept[i])
      for (int side = 0; side < 2; side++)
        exact_l1_hit(c, side, kept[i], PRIV_S, 0, "block page before the fence");
  $display("[%0d] exact_l1_block: block %h and 2 MiB page %h held on %0d cores", cycle, block,
           big, NUM_CORES);

  // Remap the page and the 2 MiB page, and fence the page for every ASID
  void'(pt_map(PT_SV48, root, fenced, pa + 64'h0010_0000, 0, PTE_LEAF_RWX, cycle));
  void'(pt_map(PT_SV48, root_big, big, pa_big + 64'h0020_0000, 1, PTE_LEAF_RWX, cycle));
  do_fence(NUM_CORES - 1, fence_make(`DZ_FENCE_SFENCE, fenced, 0, 1, 0, 1, 0, 0), fid);
  $display("[%0d] exact_l1_block: single-page fence of %h done", cycle, fenced);
  for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++) begin
      foreach (kept[i]) exact_l1_hit(c, side, kept[i], PRIV_S, 0, "block page after the fence");
      if (c == 0 && side == SIDE_I)
        exact_walked(c, side, fenced, fenced_leaf, pa + 64'h0010_0000, `DZ_SIZE_4K, PRIV_S, 0,
                     "fenced page after the fence");
      else
        check_map(c, side, fenced, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0,
                  pa + 64'h0010_0000, `DZ_SIZE_4K, 0, "fenced page after the fence");
    end
  for (int c = 0; c < NUM_CORES; c++) begin
    set_ctx(c, ctx_big);
    for (int side = 0; side < 2; side++)
    if (c == 0 && side == SIDE_I)
      exact_walked(c, side, fenced + 64'h100, big_leaf, pa_big + 64'h0020_0000 + (fenced - big),
                   `DZ_SIZE_2M, PRIV_S, 0, "2 MiB page over the fenced page after the fence");
    else
      check_map(c, side, fenced + 64'h100, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0,
                pa_big + 64'h0020_0000 + (fenced - big), `DZ_SIZE_2M, 0,
                "2 MiB page over the fenced page after the fence");
    set_ctx(c, ctx_main);
  end

  // Start again from empty L1s for the range
  do_fence(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);
  pages.delete();
  kept.delete();
  for (int n = 8; n < 56; n++) begin
    bit outside = n < 16 || n >= 48;
    bit ranged = n >= 30 && n <= 32;
    if (outside || ranged || n == 20 || n == 40) begin
      void'(pt_map(
          PT_SV48,
          root,
          range_base + 64'h1000 * n,
          pa + 64'h0020_0000 + 64'h1000 * n,
          0,
          PTE_LEAF_RWX,
          cycle
      ));
      pages.push_back(range_base + 64'h1000 * n);
      if (outside) kept.push_back(range_base + 64'h1000 * n);
    end
  end
  exact_load_all(pages, PRIV_S, 0, "range pages fill");
  for (int c = 0; c < NUM_CORES; c++)
    foreach (kept[i])
      for (int side = 0; side < 2; side++)
        exact_l1_hit(c, side, kept[i], PRIV_S, 0, "page outside the blocks before the range");
  for (int n = 30; n <= 32; n++)
    void'(pt_map(
        PT_SV48,
        root,
        range_base + 64'h1000 * n,
        pa + 64'h0040_0000 + 64'h1000 * n,
        0,
        PTE_LEAF_RWX,
        cycle
    ));
  do_fence(NUM_CORES - 1, fence_make(
           `DZ_FENCE_SFENCE, range_base + 64'h1000 * 30, 0, 3, 1, 0, 0, 0), fid);
  $display("[%0d] exact_l1_block: range of pages 30 to 32 of %h done", cycle, range_base);
  for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++) begin
      foreach (kept[i])
      exact_l1_hit(c, side, kept[i], PRIV_S, 0, "page outside the blocks after the range");
      for (int n = 30; n <= 32; n++)
      check_map(c, side, range_base + 64'h1000 * n, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S,
                0, pa + 64'h0040_0000 + 64'h1000 * n, `DZ_SIZE_4K, 0,
                "ranged page after the range");
    end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// A single-page HFENCE.GVMA names a guest-physical page that no guest virtual address equals
task automatic test_exact_gvma_gpa();
  guest_t g;
  longint unsigned gva = 64'h0000_0000_0000_1000;
  longint unsigned gpa = 64'h0000_0000_8000_0000;
  longint unsigned pa_old = 64'h0000_0003_9000_0000;
  longint unsigned pa_new = 64'h0000_0003_9010_0000;
  longint unsigned pages[$];
  int fid;
  int id;
  exact_begin("exact_gvma_gpa");
  if (HYP_EN == 0) begin
    check(1'b0, "exact_gvma_gpa needs two-stage translation");
    return;
  end
  g = guest_new(PT_SV48, PT_SV48X4, 3, 9);
  void'(guest_map(g, gva, gpa, 0, PTE_LEAF_URWX, pa_old, 0, PTE_GSTAGE));

  // A guest page at the GVA equal to the fenced GPA, mapped elsewhere
  void'(guest_map(
      g, gpa, gpa + 64'h0010_0000, 0, PTE_LEAF_URWX, pa_old + 64'h2000, 0, PTE_GSTAGE
  ));
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, guest_ctx(g));
  pages.push_back(gva);
  pages.push_back(gpa);
  exact_load_all(pages, PRIV_U, 1, "guest fill");
  $display("[%0d] exact_gvma_gpa: GVA %h on GPA %h held on %0d cores", cycle, gva, gpa,
           NUM_CORES);

  // The hypervisor moves the guest-physical page and fences it
  void'(pt_map(g.gmode, g.groot, gpa, pa_new, 0, PTE_GSTAGE, cycle));
  do_fence(NUM_CORES - 1, fence_make(`DZ_FENCE_HGVMA, gpa, 0, 1, 0, 0, g.vmid, 0), fid);
  $display("[%0d] exact_gvma_gpa: HFENCE.GVMA of GPA %h done", cycle, gpa);
  for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++) begin
      translate(c, side, gva + 64'h40, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_U, 1, id);
      expect_ok(
          id, pa_new, `DZ_SIZE_4K, 0, $sformatf(
          "core %0d side %0d: GVA %h after the fence returns the new host page", c, side, gva));
      expect_model(id, "GVA after the fence");
      translate(c, side, gpa + 64'h40, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_U, 1, id);
      expect_model(id, "GVA equal to the fenced GPA after the fence");
    end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Two 2-page ranges across a 16-page block boundary and a single-page fence, presented in one
// cycle under the L2 load
task automatic test_perf_fence_crossing();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned pages[32][$];
  int per_port = NUM_CORES > 2 ? 64 : 128;
  int rounds = 16;
  int drain_max = 0;
  int single_lat[$];
  int range_lat[$];
  int single_worst = -1;
  int range_worst = -1;
  void'($value$plusargs("crossing_rounds=%d", rounds));
  if (NUM_CORES < 2) begin
    check(1'b0, "perf_fence_crossing needs two cores");
    return;
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, 1), 0, 0));
  for (int c = 0; c < NUM_CORES; c++) begin
    drain_delay[c] = 4 + 2 * c;
    if (drain_delay[c] > drain_max) drain_max = drain_delay[c];
  end
  warm_pages(root, per_port, pages);
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].r_latency_min = 50;
    axi_cfg[s].r_latency_max = 70;
  end
  $display("[%0d] perf_fence_crossing: %0d pages warm per port, load starts", cycle, per_port);
  start_load(pages, 20, 4 * per_port);
  tick(200);
  for (int round = 0; round < rounds; round++) begin
    int range_cores[$];
    int single_core;
    int fids[$];
    int single_fid;
    string ranges_done = "";
    int first = (64 * round) % (2 * NUM_CORES * per_port);
    longint unsigned single_va = 64'h0000_0000_2000_0000 + 64'h1000 * (first + 40);
    int id;

    // Rotate the roles, so that the round-robin order between the cores varies
    if (NUM_CORES > 2) begin
      range_cores.push_back(round % NUM_CORES);
      range_cores.push_back((round + 1) % NUM_CORES);
      single_core = (round + 2) % NUM_CORES;
    end else begin
      range_cores.push_back(round % 2);
      single_core = (round + 1) % 2;
    end

    // Remap the fenced pages of the load's working set, then fence them in one cycle
    foreach (range_cores[i]) begin
      longint unsigned va = 64'h0000_0000_2000_0000 + 64'h1000 * (first + 16 * i + 15);
      for (int k = 0; k < 2; k++)
      void'(pt_map(
          PT_SV48,
          root,
          va + 64'h1000 * k,
          64'h5_0000_0000 + ((va + 64'h1000 * k) & 64'hfff_f000),
          0,
          PTE_LEAF_RWX,
          cycle
      ));
      fids.push_back(fence_push(range_cores[i], fence_make(`DZ_FENCE_SFENCE, va, 0, 2, 1, 0, 0, 0)
                     ));
    end
    void'(pt_map(
        PT_SV48,
        root,
        single_va,
        64'h5_0000_0000 + (single_va & 64'hfff_f000),
        0,
        PTE_LEAF_RWX,
        cycle
    ));
    single_fid =
        fence_push(single_core, fence_make(`DZ_FENCE_SFENCE, single_va, 0, 1, 1, 0, 0, 0));
    foreach (fids[i]) wait_fence(fids[i]);
    wait_fence(single_fid);
    foreach (fids[i])
    if (fences[fids[i]].done)
      range_lat.push_back(int'(fences[fids[i]].done_cycle - fences[fids[i]].present_cycle));
    if (fences[single_fid].done)
      single_lat.push_back(
          int'(fences[single_fid].done_cycle - fences[single_fid].present_cycle));
    foreach (fids[i]) ranges_done = {ranges_done, $sformatf(" %0d", fences[fids[i]].done_cycle)};
    $display("[%0d] perf_fence_crossing: round %0d, single-page fence of core %0d", cycle, round,
             single_core);
    $display("[%0d] perf_fence_crossing: presented %0d, accepted %0d, done %0d, ranges done%s",
             cycle, fences[single_fid].present_cycle, fences[single_fid].accept_cycle,
             fences[single_fid].done_cycle, ranges_done);

    // The fenced pages return their new mappings to the cores that fenced them
    translate(single_core, SIDE_D, single_va, ACC_LOAD, PRIV_S, 0, id);
    expect_ok(id, 64'h5_0000_0000 + (single_va & 64'hfff_f000), `DZ_SIZE_4K, 0,
              "single-page fence: new mapping after done");
    foreach (range_cores[i]) begin
      longint unsigned va = 64'h0000_0000_2000_0000 + 64'h1000 * (first + 16 * i + 16);
      translate(range_cores[i], SIDE_D, va, ACC_LOAD, PRIV_S, 0, id);
      expect_ok(id, 64'h5_0000_0000 + (va & 64'hfff_f000), `DZ_SIZE_4K, 0,
                "range across a block boundary: new mapping after done");
    end
    tick(100 + $urandom_range(60));
  end
  load_running = 0;
  wait fork;
  foreach (single_lat[i]) if (single_lat[i] > single_worst) single_worst = single_lat[i];
  foreach (range_lat[i]) if (range_lat[i] > range_worst) range_worst = range_lat[i];
  $display("[%0d] perf_fence_crossing: load of %0d requests, p99 %0d cycles", cycle,
           load_lat.size(), percentile(load_lat, 99));
  $display(
      "[%0d] perf_fence_crossing: %0d singles, %0d ranges, drain %0d, worst single %0d, range %0d",
      cycle, single_lat.size(), range_lat.size(), drain_max, single_worst, range_worst);
  check(single_lat.size() == rounds, $sformatf(
        "every single-page fence measured (%0d of %0d)", single_lat.size(), rounds));
  measure("single_fence_behind_ranges_latency_minus_drain", single_worst - drain_max, 32,
          "cycles");
  measure("crossing_range_fence_latency_minus_drain", range_worst - drain_max, 300, "cycles");
  bfm_defaults();
endtask
