// L1 TLB unit tests, included in the bench

// Figures for the closing report
int hit_latency_max;
int hit_latency_min;
real back_to_back_rate;
bit [63:0] working[$];
ctx_t pool[$];
bit pool_virt[$];
int pool_index;

task automatic begin_test(string name);
  errors = 0;
  defaults();
  reset_dut(2);
  response_log.delete();
  starve_at.delete();
  $display("[%s] %0d: test %s", NAME, cyc, name);
endtask

task automatic end_test(string name);
  if (errors == 0) begin
    passed++;
    $display("[%s] %0d: test %s passed", NAME, cyc, name);
  end else begin
    failed++;
    $display("[%s] %0d: test %s FAILED with %0d errors", NAME, cyc, name, errors);
  end
endtask

// Change the tables behind an address and queue a fence that covers the change
function automatic void remap_and_fence(bit [63:0] va, bit virt, ctx_t c, longint at);
  bit [`DZ_VPN_W-1:0] vpn = va[58:12];
  bit [3:0] region = vpn[21:18];
  bit global_region = vpn[46:22] == 0 && region == 4'hF && !first_stage_bare(virt, c);
  bit [63:0] space = space_key(virt, c, global_region);
  leaf_t leaf = leaf_of(vpn, virt, c);
  bit wide = 1;
  int level = urange(0, 9);
  bit [63:0] fence_va = va;
  if (vpn[46:36] != 0) begin
    bump(huge_key(space, vpn[46:36]));
    wide = !leaf.mapped;
  end else if (vpn[46:22] != 0) begin
    bump(window_key(space));
    wide = !leaf.mapped;
  end else if (level < 7 && leaf.mapped) begin
    bump(leaf_key(space, leaf.base, leaf.size));
    wide = 0;
  end else if (level < 9) begin
    bump(sub_key(space, region, vpn[17:9]));
  end else begin
    bump(region_key(space, region));
  end

  // Name any address inside the leaf, as software may
  if (leaf.mapped) fence_va[58:12] = leaf.base | (47'(rnd()) & offset_mask(leaf.size));
  fence_queue.push_back(fence_for(fence_va, virt, c, wide, at));
endfunction

// Random fence descriptor
function automatic fence_t random_fence(longint at);
  fence_t f = '{default: 0};
  f.kind = 2'(urange(0, 3));
  f.vpn = working[urange(0, working.size()-1)][58:12];
  f.addr_all = rnd() % 4 == 0;
  f.range = 5'(urange(0, 16));
  f.asid = 16'(urange(0, 4));
  f.asid_all = rnd() % 3 == 0;
  f.vmid = 14'(urange(0, 3));
  f.vmid_all = rnd() % 3 == 0;
  f.at = at;
  return f;
endfunction

// Working set and contexts for random traffic
function automatic void build_pool();
  bit [63:0] r;
  working.delete();
  pool.delete();
  pool_virt.delete();
  for (int i = 0; i < 40; i++) begin
    r = rnd();
    case (urange(
        0, 12
    ))
      0: working.push_back({14'h0, 11'h1, r[26:0], r[39:28]});
      10: working.push_back({5'h0, 11'h001, r[47:0]});
      11: working.push_back({16'hFFFF, r[47:0]});
      12: working.push_back({52'hF_FFFF_FFFF_FFFF, r[11:0]});
      1: working.push_back({14'h0, r[37:36] | 2'b01, 36'h0, r[11:0]});
      2: working.push_back({25'h1FF_FFFF, r[38:0]});
      3: working.push_back(r);
      default: working.push_back({30'h0, r[33:30], 7'h0, r[8:7], 6'h0, r[20:18], r[11:0]});
    endcase
  end
  pool.push_back(context_v0(`DZ_MODE_SV48, 16'h1));
  pool_virt.push_back(0);
  pool.push_back(context_v0(`DZ_MODE_SV39, 16'h2));
  pool_virt.push_back(0);
  pool.push_back(context_v0(`DZ_MODE_SV48, 16'h3));
  pool_virt.push_back(0);
  pool.push_back(context_v0(`DZ_MODE_SV48, 16'h1));
  pool_virt.push_back(0);
  pool.push_back(context_v1(`DZ_MODE_SV48, 16'h1, `DZ_MODE_SV48, 14'h1));
  pool_virt.push_back(1);
  pool.push_back(context_v1(`DZ_MODE_BARE, 16'h0, `DZ_MODE_SV48, 14'h1));
  pool_virt.push_back(1);
  pool.push_back(context_v1(`DZ_MODE_SV39, 16'h2, `DZ_MODE_BARE, 14'h0));
  pool_virt.push_back(1);
  pool.push_back(context_v1(`DZ_MODE_SV48, 16'h1, `DZ_MODE_SV39, 14'h2));
  pool_virt.push_back(1);
  pool.push_back(context_v1(`DZ_MODE_BARE, 16'h1, `DZ_MODE_SV39, 14'h2));
  pool_virt.push_back(1);
  pool.push_back(context_v1(`DZ_MODE_SV39, 16'h2, `DZ_MODE_SV48, 14'h1));
  pool_virt.push_back(1);
  pool.push_back(context_v0(`DZ_MODE_SV57, 16'h4));
  pool_virt.push_back(0);
  pool.push_back(context_v1(`DZ_MODE_SV57, 16'h3, `DZ_MODE_SV57, 14'h3));
  pool_virt.push_back(1);
  pool.push_back(context_v1(`DZ_MODE_BARE, 16'h0, `DZ_MODE_SV57, 14'h3));
  pool_virt.push_back(1);
  pool.push_back(context_v1(`DZ_MODE_SV48, 16'h1, `DZ_MODE_SV57, 14'h4));
  pool_virt.push_back(1);
  pool_index = 0;
endfunction

// Queue a slice of random traffic
function automatic void push_random(int count);
  int choice;
  bit [63:0] va;
  bit virt;
  bit [1:0] priv;
  bit [1:0] access;
  ctx_t c;
  for (int i = 0; i < count; i++) begin
    choice = urange(0, 999);
    c = pool[pool_index];
    if (choice < 12) begin
      va = working[urange(0, working.size()-1)];
      remap_and_fence(va, pool_virt[pool_index], c, cyc + 64'(drive_queue.size()) + 64'(urange(0, 8
                      )));
    end else if (choice < 20) begin
      fence_queue.push_back(random_fence(cyc + 64'(drive_queue.size()) + 64'(urange(0, 8))));
    end else if (choice < 50) begin
      pool_index = urange(0, pool.size() - 1);
      c = pool[pool_index];
      c[`DZ_CTX_SUM] = rnd() % 2 == 0;
      c[`DZ_CTX_MXR] = rnd() % 4 == 0;
      c[`DZ_CTX_VSUM] = rnd() % 2 == 0;
      c[`DZ_CTX_VMXR] = rnd() % 4 == 0;
      pool[pool_index] = c;
      if (rnd() % 2 == 0) push_context(c, 0);
    end else if (choice < 56) begin
      credit_block_until[urange(0, NUM_SLICES-1)] = cyc + 64'(drive_queue.size()) +
          64'(urange(5, 60));
    end else begin
      va = working[urange(0, working.size()-1)];
      if (rnd() % 2 == 0) va[15:12] = 4'(rnd());
      va[11:0] = 12'(rnd());
      virt = (rnd() % 10 == 0) ? !pool_virt[pool_index] : pool_virt[pool_index];
      case (urange(
          0, 9
      ))
        0: priv = `DZ_PRIV_M;
        1, 2, 3, 4: priv = `DZ_PRIV_S;
        default: priv = `DZ_PRIV_U;
      endcase
      access = 2'(rnd());

      // Prefer an access the tables allow, so that the arrays fill
      if (rnd() % 8 < 5) begin
        for (int tries = 0; tries < 8; tries++) begin
          if (translate(va[58:12], access, priv, virt, c).fault == `DZ_FAULT_NONE) break;
          access = 2'(rnd());
          priv   = (rnd() % 2 == 0) ? `DZ_PRIV_U : `DZ_PRIV_S;
        end
      end
      push_request(va, access, priv, virt, c, (rnd() % 3 == 0) ? urange(1, 3) : 0);
    end
  end
endfunction

task automatic wait_queue(int depth, int limit);
  int waited = 0;
  while (drive_queue.size() > depth && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (drive_queue.size() > depth) fail("request queue stalled");
endtask

task automatic run_random(int count);
  for (int done_count = 0; done_count < count; done_count += 100) begin
    push_random(100);
    wait_queue(30, 20000);
  end
endtask

// Every Bare and non-Bare combination at V=0 and V=1
task automatic test_bare_combinations();
  bit [3:0] modes[5] = '{`DZ_MODE_BARE, `DZ_MODE_SV39, `DZ_MODE_SV48, 4'd5, `DZ_MODE_SV57};
  bit [63:0] vas[12] = '{
      64'h0000_0000_4020_3456,
      64'h0000_0000_0000_0ABC,
      64'hFFFF_FFC0_1234_5678,
      64'h0000_0100_0000_0000,
      64'h0000_8000_0000_0000,
      64'h0003_0000_0000_0123,
      64'h0100_0000_0000_0000,
      64'h0800_0000_0000_3000,
      64'h0400_0000_0000_5000,
      64'hFF00_0000_0000_1000,
      64'hFE00_0000_0000_1000,
      64'h00FF_FFFF_FFFF_F000
  };
  ctx_t c;
  longint g_only = 0;
  longint sends_before;
  begin_test("bare_combinations");
  for (int sm = 0; sm < 5; sm++) begin
    c = context_v0(modes[sm], 16'h9);
    foreach (vas[i]) begin
      push_request(vas[i], 2'(i), `DZ_PRIV_S, 0, c, 0);
      push_request(vas[i], `DZ_ACC_LOAD, `DZ_PRIV_U, 0, c, 0);
      push_request(vas[i], `DZ_ACC_FETCH, `DZ_PRIV_M, 0, c, 0);
      push_request(vas[i], `DZ_ACC_STORE, `DZ_PRIV_M, 1, c, 0);
    end
  end
  wait_idle(20000);
  for (int vm = 0; vm < 5; vm++) begin
    for (int hm = 0; hm < 5; hm++) begin
      c = context_v1(modes[vm], 16'h9, modes[hm], 14'h9);
      foreach (vas[i]) begin
        push_request(vas[i], 2'(i), `DZ_PRIV_S, 1, c, 0);
        push_request(vas[i], `DZ_ACC_LOAD, `DZ_PRIV_U, 1, c, 0);
        if (modes[vm] == `DZ_MODE_BARE && modes[hm] != `DZ_MODE_BARE && modes[hm] != 4'd5 &&
              (vas[i] < 64'h200_0000_0000)) begin
          g_only += 2;
        end
      end
      sends_before = sends;
      wait_idle(20000);
      if (HYP_EN != 0 && modes[vm] == `DZ_MODE_BARE && modes[hm] != `DZ_MODE_BARE &&
            modes[hm] != 4'd5 && sends == sends_before) begin
        fail("V=1 with only vsatp Bare sent no miss to the slice");
      end
    end
  end
  end_test("bare_combinations");
endtask

// Back-to-back hits while four misses wait, then a fifth miss in the holding register
task automatic test_hit_under_miss();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h1);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] warm[8];
  bit [63:0] cold[5];
  bit [63:0] va;
  longint base_sends;
  int mark;
  int first;
  longint release_at;
  begin_test("hit_under_miss");
  c[`DZ_CTX_SUM] = 1;
  foreach (warm[i]) begin
    warm[i] = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(warm[i][58:12]);
    push_request(warm[i], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  end
  foreach (cold[i]) begin
    cold[i] = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(cold[i][58:12]);
  end
  wait_idle(5000);

  // Four misses held by the slices
  hold_all(1);
  base_sends = sends;
  for (int i = 0; i < 4; i++) push_request(cold[i], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  wait_sends(base_sends + 4, 200);

  // Stream hits back to back
  mark = response_log.size();
  for (int i = 0; i < 32; i++) begin
    va = warm[i%8];
    va[11:0] = 12'(rnd());
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  end
  wait_cycles(45);
  if (response_log.size() - mark != 32) begin
    fail($sformatf("%0d of 32 hits answered under four misses", response_log.size() - mark));
  end else begin
    first = mark;
    hit_latency_min = 1000;
    hit_latency_max = 0;
    for (int i = mark; i < mark + 32; i++) begin
      if (!response_log[i].hit) fail("request to a warm page missed");
      if (int'(response_log[i].answered - response_log[i].accepted) > hit_latency_max)
        hit_latency_max = int'(response_log[i].answered - response_log[i].accepted);
      if (int'(response_log[i].answered - response_log[i].accepted) < hit_latency_min)
        hit_latency_min = int'(response_log[i].answered - response_log[i].accepted);
    end
    back_to_back_rate = 32.0 / real'(response_log[mark+31].accepted -
                                       response_log[first].accepted + 1);
    if (back_to_back_rate < 1.0) fail($sformatf("hit rate %0.2f per cycle", back_to_back_rate));
    if (hit_latency_max != 1) fail($sformatf("hit latency %0d", hit_latency_max));
  end

  // A fifth miss fills the holding register and stops acceptance
  mark = response_log.size();
  push_request(cold[4], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  for (int i = 0; i < 4; i++) push_request(warm[i], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  wait_cycles(20);
  if (response_log.size() != mark) fail("requests accepted while the holding register was full");
  release_at = cyc;
  hold_all(0);
  wait_idle(2000);
  for (int i = mark; i < response_log.size(); i++) begin
    if (response_log[i].accepted < release_at && response_log[i].answered ==
          response_log[i].accepted + 1) begin
      fail("hit accepted while the holding register was full");
    end
  end
  end_test("hit_under_miss");
endtask

// Two granules of one fresh 2 MiB page returned in one cycle
task automatic test_superpage_double_fill();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h7);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va1;
  bit [63:0] va2;
  int slot1;
  int slot2;
  int mark;
  longint at;
  longint base_sends;
  begin_test("superpage_double_fill");
  c[`DZ_CTX_SUM] = 1;
  for (int round = 0; round < 4; round++) begin
    va1 = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, 32'(`DZ_SIZE_2M), avoid);
    avoid.push_back(va1[58:12]);
    va2 = va1;
    for (int j = 1; j < 512; j++) begin
      va2[20:12] = va1[20:12] ^ 9'(j);
      if (NUM_SLICES == 1 || slice_of(va2[58:12], NUM_SLICES) != slice_of(va1[58:12], NUM_SLICES))
        break;
    end
    hold_all(1);
    base_sends = sends;
    push_request(va1, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(va2, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_sends(base_sends + 2, 200);
    slot1 = slot_of_vpn(va1[58:12]);
    slot2 = slot_of_vpn(va2[58:12]);
    at = cyc + 3;
    set_due(slot1, at);
    set_due(slot2, at);
    hold_all(0);
    wait_idle(500);

    // Both granules and a third must now hit
    mark = response_log.size();
    push_request(va1, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(va2, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    va2[20:12] = va1[20:12] ^ 9'h155;
    push_request(va2, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_idle(500);
    for (int i = mark; i < response_log.size(); i++) begin
      if (!response_log[i].hit) fail("granule of a filled superpage missed");
    end
  end
  end_test("superpage_double_fill");
endtask

// Fence by the base of a VS-stage superpage held as 4 KiB combined entries
task automatic test_splinter();
  ctx_t c = context_v1(`DZ_MODE_SV48, 16'h3, `DZ_MODE_SV48, 14'h3);
  bit [`DZ_VPN_W-1:0] vpn;
  bit [63:0] r;
  ret_t ret;
  leaf_t leaf;
  fence_t f;
  int mark;
  int found;
  begin_test("splinter");
  c[`DZ_CTX_VSUM] = 1;
  for (int round = 0; round < 4; round++) begin
    found = 0;
    for (int tries = 0; tries < 50000 && found == 0; tries++) begin
      r   = rnd();
      vpn = {25'h0, r[21:0]};
      ret = translate(vpn, `DZ_ACC_LOAD, `DZ_PRIV_S, 1, c);
      if (ret.fault == `DZ_FAULT_NONE && ret.size == `DZ_SIZE_4K && ret.s1_size != `DZ_SIZE_4K &&
          vpn[8:0] != 0) begin
        found = 1;
      end
    end
    if (found == 0) begin
      fail("no splintered page found");
      break;
    end
    leaf = leaf_of(vpn, 1, c);

    // Fill, hit, then fence by the VS-stage leaf base
    mark = response_log.size();
    push_request({5'h0, vpn, r[43:32]}, `DZ_ACC_LOAD, `DZ_PRIV_S, 1, c, 0);
    wait_idle(500);
    push_request({5'h0, vpn, r[43:32]}, `DZ_ACC_LOAD, `DZ_PRIV_S, 1, c, 0);
    wait_idle(500);
    bump(leaf_key(space_key(1, c, vpn[21:18] == 4'hF), leaf.base, leaf.size));
    f = '{default: 0};
    f.kind = `DZ_FENCE_HVVMA;
    f.vpn = leaf.base;
    f.range = 1;
    f.asid = 16'h3;
    f.asid_all = ret.global_page;
    f.vmid = 14'h3;
    fence_queue.push_back(f);
    wait_idle(100);
    push_request({5'h0, vpn, r[43:32]}, `DZ_ACC_LOAD, `DZ_PRIV_S, 1, c, 0);
    wait_idle(500);
    if (response_log.size() != mark + 3) fail("responses missing");
    else if (!response_log[mark+1].hit) fail("splintered entry not filled");
    else if (response_log[mark+2].hit) fail("splintered entry survived a fence by its leaf base");
  end
  end_test("splinter");
endtask

// Range fence whose last page lies in the next 16-page block
task automatic test_fence_range();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h8);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [`DZ_VPN_W-1:0] page;
  bit [`DZ_VPN_W-1:0] first;
  bit [63:0] va;
  fence_t f;
  int mark;
  int found;
  begin_test("fence_range");
  c[`DZ_CTX_SUM] = 1;
  for (int round = 0; round < 6; round++) begin
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, 32'(`DZ_SIZE_4K), avoid);
    avoid.push_back(va[58:12]);

    // Find a valid page in the low half of a block that has a block before it
    found = 0;
    for (int index = 16; index < 512 && found == 0; index++) begin
      page = (va[58:12] & ~47'h1FF) | 47'(index);
      if (page[3] == 0 && !translate(
              page, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c
          ).global_page && translate(
              page, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c
          ).fault == `DZ_FAULT_NONE) begin
        found = 1;
      end
    end
    if (found == 0) continue;
    first = page - 47'(urange(int'(page[3:0]) + 1, int'(page[3:0]) + 8));

    // Fill, hit, fence a range that ends in the page's block, then miss
    mark  = response_log.size();
    push_request({5'h0, page, 12'h123}, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_idle(500);
    push_request({5'h0, page, 12'h456}, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_idle(500);
    f = '{default: 0};
    f.kind = `DZ_FENCE_SFENCE;
    f.vpn = first;
    f.range = 5'(int'(page - first) + 1 + urange(0, 15 - int'(page - first)));
    f.asid = 16'h8;
    fence_queue.push_back(f);
    wait_idle(100);
    push_request({5'h0, page, 12'h789}, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_idle(500);
    if (response_log.size() != mark + 3) fail("responses missing");
    else if (!response_log[mark+1].hit) fail("page not filled");
    else if (response_log[mark+2].hit) begin
      fail($sformatf("page %h survived a fence from %h over %0d pages", page, first, f.range));
    end
  end
  end_test("fence_range");
endtask

// Fence marking: discard and resend, in each timing
task automatic test_fence_marking();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h4);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  int slot;
  int s;
  longint at;
  longint base_sends;
  longint base_resends;
  begin_test("fence_marking");
  c[`DZ_CTX_SUM] = 1;
  for (int variant = 0; variant < 4; variant++) begin
    for (int round = 0; round < 3; round++) begin
      va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
      avoid.push_back(va[58:12]);
      base_sends   = sends;
      base_resends = resends;
      if (variant == 3) begin
        s = slice_of(va[58:12], NUM_SLICES);
        credit_block[s] = 1;
        push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
        wait_cycles(6);
        remap_and_fence(va, 0, c, 0);
        wait_cycles(4);
        credit_block[s] = 0;
        wait_idle(500);
        if (sends != base_sends + 1 || resends != base_resends) begin
          fail("unsent miss was resent after a fence");
        end
      end else begin
        hold_all(1);
        push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
        wait_sends(base_sends + 1, 200);
        slot = slot_of_vpn(va[58:12]);
        at   = cyc + 3;
        case (variant)
          0: begin
            remap_and_fence(va, 0, c, at);
            set_due(slot, at + 4);
          end
          1: begin
            remap_and_fence(va, 0, c, at);
            set_due(slot, at);
          end
          default: begin
            remap_and_fence(va, 0, c, at + 1);
            set_due(slot, at);
          end
        endcase
        hold_all(0);
        wait_idle(500);
        if (resends != base_resends + 1) begin
          fail($sformatf("variant %0d: %0d resends, want 1", variant, resends - base_resends));
        end
      end
    end
  end
  end_test("fence_marking");
endtask

// Restart one sent miss with a covering fence whose index is after its answer's epoch
task automatic restart_once(bit [63:0] va, ctx_t c, bit wide, longint base_sends);
  int slot = slot_of_vpn(va[58:12]);
  longint at = cyc + 3;
  fence_queue.push_back(fence_for(va, 0, c, wide, at));
  set_due(slot, at + 1);
  hold_all(0);
  wait_sends(base_sends + 1, 200);
  hold_all(1);
endtask

// Starvation guard: the flag rises after the restart that reaches the limit
task automatic test_starvation();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h4);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_sends;
  longint base_resends;
  longint first_fence;
  longint last_restart;
  longint answered;
  int index;
  begin_test("starvation");
  c[`DZ_CTX_SUM] = 1;
  latency_min = 6;
  va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
  hold_all(1);
  base_sends   = sends;
  base_resends = resends;
  push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  wait_sends(base_sends + 1, 200);
  first_fence = cyc;
  for (int i = 0; i < STARVE_LIMIT; i++) begin
    restart_once(va, c, i[0], sends);
  end
  last_restart = last_return_at;
  if (resends != base_resends + STARVE_LIMIT) begin
    fail($sformatf("%0d restarts, want %0d", resends - base_resends, STARVE_LIMIT));
  end
  for (longint t = first_fence; t <= last_restart; t++) begin
    if (starve_at.exists(t) && starve_at[t]) fail($sformatf("fence_starve early at %0d", t));
  end
  if (!starve_at.exists(last_restart + 1) || !starve_at[last_restart+1]) begin
    fail("fence_starve not raised after the last restart");
  end
  hold_all(0);
  wait_idle(500);
  index = response_log.size() - 1;
  answered = response_log[index].answered;
  for (longint t = last_restart + 1; t < answered; t++) begin
    if (!starve_at[t]) fail($sformatf("fence_starve low at %0d before the answer", t));
  end
  if (starve_at[answered] || starve_at[answered+1]) fail("fence_starve high after the answer");
  end_test("starvation");
endtask

// Answer epochs: an answer taken after a covering fence is kept, one taken before it is discarded
// and sent again, whether it arrives before, with or after the fence
task automatic test_answer_epoch();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h9);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  int slot;
  longint at;
  longint due;
  longint last;
  longint base_sends;
  longint base_resends;
  longint base_retakes;
  longint kept = 0;
  longint resent = 0;
  bit taken_after;
  bit want_resend;
  begin_test("answer_epoch");
  c[`DZ_CTX_SUM] = 1;
  for (int variant = 0; variant < 6; variant++) begin
    for (int round = 0; round < 3; round++) begin
      taken_after = variant >= 3;
      retake_percent = taken_after ? 100 : 0;
      va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
      avoid.push_back(va[58:12]);
      base_sends   = sends;
      base_resends = resends;
      base_retakes = retakes;
      hold_all(1);
      push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
      wait_sends(base_sends + 1, 200);
      slot = slot_of_vpn(va[58:12]);

      // Land the answer after, with or before the fence at the L1
      at   = cyc + 64'(fence_lead) + 3;
      case (variant % 3)
        0: due = at + 2;
        1: due = at;
        default: due = at - 1;
      endcase
      remap_and_fence(va, 0, c, at);
      set_due(slot, due);
      hold_all(0);

      // Ask the model whether the answer predates the fence, before any resend replaces it
      last = (due > at) ? due : at;
      while (cyc <= last + 1) @(negedge clk);
      want_resend = outdated(slots[slot], last);
      if (taken_after && (retakes != base_retakes + 1)) fail("answer not taken again");
      if (want_resend == taken_after) begin
        fail($sformatf("variant %0d: model says resend %0d", variant, want_resend));
      end
      wait_idle(500);
      if (resends != base_resends + 64'(want_resend)) begin
        fail($sformatf(
             "variant %0d: %0d resends, want %0d", variant, resends - base_resends, want_resend));
      end
      if (sends != base_sends + 1 + 64'(want_resend)) begin
        fail($sformatf(
             "variant %0d: %0d sends, want %0d", variant, sends - base_sends, 1 + want_resend));
      end
      if (want_resend) resent++;
      else kept++;
    end
  end
  $display("[%s] %0d: answer_epoch: %0d answers kept, %0d discarded and resent", NAME, cyc, kept,
           resent);
  end_test("answer_epoch");
endtask

// Judge one answer against one address fence that lands after, with or before it
// The answer is taken before the fence, so the L1 must discard it exactly when the fence reaches
// its page. The model decides, and the caller states what the model must say.
task automatic judge_once(bit [63:0] va, bit virt, ctx_t c, fence_t f, int timing, bit want,
                          string what);
  int slot;
  longint at;
  longint due;
  longint last;
  longint base_sends = sends;
  longint base_resends = resends;
  bit model;
  hold_all(1);
  push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, virt, c, 0);
  wait_sends(base_sends + 1, 200);
  slot = slot_of_vpn(va[58:12]);
  at   = cyc + 64'(fence_lead) + 3;
  case (timing)
    0: due = at + 2;
    1: due = at;
    default: due = at - 1;
  endcase
  f.at = at;
  fence_queue.push_back(f);
  set_due(slot, due);
  hold_all(0);

  // Ask the model before any resend replaces the slot
  last = (due > at) ? due : at;
  while (cyc <= last + 1) @(negedge clk);
  model = outdated(slots[slot], last);
  if (model != want) fail($sformatf("%s timing %0d: model says restart %0d", what, timing, model));
  wait_idle(500);
  if (resends != base_resends + 64'(want)) begin
    fail($sformatf("%s timing %0d: %0d restarts", what, timing, resends - base_resends));
  end
  if (sends != base_sends + 1 + 64'(want)) begin
    fail($sformatf("%s timing %0d: %0d sends", what, timing, sends - base_sends));
  end
endtask

// Address fence of one ASID or VMID at a chosen page
function automatic fence_t fence_at_page(bit [1:0] kind, bit [`DZ_VPN_W-1:0] vpn, bit virt,
                                         ctx_t c);
  fence_t f = '{default: 0};
  f.kind  = kind;
  f.vpn   = vpn;
  f.range = 5'(urange(0, 1));
  f.asid  = virt ? asid_of(vsatp_of(c)) : asid_of(satp_of(c));
  f.vmid  = vmid_of(hgatp_of(c));
  return f;
endfunction

// Page of a VPN in another 16-page block of the same page of the given size
function automatic bit [`DZ_VPN_W-1:0] other_block(bit [`DZ_VPN_W-1:0] vpn, bit [2:0] size);
  bit [`DZ_VPN_W-1:0] offset = offset_mask(size);
  bit [`DZ_VPN_W-1:0] moved;
  do begin
    moved = (vpn & ~offset) | (47'(rnd()) & offset);
  end while (moved[46:4] == vpn[46:4]);
  return moved;
endfunction

// Page in the middle of the neighbouring page of the given size, or block for a 4 KiB page, so
// that no block of a short range reaches back
function automatic bit [`DZ_VPN_W-1:0] other_page(bit [`DZ_VPN_W-1:0] vpn, bit [2:0] size);
  bit [`DZ_VPN_W-1:0] offset = (size == `DZ_SIZE_4K) ? 47'hF : offset_mask(size);
  bit [`DZ_VPN_W-1:0] span = offset + 1;
  return ((vpn & ~offset) ^ span) | (span >> 1) | 47'h100;
endfunction

// V=0 page of a given size in a fresh address space, not global, so no earlier fill can hit it
int fresh_asid = 16'h40;

function automatic bit find_fresh(bit [2:0] size, output ctx_t c, output bit [63:0] va);
  bit [63:0] r;
  ret_t ret;
  for (int space = 0; space < 64; space++) begin
    c = context_v0(`DZ_MODE_SV48, 16'(fresh_asid));
    c[`DZ_CTX_SUM] = 1;
    fresh_asid++;
    for (int tries = 0; tries < 4000; tries++) begin
      r   = rnd();
      va  = {30'h0, r[21:0], r[43:32]};
      ret = translate(va[58:12], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c);
      if (ret.fault == `DZ_FAULT_NONE && ret.size == size && !ret.global_page) return 1;
    end
  end
  fail($sformatf("no page of size %0d found", size));
  return 0;
endfunction

// Address fences judged by the answer's page at V=0: a 4 KiB, 2 MiB and 1 GiB answer, each fenced
// inside its page away from the request's own block, and next to its page
task automatic test_page_judging();
  bit [2:0] sizes[3] = '{`DZ_SIZE_4K, `DZ_SIZE_2M, `DZ_SIZE_1G};
  ctx_t c;
  bit [63:0] va;
  bit [`DZ_VPN_W-1:0] vpn;
  fence_t f;
  begin_test("page_judging");
  foreach (sizes[z]) begin
    for (int timing = 0; timing < 3; timing++) begin
      if (!find_fresh(sizes[z], c, va)) break;
      vpn = va[58:12];
      if (sizes[z] == `DZ_SIZE_4K) begin
        // A 4 KiB answer is judged by its 16-page block
        f = fence_at_page(`DZ_FENCE_SFENCE, vpn ^ 47'(urange(1, 15)), 0, c);
        f.range = 1;
      end else begin
        f = fence_at_page(`DZ_FENCE_SFENCE, other_block(vpn, sizes[z]), 0, c);
      end
      judge_once(va, 0, c, f, timing, 1, $sformatf("size %0d inside", sizes[z]));
      if (!find_fresh(sizes[z], c, va)) break;
      vpn = va[58:12];
      f   = fence_at_page(`DZ_FENCE_SFENCE, other_page(vpn, sizes[z]), 0, c);
      judge_once(va, 0, c, f, timing, 0, $sformatf("size %0d outside", sizes[z]));
    end
  end
  end_test("page_judging");
endtask

// Ranges that start in the last block of the page below the answer's page: one that runs into
// the answer's page restarts the slot, one that stops short of it does not
task automatic test_range_crossing();
  bit [2:0] sizes[3] = '{`DZ_SIZE_4K, `DZ_SIZE_2M, `DZ_SIZE_1G};
  ctx_t c;
  bit [63:0] va;
  bit [`DZ_VPN_W-1:0] base;
  fence_t f;
  begin_test("range_crossing");
  foreach (sizes[z]) begin
    for (int runs_in = 0; runs_in < 2; runs_in++) begin
      if (!find_fresh(sizes[z], c, va)) break;
      base = va[58:12] & ~((sizes[z] == `DZ_SIZE_4K) ? 47'hF : offset_mask(sizes[z]));
      f = fence_at_page(`DZ_FENCE_SFENCE, base - 47'(urange(1, 3)), 0, c);
      f.range = runs_in ? 5'(urange(4, 16)) : 5'(base - f.vpn);
      if (runs_in == 0) f.vpn = f.vpn - 47'(urange(0, 8));
      judge_once(va, 0, c, f, urange(0, 2), runs_in == 1, $sformatf(
                 "size %0d range %0d from %h, page at %h", sizes[z], f.range, f.vpn, base));
    end
  end
  end_test("range_crossing");
endtask

// HFENCE.VVMA judged by the VS-stage leaf: a 4 KiB combined page in a 2 MiB VS-stage leaf is
// restarted by a fence elsewhere in that leaf and kept by one in the next 2 MiB
task automatic test_leaf_judging();
  ctx_t c = context_v1(`DZ_MODE_SV48, 16'h5, `DZ_MODE_SV48, 14'h5);
  bit [`DZ_VPN_W-1:0] vpn;
  bit [`DZ_VPN_W-1:0] used[$];
  bit [63:0] r;
  ret_t ret;
  fence_t f;
  int found;
  begin_test("leaf_judging");
  c[`DZ_CTX_VSUM] = 1;
  for (int round = 0; round < 6; round++) begin
    found = 0;
    for (int tries = 0; tries < 50000 && found == 0; tries++) begin
      r   = rnd();
      vpn = {25'h0, r[21:0]};
      ret = translate(vpn, `DZ_ACC_LOAD, `DZ_PRIV_S, 1, c);
      if (ret.fault == `DZ_FAULT_NONE && ret.size == `DZ_SIZE_4K && ret.s1_size == `DZ_SIZE_2M)
        found = 1;
      foreach (used[i]) if (page_holds(used[i], `DZ_SIZE_2M, vpn)) found = 0;
    end
    if (found == 0) begin
      fail("no 4 KiB combined page in a 2 MiB VS-stage leaf found");
      break;
    end
    used.push_back(vpn);
    if (round % 2 == 0) f = fence_at_page(`DZ_FENCE_HVVMA, other_block(vpn, `DZ_SIZE_2M), 1, c);
    else f = fence_at_page(`DZ_FENCE_HVVMA, other_page(vpn, `DZ_SIZE_2M), 1, c);
    f.asid_all = ret.global_page;
    judge_once({5'h0, vpn, r[43:32]}, 1, c, f, round / 2, round % 2 == 0,
               round % 2 == 0 ? "VS leaf inside" : "VS leaf outside");
  end
  end_test("leaf_judging");
endtask

// HFENCE.GVMA judged by VMID: any address of the slot's VMID restarts it, another VMID does not
task automatic test_gvma_judging();
  ctx_t c = context_v1(`DZ_MODE_SV48, 16'h6, `DZ_MODE_SV48, 14'h6);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  fence_t f;
  begin_test("gvma_judging");
  c[`DZ_CTX_VSUM] = 1;
  for (int timing = 0; timing < 3; timing++) begin
    for (int same = 0; same < 2; same++) begin
      va = find_page(1, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
      avoid.push_back(va[58:12]);
      f = fence_at_page(`DZ_FENCE_HGVMA, other_page(va[58:12], `DZ_SIZE_1G), 1, c);
      if (same == 0) f.vmid = f.vmid ^ 14'h1;
      judge_once(va, 1, c, f, timing, same == 1, same == 1 ? "GVMA same VMID" : "GVMA other VMID");
    end
  end
  end_test("gvma_judging");
endtask

// Starvation guard counts restarts only: each round a fence beside the page, which must neither
// restart nor count, then one inside it that restarts
task automatic test_guard_by_page();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'hB);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  bit [`DZ_VPN_W-1:0] vpn;
  int slot;
  longint at;
  longint base_sends;
  longint base_resends;
  longint first_fence;
  longint last_restart;
  longint answered;
  begin_test("guard_by_page");
  c[`DZ_CTX_SUM] = 1;
  latency_min = 6;
  va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, 32'(`DZ_SIZE_2M), avoid);
  vpn = va[58:12];
  hold_all(1);
  base_sends   = sends;
  base_resends = resends;
  push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  wait_sends(base_sends + 1, 200);
  first_fence = cyc;
  for (int i = 0; i < STARVE_LIMIT; i++) begin
    slot = slot_of_vpn(vpn);
    at   = cyc + 3;
    fence_queue.push_back(fence_at_page(`DZ_FENCE_SFENCE, other_page(vpn, `DZ_SIZE_2M), 0, c));
    fence_queue[fence_queue.size()-1].at = at;
    fence_queue.push_back(fence_at_page(`DZ_FENCE_SFENCE, other_block(vpn, `DZ_SIZE_2M), 0, c));
    fence_queue[fence_queue.size()-1].at = at + 2;
    set_due(slot, at + 3);
    hold_all(0);
    wait_sends(sends + 1, 200);
    hold_all(1);
  end
  last_restart = last_return_at;
  if (resends != base_resends + STARVE_LIMIT) begin
    fail($sformatf("%0d restarts, want %0d", resends - base_resends, STARVE_LIMIT));
  end
  for (longint t = first_fence; t <= last_restart; t++) begin
    if (starve_at.exists(t) && starve_at[t]) fail($sformatf("fence_starve early at %0d", t));
  end
  if (!starve_at.exists(last_restart + 1) || !starve_at[last_restart+1]) begin
    fail("fence_starve not raised after the last restart");
  end

  // Fences beside the page while the flag is high leave the answer in place
  slot = slot_of_vpn(vpn);
  at   = cyc + 3;
  for (int i = 0; i < 3; i++) begin
    fence_queue.push_back(fence_at_page(`DZ_FENCE_SFENCE, other_page(vpn, `DZ_SIZE_2M), 0, c));
    fence_queue[fence_queue.size()-1].at = at + 64'(2 * i);
  end
  set_due(slot, at + 2);
  hold_all(0);
  wait_idle(500);
  if (resends != base_resends + STARVE_LIMIT) fail("a fence beside the page restarted the miss");
  answered = response_log[response_log.size()-1].answered;
  for (longint t = last_restart + 1; t < answered; t++) begin
    if (!starve_at[t]) fail($sformatf("fence_starve low at %0d before the answer", t));
  end
  if (starve_at[answered] || starve_at[answered+1]) fail("fence_starve high after the answer");
  end_test("guard_by_page");
endtask

// Epoch: misses carry the count of applied fences, through its wrap and in the fence cycle
task automatic test_epoch();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h7);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_sends;
  longint base_same;
  int round;
  begin_test("epoch");
  c[`DZ_CTX_SUM] = 1;
  base_same = epoch_same_cycle;
  round = 0;
  while ((fences_seen < 2 * (1 << `DZ_EPOCH_W) + 3 || epoch_same_cycle < base_same + 4) &&
         round < 400) begin
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    base_sends = sends;
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);

    // Land fences around the send cycle, two of them back to back
    fence_queue.push_back(fence_for(va, 0, c, round[0], cyc + 64'(round % 6)));
    fence_queue.push_back(fence_for(va, 0, c, 0, cyc + 64'(round % 6) + 1));
    wait_sends(base_sends + 1, 200);
    wait_idle(500);
    round++;
  end
  if (fences_seen < 2 * (1 << `DZ_EPOCH_W) + 3) fail("epoch did not wrap twice");
  if (epoch_same_cycle < base_same + 4) fail("no miss sent in the cycle of a fence");
  $display("[%s] %0d: epoch: %0d fences, %0d misses sent in a fence cycle", NAME, cyc, fences_seen,
           epoch_same_cycle - base_same);
  end_test("epoch");
endtask

// Fences alone do not raise the flag; restarts past the limit keep it high until the answer
task automatic test_restart_saturation();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h4);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_sends;
  longint first_fence;
  longint limit_restart;
  longint answered;
  int burst;
  int base_log;
  begin_test("restart_saturation");
  c[`DZ_CTX_SUM] = 1;
  latency_min = 6;
  burst = 2 * STARVE_LIMIT + 3;
  va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
  hold_all(1);
  base_sends = sends;
  base_log   = fence_log.size();
  push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  wait_sends(base_sends + 1, 200);

  // Cover the unanswered miss with a burst of fences
  first_fence = cyc + 2;
  for (int i = 0; i < burst; i++) begin
    fence_queue.push_back(fence_for(va, 0, c, i[0], first_fence + 64'(2 * i)));
  end
  wait_cycles(2 * burst + 6);
  if (fence_log.size() != base_log + burst) fail("fences missing");
  foreach (starve_at[t]) begin
    if (t >= first_fence && starve_at[t]) fail($sformatf("fence_starve raised at %0d", t));
  end

  // Restart it past the limit
  for (int i = 0; i < STARVE_LIMIT + 3; i++) begin
    restart_once(va, c, i[0], sends);
    if (i == STARVE_LIMIT - 1) limit_restart = last_return_at;
  end
  hold_all(0);
  wait_idle(500);
  answered = response_log[response_log.size()-1].answered;
  for (longint t = first_fence; t <= limit_restart; t++) begin
    if (starve_at[t]) fail($sformatf("fence_starve early at %0d", t));
  end
  for (longint t = limit_restart + 1; t < answered; t++) begin
    if (!starve_at[t]) fail($sformatf("fence_starve low at %0d before the answer", t));
  end
  if (starve_at[answered] || starve_at[answered+1]) fail("fence_starve high after the answer");
  end_test("restart_saturation");
endtask

// Stale context: sent with nofill, answered but not filled
task automatic test_stale_context();
  ctx_t c1 = context_v0(`DZ_MODE_SV48, 16'h5);
  ctx_t c2 = context_v0(`DZ_MODE_SV48, 16'h6);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  int s;
  int mark;
  longint base_nofill;
  begin_test("stale_context");
  c1[`DZ_CTX_SUM] = 1;
  for (int round = 0; round < 4; round++) begin
    va = find_page(0, c1, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    s = slice_of(va[58:12], NUM_SLICES);
    credit_block[s] = 1;
    force_fill_nofill = 1;
    base_nofill = nofill_sends;
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c1, 0);
    if (round % 2 == 0) push_context(c2, 0);
    else push_context(context_v1(`DZ_MODE_SV48, 16'h5, `DZ_MODE_SV48, 14'h5), 0);
    wait_cycles(8);
    credit_block[s] = 0;
    wait_idle(500);
    if (nofill_sends != base_nofill + 1) fail("stale miss not sent with nofill");

    // The same page again under the first context: miss, then hit
    mark = response_log.size();
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c1, 0);
    wait_idle(500);
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c1, 0);
    wait_idle(500);
    if (response_log.size() != mark + 2) fail("responses missing");
    else if (response_log[mark].hit) fail("a nofill answer was filled");
    else if (!response_log[mark+1].hit) fail("a clean answer was not filled");
    if (nofill_sends != base_nofill + 1) fail("fresh miss sent with nofill");
  end
  end_test("stale_context");
endtask

// Reset in mid-traffic, with a request in the first cycle after reset
task automatic test_reset_mid_traffic();
  ctx_t c = context_v0(`DZ_MODE_SV48, 16'h1);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  int mark;
  begin_test("reset_mid_traffic");
  build_pool();
  for (int round = 0; round < 6; round++) begin
    drop_fills = 1;
    push_random(150);
    wait_cycles(urange(20, 120));
    drive_queue.delete();
    fence_queue.delete();
    if (round % 2 == 0) begin
      va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_U, -1, avoid);
      push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_U, 0, c, 0);
    end else begin
      push_request(64'h0000_0000_8000_1000, `DZ_ACC_FETCH, `DZ_PRIV_M, 0, c, 0);
    end
    reset_dut(urange(1, 3));
    wait_idle(1000);
    mark = 0;
    foreach (response_log[i]) if (response_log[i].accepted == reset_end) mark = 1;
    if (mark == 0) fail("request not accepted in the first cycle after reset");
  end
  end_test("reset_mid_traffic");
endtask

// Random traffic with remaps, fences, context switches and throttled credits
task automatic test_random(int count);
  begin_test("random");
  build_pool();
  drop_fills = 1;
  latency_min = 1;
  latency_max = 40;
  retake_percent = 50;
  run_random(count);
  wait_idle(50000);
  $display(
      "[%s] %0d: random: %0d hits, %0d misses, %0d local, %0d sends, %0d resends, %0d nofill, %0d fences, %0d retakes, %0d fills",
      NAME, cyc, hits, misses, local_answers, sends, resends, nofill_sends, fences_seen, retakes,
      fills_expected);
  end_test("random");
endtask

// Held translation of a request, as the L1 may hold it
function automatic entry_t held_entry(bit [63:0] va, bit virt, ctx_t c);
  ret_t   ret = translate(va[58:12], `DZ_ACC_LOAD, `DZ_PRIV_S, virt, c);
  entry_t e = '{default: 0};
  e.virt = virt;
  e.asid = virt ? asid_of(vsatp_of(c)) : asid_of(satp_of(c));
  e.vmid = vmid_of(hgatp_of(c));
  e.s1bare = first_stage_bare(virt, c);
  e.global_page = ret.global_page;
  e.size = ret.size;
  e.s1_size = ret.s1_size;
  e.vpn = va[58:12] & ~offset_mask(ret.size);
  return e;
endfunction

// Entry the L1 invalidate rule clears, computed on page numbers
// A single-page SFENCE.VMA or HFENCE.VVMA clears an entry whose page, at its size (the VS-stage
// leaf size for HFENCE.VVMA), holds the fenced page. A range of 2 to 16 pages clears an entry that
// overlaps the aligned 16-page blocks from the one holding its first page to the one holding its
// last, the block after the top page being block 0. HFENCE.GVMA, a fence of all addresses and a
// longer range clear the whole address space.
function automatic bit rule_clears(fence_t f, entry_t e);
  longint unsigned span = pages_in((f.kind == `DZ_FENCE_HVVMA) ? e.s1_size : e.size);
  longint unsigned base = (64'(e.vpn) / span) * span;
  longint unsigned first = 64'(f.vpn);
  longint unsigned low = (first / 16) * 16;
  longint unsigned high = (((first + 64'(f.range) - 1) % PAGE_SPACE) / 16) * 16;
  bit asid_hit = f.asid_all || (!e.global_page && e.asid == f.asid);
  case (f.kind)
    `DZ_FENCE_SFENCE: if (e.virt || !asid_hit) return 0;
    `DZ_FENCE_HVVMA: if (!e.virt || e.vmid != f.vmid || !asid_hit) return 0;
    `DZ_FENCE_HGVMA: return e.virt && (f.vmid_all || e.vmid == f.vmid);
    default: return 0;
  endcase
  if (f.addr_all || f.range > `DZ_FENCE_RANGE_MAX) return 1;
  if (f.range <= 1) return first >= base && first < base + span;
  return (base <= low + 15 && base + span - 1 >= low) || (base <= high + 15 && base + span - 1 >= high);
endfunction

// Send one load and report whether the L1 answered it from its array
task automatic probe(bit [63:0] va, bit virt, ctx_t c, output bit hit);
  int mark = response_log.size();
  push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, virt, c, 0);
  wait_idle(500);
  hit = 0;
  if (response_log.size() != mark + 1) fail($sformatf("no single response for va %h", va));
  else hit = response_log[mark].hit;
endtask

// Fill pages, apply one fence, and check every page against the rule
// Each page must hit before the fence. After it, a page hits exactly when the rule keeps its
// entry, and the caller's count of cleared pages checks that the case is the one it meant.
task automatic fence_pages(bit [63:0] vas[$], bit virts[$], ctx_t ctxs[$], fence_t f,
                           int want_cleared, string what);
  bit hit;
  bit clears;
  int cleared = 0;
  foreach (vas[i]) probe(vas[i], virts[i], ctxs[i], hit);
  foreach (vas[i]) begin
    probe(vas[i], virts[i], ctxs[i], hit);
    if (!hit) fail($sformatf("%s: va %h not filled", what, vas[i]));
  end
  f.at = cyc;
  fence_queue.push_back(f);
  wait_idle(100);
  foreach (vas[i]) begin
    clears = rule_clears(f, held_entry(vas[i], virts[i], ctxs[i]));
    cleared += int'(clears);
    probe(vas[i], virts[i], ctxs[i], hit);
    if (hit == clears) begin
      fail($sformatf(
           "%s: va %h hit %0d after a fence of %h over %0d pages", what, vas[i], hit, f.vpn, f.range
           ));
    end
  end
  if (cleared != want_cleared) begin
    fail($sformatf("%s: the rule clears %0d pages, not %0d", what, cleared, want_cleared));
  end
endtask

// V=0 context with loads allowed on every valid leaf
function automatic ctx_t load_context(bit [15:0] asid);
  ctx_t c = context_v0(`DZ_MODE_SV48, asid);
  c[`DZ_CTX_SUM] = 1;
  c[`DZ_CTX_MXR] = 1;
  return c;
endfunction

// Page that a V=0 load translates as a 4 KiB page outside the global region
function automatic bit plain_page(bit [`DZ_VPN_W-1:0] vpn, ctx_t c);
  ret_t ret = translate(vpn, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c);
  return vpn[21:18] != 4'hF && ret.fault == `DZ_FAULT_NONE && ret.size == `DZ_SIZE_4K;
endfunction

// Single-page fence of a 4 KiB page: its own entry goes and the other 15 of its block stay
task automatic test_exact_page();
  ctx_t c = load_context(16'h21);
  bit [`DZ_VPN_W-1:0] block;
  bit [63:0] vas[$];
  bit virts[$];
  ctx_t ctxs[$];
  fence_t f;
  int found;
  bit [63:0] r;
  begin_test("exact_page");
  for (int round = 0; round < 3; round++) begin
    reset_dut(2);
    found = 0;
    for (int tries = 0; tries < 20000 && found == 0; tries++) begin
      r = rnd();
      block = {25'h0, r[21:4], 4'h0};
      found = 1;
      for (int p = 0; p < 16; p++) if (!plain_page(block | 47'(p), c)) found = 0;
    end
    if (found == 0) begin
      fail("no block of 16 valid 4 KiB pages found");
      break;
    end
    vas.delete();
    virts.delete();
    ctxs.delete();
    for (int p = 0; p < 16; p++) begin
      vas.push_back({5'h0, block | 47'(p), 12'(rnd())});
      virts.push_back(0);
      ctxs.push_back(c);
    end
    f = fence_at_page(`DZ_FENCE_SFENCE, block | 47'(urange(0, 15)), 0, c);
    fence_pages(vas, virts, ctxs, f, 1, $sformatf("exact page %h", f.vpn));
  end
  end_test("exact_page");
endtask

// Single-page fence inside a superpage entry, away from the request's own 16-page block
task automatic test_exact_superpage();
  bit [2:0] sizes[3] = '{`DZ_SIZE_64K, `DZ_SIZE_2M, `DZ_SIZE_1G};
  ctx_t c;
  bit [63:0] va;
  bit [`DZ_VPN_W-1:0] vpn;
  bit [63:0] vas[$];
  bit virts[$];
  ctx_t ctxs[$];
  fence_t f;
  begin_test("exact_superpage");
  foreach (sizes[z]) begin
    if (sizes[z] == `DZ_SIZE_64K && SVNAPOT_EN == 0) continue;
    for (int round = 0; round < 2; round++) begin
      if (!find_fresh(sizes[z], c, va)) break;
      vpn = va[58:12];
      if (sizes[z] == `DZ_SIZE_64K) vpn = vpn ^ 47'(urange(1, 15));
      else vpn = other_block(vpn, sizes[z]);
      f = fence_at_page(`DZ_FENCE_SFENCE, vpn, 0, c);
      vas = '{va};
      virts = '{0};
      ctxs = '{c};
      fence_pages(vas, virts, ctxs, f, 1, $sformatf("size %0d page %h", sizes[z], f.vpn));
    end
  end
  end_test("exact_superpage");
endtask

// 4 KiB combined page in a 2 MiB VS-stage leaf, V=1
function automatic bit find_splinter(ctx_t c, bit [`DZ_VPN_W-1:0] avoid[$], output bit [63:0] va);
  bit [`DZ_VPN_W-1:0] vpn;
  bit [63:0] r;
  ret_t ret;
  bit clash;
  for (int tries = 0; tries < 50000; tries++) begin
    r = rnd();
    vpn = {25'h0, r[21:0]};
    ret = translate(vpn, `DZ_ACC_LOAD, `DZ_PRIV_S, 1, c);
    clash = 0;
    foreach (avoid[i]) if (page_holds(avoid[i], `DZ_SIZE_2M, vpn)) clash = 1;
    if (!clash && ret.fault == `DZ_FAULT_NONE && ret.size == `DZ_SIZE_4K &&
        ret.s1_size == `DZ_SIZE_2M && !ret.global_page) begin
      va = {5'h0, vpn, r[43:32]};
      return 1;
    end
  end
  fail("no 4 KiB combined page in a 2 MiB VS-stage leaf found");
  return 0;
endfunction

// Single-page HFENCE.VVMA of another 4 KiB page of the VS-stage leaf clears the combined entry,
// and an entry in another leaf stays
task automatic test_exact_leaf();
  ctx_t c = context_v1(`DZ_MODE_SV48, 16'h22, `DZ_MODE_SV48, 14'h22);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] within_leaf;
  bit [63:0] other_leaf;
  bit [63:0] vas[$];
  bit virts[$];
  ctx_t ctxs[$];
  fence_t f;
  begin_test("exact_leaf");
  c[`DZ_CTX_VSUM] = 1;
  for (int round = 0; round < 4; round++) begin
    if (!find_splinter(c, avoid, within_leaf)) break;
    avoid.push_back(within_leaf[58:12]);
    if (!find_splinter(c, avoid, other_leaf)) break;
    avoid.push_back(other_leaf[58:12]);
    f = fence_at_page(`DZ_FENCE_HVVMA, other_block(within_leaf[58:12], `DZ_SIZE_2M), 1, c);
    vas = '{within_leaf, other_leaf};
    virts = '{1, 1};
    ctxs = '{c, c};
    fence_pages(vas, virts, ctxs, f, 1, $sformatf("VS leaf page %h", f.vpn));
  end
  end_test("exact_leaf");
endtask

// Single-page HFENCE.GVMA of a guest-physical page that no guest virtual page equals clears
// every V=1 entry of its VMID, and no entry of another VMID or of V=0
task automatic test_exact_gvma();
  ctx_t spaces[4];
  bit space_virt[4] = '{1, 1, 1, 0};
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] vas[$];
  bit virts[$];
  ctx_t ctxs[$];
  bit [63:0] va;
  leaf_t leaf;
  fence_t f;
  int want = 0;
  begin_test("exact_gvma");
  spaces[0] = context_v1(`DZ_MODE_SV48, 16'h23, `DZ_MODE_SV48, 14'h23);
  spaces[1] = context_v1(`DZ_MODE_BARE, 16'h0, `DZ_MODE_SV48, 14'h23);
  spaces[2] = context_v1(`DZ_MODE_SV48, 16'h23, `DZ_MODE_SV48, 14'h24);
  spaces[3] = load_context(16'h23);
  for (int k = 0; k < 4; k++) spaces[k][`DZ_CTX_VSUM] = 1;
  for (int round = 0; round < 3; round++) begin
    reset_dut(2);
    vas.delete();
    virts.delete();
    ctxs.delete();
    want = 0;
    for (int k = 0; k < 4; k++) begin
      for (int n = 0; n < 2; n++) begin
        va = find_page(space_virt[k], spaces[k], `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
        avoid.push_back(va[58:12]);
        vas.push_back(va);
        virts.push_back(space_virt[k]);
        ctxs.push_back(spaces[k]);
        if (k < 2) want++;
      end
    end

    // Name the guest-physical page behind the first page, moved off every guest virtual page
    leaf = leaf_of(vas[0][58:12], 1, spaces[0]);
    f = '{default: 0};
    f.kind = `DZ_FENCE_HGVMA;
    f.vpn = leaf.gpa_base | (vas[0][58:12] & offset_mask(leaf.size));
    foreach (vas[i]) if (f.vpn == vas[i][58:12]) f.vpn = f.vpn ^ 47'h8_0000;
    f.range = 5'(urange(0, 1));
    f.vmid  = 14'h23;
    fence_pages(vas, virts, ctxs, f, want, $sformatf("guest-physical page %h", f.vpn));
  end
  end_test("exact_gvma");
endtask

// Three-page range across a block boundary clears every entry in both blocks and keeps the
// entries of the blocks on either side
task automatic test_range_blocks();
  ctx_t c = load_context(16'h25);
  bit [`DZ_VPN_W-1:0] region;
  bit [`DZ_VPN_W-1:0] block;
  bit [`DZ_VPN_W-1:0] page;
  bit [63:0] vas[$];
  bit virts[$];
  ctx_t ctxs[$];
  fence_t f;
  int found;
  int picked;
  bit [63:0] r;
  begin_test("range_blocks");
  for (int round = 0; round < 3; round++) begin
    reset_dut(2);
    found = 0;
    for (int tries = 0; tries < 20000 && found == 0; tries++) begin
      r = rnd();
      region = {25'h0, r[21:9], 9'h0};
      block = region | {38'h0, 5'(urange(1, 29)), 4'h0};
      vas.delete();
      virts.delete();
      ctxs.delete();
      found = 1;

      // Take two valid pages from each of the four blocks
      for (int b = -1; b <= 2 && found == 1; b++) begin
        picked = 0;
        for (int p = 0; p < 16 && picked < 2; p++) begin
          page = block + 47'(16 * b) + 47'((p * 7 + int'(r[35:32])) % 16);
          if (plain_page(page, c)) begin
            vas.push_back({5'h0, page, 12'(rnd())});
            virts.push_back(0);
            ctxs.push_back(c);
            picked++;
          end
        end
        if (picked < 2) found = 0;
      end
    end
    if (found == 0) begin
      fail("no four blocks of valid 4 KiB pages found");
      break;
    end
    f = fence_at_page(`DZ_FENCE_SFENCE, block | 47'(urange(14, 15)), 0, c);
    f.range = 3;
    fence_pages(vas, virts, ctxs, f, 4, $sformatf("range from %h", f.vpn));
  end
  end_test("range_blocks");
endtask

// Sv57 page in a 256 TiB leaf, for a V=0 load in a fresh address space, not global
// Window 0 is the second 256 TiB page and window 1 the top one of the 57-bit space.
function automatic bit find_fresh_huge(int window, output ctx_t c, output bit [63:0] va);
  bit [63:0] r;
  bit [10:0] top = (window == 0) ? 11'h001 : 11'h7FF;
  ret_t ret;
  for (int space = 0; space < 64; space++) begin
    c = context_v0(`DZ_MODE_SV57, 16'(fresh_asid));
    c[`DZ_CTX_SUM] = 1;
    c[`DZ_CTX_MXR] = 1;
    fresh_asid++;
    r   = rnd();
    va  = {{5{top[10]}}, top, r[47:0]};
    ret = translate(va[58:12], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c);
    if (ret.fault == `DZ_FAULT_NONE && ret.size == `DZ_SIZE_256T && !ret.global_page) return 1;
  end
  fail($sformatf("no 256 TiB page found in window %0d", window));
  return 0;
endfunction

// V=1 page in a 256 TiB VS-stage and G-stage leaf, not global
function automatic bit find_guest_huge(bit [13:0] vmid, output ctx_t c, output bit [63:0] va);
  bit [63:0] r;
  ret_t ret;
  for (int space = 0; space < 64; space++) begin
    c = context_v1(`DZ_MODE_SV57, 16'(fresh_asid), `DZ_MODE_SV57, vmid);
    c[`DZ_CTX_VSUM] = 1;
    c[`DZ_CTX_VMXR] = 1;
    c[`DZ_CTX_MXR] = 1;
    fresh_asid++;
    r   = rnd();
    va  = {5'h0, 11'h001, r[47:0]};
    ret = translate(va[58:12], `DZ_ACC_LOAD, `DZ_PRIV_S, 1, c);
    if (ret.fault == `DZ_FAULT_NONE && ret.size == `DZ_SIZE_256T &&
        ret.s1_size == `DZ_SIZE_256T && !ret.global_page) begin
      return 1;
    end
  end
  fail("no 256 TiB guest page found");
  return 0;
endfunction

// Valid L1 entries of one page size
function automatic int entries_of_size(bit [2:0] size);
  int count = 0;
  for (int i = 0; i < ENTRIES; i++) begin
    if (dut.array.valid_reg[i] && dut.array.size_reg[i] == size) count++;
  end
  return count;
endfunction

// Two granules of one fresh 256 TiB page returned in one cycle fill one entry, and every page of
// it then hits, the top page of the 57-bit space included
task automatic test_huge_fill();
  ctx_t c;
  bit [63:0] va1;
  bit [63:0] va2;
  bit [63:0] more[2];
  int slot1;
  int slot2;
  int mark;
  longint at;
  longint base_sends;
  begin_test("huge_fill");
  for (int round = 0; round < 4; round++) begin
    reset_dut(2);
    if (!find_fresh_huge(round % 2, c, va1)) break;
    va2 = va1;
    for (int j = 0; j < 64; j++) begin
      va2[47:12] = 36'(rnd());
      if (NUM_SLICES == 1 || slice_of(va2[58:12], NUM_SLICES) != slice_of(va1[58:12], NUM_SLICES))
        break;
    end
    hold_all(1);
    base_sends = sends;
    push_request(va1, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(va2, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_sends(base_sends + 2, 200);
    slot1 = slot_of_vpn(va1[58:12]);
    slot2 = slot_of_vpn(va2[58:12]);
    at = cyc + 3;
    set_due(slot1, at);
    set_due(slot2, at);
    hold_all(0);
    wait_idle(500);
    if (entries_of_size(`DZ_SIZE_256T) != 1) begin
      fail($sformatf(
           "%0d entries of 256 TiB after two fills of one page", entries_of_size(`DZ_SIZE_256T)));
    end

    // Both granules, the lowest and the highest page of the 256 TiB page must now hit
    more[0] = va1;
    more[0][47:0] = 48'h0000_0000_0ABC;
    more[1] = va1;
    more[1][47:0] = 48'hFFFF_FFFF_FDEF;
    mark = response_log.size();
    push_request(va1, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(va2, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(more[0], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(more[1], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_idle(500);
    if (response_log.size() != mark + 4) fail("responses missing");
    for (int i = mark; i < response_log.size(); i++) begin
      if (!response_log[i].hit) fail("page of a filled 256 TiB entry missed");
    end
  end
  end_test("huge_fill");
endtask

// Single-page and range fences at 256 TiB entries, and at the top of the 57-bit space
task automatic test_huge_fences();
  ctx_t c;
  ctx_t low_ctx;
  bit [63:0] va;
  bit [63:0] low_va;
  bit [`DZ_VPN_W-1:0] vpn;
  bit [`DZ_VPN_W-1:0] base;
  bit [63:0] vas[$];
  bit virts[$];
  ctx_t ctxs[$];
  fence_t f;
  ret_t ret;
  int want;
  begin_test("huge_fences");
  for (int round = 0; round < 2; round++) begin
    // One page inside the entry, away from the request's own block, clears it
    reset_dut(2);
    if (!find_fresh_huge(round, c, va)) break;
    f = fence_at_page(`DZ_FENCE_SFENCE, other_block(va[58:12], `DZ_SIZE_256T), 0, c);
    fence_pages('{va}, '{0}, '{c}, f, 1, $sformatf("256 TiB inside at %h", f.vpn));

    // One page of the neighbouring 256 TiB page keeps it
    reset_dut(2);
    if (!find_fresh_huge(round, c, va)) break;
    f = fence_at_page(`DZ_FENCE_SFENCE, other_page(va[58:12], `DZ_SIZE_256T), 0, c);
    fence_pages('{va}, '{0}, '{c}, f, 0, $sformatf("256 TiB outside at %h", f.vpn));

    // A range from the page below runs into the entry and clears it
    reset_dut(2);
    if (!find_fresh_huge(round, c, va)) break;
    base = va[58:12] & ~offset_mask(`DZ_SIZE_256T);
    f = fence_at_page(`DZ_FENCE_SFENCE, base - 47'(urange(1, 3)), 0, c);
    f.range = 5'(urange(4, 16));
    fence_pages('{va}, '{0}, '{c}, f, 1, $sformatf("range into 256 TiB from %h", f.vpn));

    // A range that stops in the blocks below it keeps it
    reset_dut(2);
    if (!find_fresh_huge(round, c, va)) break;
    base = va[58:12] & ~offset_mask(`DZ_SIZE_256T);
    f = fence_at_page(`DZ_FENCE_SFENCE, base - 47'(urange(20, 30)), 0, c);
    f.range = 5'(urange(2, 4));
    fence_pages('{va}, '{0}, '{c}, f, 0, $sformatf("range below 256 TiB from %h", f.vpn));
  end

  // The top page of the 57-bit space alone clears the top 256 TiB entry
  reset_dut(2);
  if (find_fresh_huge(1, c, va)) begin
    f = fence_at_page(`DZ_FENCE_SFENCE, {`DZ_VPN_W{1'b1}}, 0, c);
    f.range = 1;
    fence_pages('{va}, '{0}, '{c}, f, 1, "top page");
  end

  // A range from the top page wraps to page 0, clearing the top entry and an entry of block 0
  reset_dut(2);
  if (find_fresh_huge(1, c, va)) begin
    vas   = '{va};
    virts = '{0};
    ctxs  = '{c};
    want  = 1;
    for (int p = 0; p < 16; p++) begin
      ret = translate(47'(p), `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c);
      if (ret.fault == `DZ_FAULT_NONE && !ret.global_page) begin
        vas.push_back({5'h0, 47'(p), 12'h345});
        virts.push_back(0);
        ctxs.push_back(c);
        want++;
        break;
      end
    end
    f = fence_at_page(`DZ_FENCE_SFENCE, {`DZ_VPN_W{1'b1}} - 47'(urange(0, 2)), 0, c);
    f.range = 5'(urange(4, 16));
    fence_pages(vas, virts, ctxs, f, want, $sformatf("range over the top from %h", f.vpn));
  end

  // HFENCE.VVMA of one page inside a combined 256 TiB entry clears it, and not one of another VMID
  if (HYP_EN != 0) begin
    for (int round = 0; round < 2; round++) begin
      reset_dut(2);
      if (!find_guest_huge(14'h31, c, va)) break;
      if (!find_guest_huge(14'h32, low_ctx, low_va)) break;
      f = fence_at_page(`DZ_FENCE_HVVMA, other_block(va[58:12], `DZ_SIZE_256T), 1, c);
      fence_pages('{va, low_va}, '{1, 1}, '{c, low_ctx}, f, 1, $sformatf("VS 256 TiB page %h", f.vpn
                  ));
    end
  end
  end_test("huge_fences");
endtask

// Sv57 and Sv57x4 answers the L1 gives by itself, against values typed from the specification
task automatic local_case(bit [63:0] va, bit [1:0] priv, bit virt, ctx_t c, bit want_local,
                          bit [1:0] want_fault, bit [63:0] want_gpa, string what);
  rsp_t model;
  bit model_local;
  int mark = response_log.size();
  longint base_sends = sends;
  model_local = local_answer(va, priv, virt, c, HYP_EN != 0, model);
  if (model_local != want_local || (want_local && (model.fault != want_fault ||
                                                   model.gpa != want_gpa || model.ppn != 0))) begin
    fail($sformatf(
         "%s: model gives local %0d fault %0d gpa %h", what, model_local, model.fault, model.gpa));
  end
  push_request(va, `DZ_ACC_LOAD, priv, virt, c, 0);
  wait_idle(500);
  if (response_log.size() != mark + 1) begin
    fail($sformatf("%s: no single response", what));
  end else if (response_log[mark].local_answer != want_local) begin
    fail($sformatf("%s: answered locally %0d", what, response_log[mark].local_answer));
  end
  if (!want_local && sends == base_sends) fail($sformatf("%s: no miss sent", what));
endtask

task automatic test_sv57_local();
  ctx_t c;
  begin_test("sv57_local");

  // Sv57 canonical rule at V=0: bits 63:57 equal bit 56
  c = context_v0(`DZ_MODE_SV57, 16'h51);
  local_case(64'h0100_0000_0000_0000, `DZ_PRIV_S, 0, c, 1, `DZ_FAULT_PAGE, 0, "bit 56 alone");
  local_case(64'hFE00_0000_0000_1000, `DZ_PRIV_S, 0, c, 1, `DZ_FAULT_PAGE, 0, "bit 56 clear");
  local_case(64'h8000_0000_0000_0000, `DZ_PRIV_U, 0, c, 1, `DZ_FAULT_PAGE, 0, "bit 63 alone");
  local_case(64'h0200_0000_0000_0000, `DZ_PRIV_S, 0, c, 1, `DZ_FAULT_PAGE, 0, "bit 57 alone");
  local_case(64'hFF00_0000_0000_1000, `DZ_PRIV_S, 0, c, 0, 0, 0, "negative half");
  local_case(64'h00FF_FFFF_FFFF_F000, `DZ_PRIV_S, 0, c, 0, 0, 0, "top of positive half");
  local_case(64'hFFFF_FFFF_FFFF_FFF8, `DZ_PRIV_S, 0, c, 0, 0, 0, "top page");
  local_case(64'h0100_0000_0000_0000, `DZ_PRIV_M, 0, c, 1, `DZ_FAULT_ACCESS, 0, "M mode");

  // G-stage range with vsatp Bare: the whole VA is reported
  c = context_v1(`DZ_MODE_BARE, 16'h0, `DZ_MODE_SV57, 14'h51);
  if (HYP_EN != 0) begin
    local_case(64'h0800_0000_0000_3000, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_GUEST,
               64'h0800_0000_0000_3000, "Sv57x4 bit 59");
    local_case(64'hF000_0000_0000_0123, `DZ_PRIV_U, 1, c, 1, `DZ_FAULT_GUEST,
               64'hF000_0000_0000_0123, "Sv57x4 top bits");
    local_case(64'h07FF_FFFF_FFFF_F000, `DZ_PRIV_S, 1, c, 0, 0, 0, "Sv57x4 top guest page");
    c = context_v1(`DZ_MODE_BARE, 16'h0, `DZ_MODE_SV48, 14'h52);
    local_case(64'h0004_0000_0000_2000, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_GUEST,
               64'h0004_0000_0000_2000, "Sv48x4 bit 50");
    local_case(64'h8000_0000_0001_2345, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_GUEST,
               64'h8000_0000_0001_2345, "Sv48x4 bit 63");
    c = context_v1(`DZ_MODE_BARE, 16'h0, `DZ_MODE_SV39, 14'h53);
    local_case(64'h0000_0200_0000_0ABC, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_GUEST,
               64'h0000_0200_0000_0ABC, "Sv39x4 bit 41");
    local_case(64'hF000_0200_0000_0000, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_GUEST,
               64'hF000_0200_0000_0000, "Sv39x4 top bits");

    // MODE 10 in vsatp and hgatp is taken, and an unknown MODE is an access fault
    c = context_v1(`DZ_MODE_SV57, 16'h54, `DZ_MODE_SV57, 14'h54);
    local_case(64'h0100_0000_0000_0000, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_PAGE, 0,
               "vsatp Sv57 bit 56");
    local_case(64'hFF00_0000_0000_1000, `DZ_PRIV_S, 1, c, 0, 0, 0, "vsatp Sv57 with Sv57x4");
    c = context_v1(`DZ_MODE_SV57, 16'h55, 4'd11, 14'h55);
    local_case(64'h0000_0000_0000_1000, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_ACCESS, 0, "hgatp MODE 11");
    c = context_v1(4'd11, 16'h56, `DZ_MODE_SV57, 14'h56);
    local_case(64'h0000_0000_0000_1000, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_ACCESS, 0, "vsatp MODE 11");
  end else begin
    local_case(64'h0800_0000_0000_3000, `DZ_PRIV_S, 1, c, 1, `DZ_FAULT_ACCESS, 0,
               "V=1 without HYP_EN");
  end
  end_test("sv57_local");
endtask

// Four misses whose answers the slices park, so that a fifth waits in the holding register
task automatic park_four(ctx_t c, ref bit [`DZ_VPN_W-1:0] avoid[$]);
  bit [63:0] va;
  longint base_sends = sends;
  park_slots = 1;
  for (int i = 0; i < SLOTS; i++) begin
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  end
  wait_sends(base_sends + SLOTS, 200);
endtask

// Present the held miss and wait for its probe
task automatic send_held(bit [63:0] va, ctx_t c, longint base_probes);
  int waited = 0;
  push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  while (probes == base_probes && waited < 100) begin
    @(posedge clk);
    waited++;
  end
  if (probes != base_probes + 1) fail("held miss sent no probe");
endtask

// Probe hit while the four slots wait for walks: answered from the holding register and filled
task automatic test_probe_hit();
  ctx_t c = load_context(16'h31);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_probes;
  longint base_answers;
  int mark;
  int index;
  bit hit;
  begin_test("probe_hit");
  latency_min = 2;
  latency_max = 5;
  probe_hit_percent = 100;
  for (int round = 0; round < 4; round++) begin
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    base_probes = probes;
    base_answers = probe_answers;
    mark = response_log.size();
    send_held(va, c, base_probes);
    wait_cycles(latency_max + 6);
    if (probe_answers != base_answers + 1) fail("probe hit not answered from the holding register");
    if (response_log.size() != mark + 1) begin
      fail($sformatf("%0d responses while four slots wait, want 1", response_log.size() - mark));
    end else begin
      index = mark;
      if (response_log[index].answered - response_log[index].accepted > 64'(latency_max + 6)) begin
        fail($sformatf(
             "probe answered %0d cycles after acceptance",
             response_log[index].answered - response_log[index].accepted
             ));
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (slots[k].state != SLOT_OUT) fail($sformatf("slot %0d left before its walk ended", k));
    end
    park_slots = 0;
    wait_idle(500);

    // The answer filled the array
    probe(va, 0, c, hit);
    if (!hit) fail($sformatf("probe answer for va %h not filled", va));
  end
  end_test("probe_hit");
endtask

// Absent probe: the held miss takes the next free slot, is sent as a miss and never probes again
task automatic test_probe_absent();
  ctx_t c = load_context(16'h32);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_probes;
  longint base_absents;
  longint base_sends;
  int mark;
  bit hit;
  begin_test("probe_absent");
  probe_hit_percent = 0;
  for (int round = 0; round < 4; round++) begin
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    base_probes = probes;
    base_absents = probe_absents;
    base_sends = sends;
    mark = response_log.size();
    send_held(va, c, base_probes);
    wait_cycles(latency_max + 6);
    if (probe_absents != base_absents + 1) fail("no absent probe answer");
    if (response_log.size() != mark) fail("held miss answered from an absent probe");
    if (s_req_ready) fail("ready high while the held miss waits for a slot");

    // Let the slots answer, so the held miss takes the first slot that frees
    park_slots = 0;
    wait_idle(500);
    if (sends != base_sends + 2)
      fail($sformatf("%0d sends for the held miss, want 2", sends - base_sends));
    if (probes != base_probes + 1) fail("held miss probed again");
    if (response_log.size() != mark + SLOTS + 1) fail("responses missing");
    probe(va, 0, c, hit);
    if (!hit) fail($sformatf("ordinary miss for va %h not filled", va));
  end
  end_test("probe_absent");
endtask

// Probe answer taken before a covering phase-2 fence that lands after, with or before it: it is
// discarded and the held miss is sent as a miss. A fence of another address space keeps it.
task automatic test_probe_fence();
  ctx_t c = load_context(16'h33);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  fence_t f;
  longint base_probes;
  longint base_fallbacks;
  longint base_sends;
  longint base_resends;
  longint at;
  longint due;
  longint last;
  bit covering;
  bit want;
  begin_test("probe_fence");
  probe_hit_percent = 100;
  retake_percent = 0;
  for (int variant = 0; variant < 12; variant++) begin
    covering = variant % 6 < 3;
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    base_probes = probes;
    base_fallbacks = probe_fallbacks;
    base_sends = sends;
    base_resends = resends;
    send_held(va, c, base_probes);
    at = cyc + 64'(fence_lead) + 3;
    case (variant % 3)
      0: due = at + 2;
      1: due = at;
      default: due = at - 1;
    endcase
    if (covering) begin
      remap_and_fence(va, 0, c, at);
    end else begin
      f = fence_for(va, 0, c, 0, at);
      f.asid = f.asid ^ 16'h1;
      f.asid_all = 0;
      fence_queue.push_back(f);
    end
    set_due(HOLD, due);

    // Ask the model before the fallback clears the probe's record
    last = (due > at) ? due : at;
    while (cyc <= last + 1) @(negedge clk);
    want = outdated(slots[HOLD], last);
    if (want != covering) fail($sformatf("variant %0d: model says discard %0d", variant, want));
    park_slots = 0;
    wait_idle(500);
    if (probe_fallbacks != base_fallbacks + 64'(want)) begin
      fail($sformatf(
           "variant %0d: %0d fallbacks, want %0d", variant, probe_fallbacks - base_fallbacks, want
           ));
    end
    if (sends - (resends - base_resends) != base_sends + 1 + 64'(want)) begin
      fail($sformatf(
           "variant %0d: %0d sends and %0d resends, want %0d sends beside the resends",
           variant,
           sends - base_sends,
           resends - base_resends,
           1 + want
           ));
    end
    if (probes != base_probes + 1) fail($sformatf("variant %0d: held miss probed again", variant));
  end
  end_test("probe_fence");
endtask

// Context change while the probe is out: the answer is returned but fills nothing
task automatic test_probe_context();
  ctx_t c1 = load_context(16'h34);
  ctx_t c2 = load_context(16'h35);
  ctx_t now;
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_probes;
  longint base_answers;
  bit hit;
  bit want;
  begin_test("probe_context");
  probe_hit_percent = 100;
  for (int round = 0; round < 4; round++) begin
    park_four(c1, avoid);
    va = find_page(0, c1, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    base_probes  = probes;
    base_answers = probe_answers;
    send_held(va, c1, base_probes);
    set_due(HOLD, cyc + 5);
    now = c1;
    if (round % 2 == 0) begin
      now = c2;
      if (round == 2) begin
        now = c1;
        now[`DZ_CTX_VSATP_HI:`DZ_CTX_VSATP_LO] = make_atp(`DZ_MODE_SV48, 16'h5, 44'h222);
      end
      push_context(now, 0);
    end
    wait_cycles(12);
    if (probe_answers != base_answers + 1) fail("probe answer not returned to the core");
    want = probe_answer_fills(c1, now, 0);
    park_slots = 0;
    wait_idle(500);
    probe(va, 0, c1, hit);
    if (hit != want)
      fail($sformatf("round %0d: probe answer filled %0d, want %0d", round, hit, want));
  end
  end_test("probe_context");
endtask

// Reset with a probe out or its answer arriving: nothing of it survives, and the first request
// after reset is taken and answered through a slot
task automatic test_probe_reset();
  ctx_t c = load_context(16'h36);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_probes;
  longint due;
  int found;
  begin_test("probe_reset");
  probe_hit_percent = 100;
  for (int round = 0; round < 6; round++) begin
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    base_probes = probes;
    send_held(va, c, base_probes);
    due = cyc + 4;
    set_due(HOLD, due);
    while (cyc < due - 2 + round) @(negedge clk);
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    park_slots = 0;
    reset_dut(urange(1, 3));
    wait_idle(500);
    if (probes != base_probes + 1) fail($sformatf("round %0d: probe sent after reset", round));
    found = 0;
    foreach (response_log[i]) if (response_log[i].accepted == reset_end) found++;
    if (found != 1)
      fail($sformatf("round %0d: request in the first cycle after reset not answered", round));
  end
  end_test("probe_reset");
endtask

// Probe answer and a slot's answer landing in one cycle, with a fence cycle just before, with or
// after them: the freed slot must not take the held miss, which is answered once, from its probe
task automatic test_probe_meet();
  ctx_t c = load_context(16'h37);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  fence_t f;
  longint base_probes;
  longint base_answers;
  longint base_sends;
  longint base_resends;
  longint land;
  int k;
  begin_test("probe_meet");
  probe_hit_percent = 100;
  for (int round = 0; round < 6; round++) begin
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    base_probes  = probes;
    base_answers = probe_answers;
    base_sends   = sends;
    base_resends = resends;
    send_held(va, c, base_probes);

    // Pick a slot on another slice where there is one, so both answers land together
    k = urange(0, SLOTS - 1);
    for (int j = 0; j < SLOTS; j++) begin
      if (slice_of(slots[j].vpn, NUM_SLICES) != slice_of(va[58:12], NUM_SLICES)) k = j;
    end
    land = cyc + 4;
    set_due(HOLD, land);
    set_due(k, land);
    release_slot[k] = 1;
    f = fence_for(va, 0, c, 0, land + 64'(round % 3) - 1);
    f.asid = f.asid ^ 16'h1;
    f.asid_all = 0;
    fence_queue.push_back(f);
    wait_cycles(12);
    if (probe_answers != base_answers + 1) fail($sformatf("round %0d: probe not answered", round));
    park_slots = 0;
    release_slot[k] = 0;
    wait_idle(500);
    if (sends - (resends - base_resends) != base_sends + 1) begin
      fail($sformatf("round %0d: held miss sent %0d times", round, sends - base_sends));
    end
  end
  end_test("probe_meet");
endtask

// No credit for the probe's slice: the held miss sends no probe and moves into the first slot that
// frees, so ready rises again
task automatic test_probe_no_credit();
  ctx_t c = load_context(16'h38);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  longint base_probes;
  longint base_sends;
  int s;
  int k;
  begin_test("probe_no_credit");
  probe_hit_percent = 100;
  for (int round = 0; round < 4; round++) begin
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    s = slice_of(va[58:12], NUM_SLICES);
    credit_block[s] = 1;
    base_probes = probes;
    base_sends = sends;
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_cycles(8);
    if (probes != base_probes) fail($sformatf("round %0d: probe sent without a credit", round));
    if (s_req_ready) fail($sformatf("round %0d: ready high with the holding register full", round));

    // Free one slot
    k = urange(0, SLOTS - 1);
    release_slot[k] = 1;
    set_due(k, cyc);
    wait_cycles(8);
    if (!s_req_ready)
      fail($sformatf("round %0d: ready low after the held miss took a slot", round));
    credit_block[s] = 0;
    park_slots = 0;
    release_slot[k] = 0;
    wait_idle(500);
    if (probes != base_probes) fail($sformatf("round %0d: held miss probed late", round));
    if (sends != base_sends + 1) begin
      fail($sformatf("round %0d: %0d sends of the held miss, want 1", round, sends - base_sends));
    end
  end
  end_test("probe_no_credit");
endtask

// Slot freed while the probe is out: ready rises, a hit is answered the next cycle and a miss takes
// the free slot, while the held miss keeps its probe
task automatic test_probe_ready();
  ctx_t c = load_context(16'h39);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] warm;
  bit [63:0] va;
  bit [63:0] cold;
  longint base_probes;
  longint base_answers;
  longint base_sends;
  int mark;
  int k;
  bit hit;
  begin_test("probe_ready");
  probe_hit_percent = 100;
  for (int round = 0; round < 4; round++) begin
    warm = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(warm[58:12]);
    probe(warm, 0, c, hit);
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    cold = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(cold[58:12]);
    base_probes  = probes;
    base_answers = probe_answers;
    send_held(va, c, base_probes);
    set_due(HOLD, cyc + 40);

    // Free one slot while the probe is out
    k = urange(0, SLOTS - 1);
    release_slot[k] = 1;
    set_due(k, cyc);
    wait_cycles(6);
    if (!s_req_ready)
      fail($sformatf("round %0d: ready low with a free slot and the probe out", round));
    mark = response_log.size();
    base_sends = sends;
    warm[11:0] = 12'(rnd());
    push_request(warm, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(cold, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    wait_cycles(6);
    if (response_log.size() < mark + 1 || !response_log[mark].hit ||
        response_log[mark].answered != response_log[mark].accepted + 1) begin
      fail($sformatf("round %0d: hit not answered the cycle after it was presented", round));
    end
    if (sends != base_sends + 1)
      fail($sformatf("round %0d: miss not sent from the free slot", round));
    if (slots[HOLD].state != SLOT_OUT) fail($sformatf("round %0d: probe no longer out", round));
    if (probe_answers != base_answers) fail($sformatf("round %0d: probe answered early", round));
    set_due(HOLD, cyc);
    park_slots = 0;
    release_slot[k] = 0;
    wait_idle(500);
    if (probe_answers != base_answers + 1) fail($sformatf("round %0d: probe not answered", round));
    if (probes != base_probes + 1)
      fail($sformatf("round %0d: %0d probes", round, probes - base_probes));
  end
  end_test("probe_ready");
endtask

// Slot freed at every cycle of the probe's flight, the probe answered fresh or absent, with a miss
// waiting behind the held one: every request is answered once and probes at most once
task automatic test_probe_sweep();
  ctx_t c = load_context(16'h3A);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  bit [63:0] cold;
  longint base_probes;
  longint start;
  int mark;
  int k;
  begin_test("probe_sweep");
  latency_min = 6;
  latency_max = 6;
  for (int round = 0; round < 20; round++) begin
    probe_hit_percent = (round % 2 == 0) ? 100 : 0;
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    cold = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(cold[58:12]);
    base_probes = probes;
    mark = response_log.size();
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    push_request(cold, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
    start = cyc;
    while (probes == base_probes && cyc < start + 100) @(posedge clk);
    if (probes != base_probes + 1) fail($sformatf("round %0d: no probe", round));

    // Free a slot in one cycle from the send to two cycles after the answer, due six after the send
    k = urange(0, SLOTS - 1);
    release_slot[k] = 1;
    set_due(k, cyc + 64'(round / 2) - 1);
    wait_cycles(16);
    park_slots = 0;
    release_slot[k] = 0;
    wait_idle(500);
    if (response_log.size() != mark + SLOTS + 2) begin
      fail($sformatf(
           "round %0d: %0d responses, want %0d", round, response_log.size() - mark, SLOTS + 2));
    end
    // The miss behind probes too when it finds every slot taken, once
    if (probes > base_probes + 2) begin
      fail($sformatf("round %0d: %0d probes for two held misses", round, probes - base_probes));
    end
  end
  end_test("probe_sweep");
endtask

// Random traffic with slow slices, so that the holding register probes often
task automatic test_random_probe(int count);
  longint base_probes = probes;
  begin_test("random_probe");
  build_pool();
  drop_fills = 1;
  latency_min = 8;
  latency_max = 60;
  retake_percent = 50;
  probe_hit_percent = 60;
  run_random(count);
  wait_idle(50000);
  $display("[%s] %0d: random_probe: %0d probes, %0d answered, %0d absent, %0d discarded by fences",
           NAME, cyc, probes - base_probes, probe_answers, probe_absents, probe_fallbacks);
  if (probes == base_probes) fail("random traffic sent no probe");
  end_test("random_probe");
endtask

// Send one load with the slices held and return the slot it took
task automatic send_parked(bit [63:0] va, ctx_t c, output int slot);
  longint base_sends = sends;
  hold_all(1);
  push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  wait_sends(base_sends + 1, 200);
  slot = slot_of_vpn(va[58:12]);
endtask

// Cycle of the response to a load of a VA after a log mark, or -1
function automatic longint answered_at(bit [63:0] va, int mark);
  for (int i = mark; i < response_log.size(); i++) begin
    if (requests[response_log[i].tag].va == va) return response_log[i].answered;
  end
  return -1;
endfunction

// Single-page fence of another address space, or of a page apart from the answer's page
function automatic fence_t fence_apart(bit [63:0] va, ctx_t c, bit other_space);
  ret_t   ret = translate(va[58:12], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c);
  fence_t f = fence_at_page(`DZ_FENCE_SFENCE, va[58:12], 0, c);
  if (other_space) f.asid = f.asid ^ 16'h100;
  else f.vpn = other_page(va[58:12], ret.size);
  return f;
endfunction

// Answer returned in the cycle before a fence that cannot restart it: it is answered in the fence
// cycle, fills the array and is then found by a lookup
task automatic test_fence_answer_uncovered();
  ctx_t c = load_context(16'h3B);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  fence_t f;
  int slot;
  int mark;
  longint at;
  longint got;
  longint base_resends;
  bit hit;
  begin_test("fence_answer_uncovered");
  for (int round = 0; round < 8; round++) begin
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    f = fence_apart(va, c, round % 2 == 0);
    mark = response_log.size();
    base_resends = resends;
    send_parked(va, c, slot);
    at   = cyc + 64'(fence_lead) + 3;
    f.at = at;
    fence_queue.push_back(f);
    set_due(slot, at - 1);
    hold_all(0);
    while (cyc <= at + 1) @(negedge clk);
    if (outdated(slots[slot], at))
      fail($sformatf("round %0d: model says the fence reaches", round));
    wait_idle(500);
    got = answered_at(va, mark);
    if (got != at + 1) begin
      fail($sformatf(
           "round %0d: response in cycle %0d, want %0d (fence in %0d)", round, got, at + 1, at));
    end
    if (resends != base_resends) fail($sformatf("round %0d: answer restarted", round));
    probe(va, 0, c, hit);
    if (!hit) fail($sformatf("round %0d: answer filled in the fence cycle not found", round));
  end
  end_test("fence_answer_uncovered");
endtask

// An answer that predates a covering fence and lands with an uncovered one in the fence cycle:
// the covered slot is restarted, never answered, and the uncovered one is answered
task automatic test_fence_answer_mixed();
  ctx_t c = load_context(16'h3C);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] kept_va;
  bit [63:0] fenced_va;
  bit [63:0] first_va;
  bit [63:0] second_va;
  fence_t f;
  int kept_slot;
  int fenced_slot;
  int slot;
  int mark;
  longint at;
  longint got;
  longint base_resends;
  longint base_sends;
  bit hit;
  begin_test("fence_answer_mixed");
  retake_percent = 0;
  for (int round = 0; round < 8; round++) begin
    kept_va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(kept_va[58:12]);
    do begin
      fenced_va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    end while (slice_of(
        fenced_va[58:12], NUM_SLICES
    ) == slice_of(
        kept_va[58:12], NUM_SLICES
    ));
    avoid.push_back(fenced_va[58:12]);

    // Take the lower slot with the kept answer in even rounds, with the fenced one in odd rounds
    first_va = (round % 2 == 0) ? kept_va : fenced_va;
    second_va = (round % 2 == 0) ? fenced_va : kept_va;
    mark = response_log.size();
    base_resends = resends;
    base_sends = sends;
    send_parked(first_va, c, slot);
    send_parked(second_va, c, slot);
    kept_slot = slot_of_vpn(kept_va[58:12]);
    fenced_slot = slot_of_vpn(fenced_va[58:12]);
    at = cyc + 64'(fence_lead) + 3;
    f = fence_at_page(`DZ_FENCE_SFENCE, fenced_va[58:12], 0, c);
    f.at = at;
    fence_queue.push_back(f);
    set_due(kept_slot, at - 1);
    set_due(fenced_slot, at - 1);
    hold_all(0);
    wait_idle(500);
    got = answered_at(kept_va, mark);
    if ((kept_slot < fenced_slot) ? (got != at + 1) : (got < 0 || got > at + 2)) begin
      fail(
          $sformatf(
          "round %0d: kept answer of slot %0d in cycle %0d, fence in %0d", round, kept_slot, got, at
          ));
    end
    if (resends != base_resends + 1) begin
      fail($sformatf("round %0d: %0d restarts, want 1", round, resends - base_resends));
    end
    if (sends != base_sends + 3)
      fail($sformatf("round %0d: %0d sends, want 3", round, sends - base_sends));
    probe(kept_va, 0, c, hit);
    if (!hit) fail($sformatf("round %0d: kept answer not filled", round));
  end
  end_test("fence_answer_mixed");
endtask

// An answer taken after a covering fence is fresh: it is answered in the fence cycle and filled
task automatic test_fence_answer_fresh();
  ctx_t c = load_context(16'h3D);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  fence_t f;
  int slot;
  int mark;
  longint at;
  longint got;
  longint base_resends;
  longint base_retakes;
  bit hit;
  begin_test("fence_answer_fresh");
  retake_percent = 100;
  for (int round = 0; round < 8; round++) begin
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    f = fence_at_page(`DZ_FENCE_SFENCE, va[58:12], 0, c);
    mark = response_log.size();
    base_resends = resends;
    base_retakes = retakes;
    send_parked(va, c, slot);
    at   = cyc + 64'(fence_lead) + 3;
    f.at = at;
    fence_queue.push_back(f);
    set_due(slot, at - 1);
    hold_all(0);
    while (cyc <= at + 1) @(negedge clk);
    if (retakes != base_retakes + 1) fail($sformatf("round %0d: answer not taken again", round));
    if (outdated(slots[slot], at))
      fail($sformatf("round %0d: model says the answer is stale", round));
    wait_idle(500);
    got = answered_at(va, mark);
    if (got != at + 1) begin
      fail($sformatf("round %0d: response in cycle %0d, want %0d", round, got, at + 1));
    end
    if (resends != base_resends) fail($sformatf("round %0d: fresh answer restarted", round));
    probe(va, 0, c, hit);
    if (!hit) fail($sformatf("round %0d: fresh answer not filled", round));
  end
  end_test("fence_answer_fresh");
endtask

// Probe answer in a fence cycle: answered there and filled when the fence cannot restart it, and
// discarded, never answered, when it predates a fence that reaches its page
task automatic test_fence_answer_probe();
  ctx_t c = load_context(16'h3E);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  fence_t f;
  longint base_probes;
  longint base_answers;
  longint base_fallbacks;
  longint at;
  longint got;
  int mark;
  bit fresh;
  bit stale;
  bit hit;
  begin_test("fence_answer_probe");
  probe_hit_percent = 100;
  for (int round = 0; round < 9; round++) begin
    fresh = round % 3 == 1;
    stale = round % 3 == 2;
    retake_percent = fresh ? 100 : 0;
    park_four(c, avoid);
    va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
    avoid.push_back(va[58:12]);
    f = (fresh || stale) ? fence_at_page(`DZ_FENCE_SFENCE, va[58:12], 0, c) :
        fence_apart(va, c, round % 4 == 0);
    base_probes = probes;
    base_answers = probe_answers;
    base_fallbacks = probe_fallbacks;
    mark = response_log.size();
    send_held(va, c, base_probes);
    at   = cyc + 64'(fence_lead) + 3;
    f.at = at;
    fence_queue.push_back(f);
    set_due(HOLD, at - 1);
    wait_cycles(12);
    got = answered_at(va, mark);
    if (stale ? (got >= 0 && got <= at + 1) : (got != at + 1)) begin
      fail($sformatf(
           "round %0d: probe answer in cycle %0d, fence in %0d, stale %0d", round, got, at, stale));
    end
    if (probe_answers != base_answers + 64'(!stale)) begin
      fail($sformatf("round %0d: %0d probe answers", round, probe_answers - base_answers));
    end
    park_slots = 0;
    wait_idle(500);
    if (probe_fallbacks != base_fallbacks + 64'(stale)) begin
      fail($sformatf(
           "round %0d: %0d probe answers discarded", round, probe_fallbacks - base_fallbacks));
    end
    probe(va, 0, c, hit);
    if (!hit) fail($sformatf("round %0d: probe answer not filled", round));
  end
  end_test("fence_answer_probe");
endtask

// Fill in a fence cycle whose victim the fence also clears: the new page is found, the fenced
// page is gone
task automatic test_fence_fill_victim();
  ctx_t c = load_context(16'h3F);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] va;
  bit [63:0] oldest;
  fence_t f;
  int slot;
  int mark;
  longint at;
  longint base_cases;
  bit hit;
  begin_test("fence_fill_victim");

  // Fill every entry from empty, so that the first page filled is the next victim
  mark = response_log.size();
  for (int i = 0; i < ENTRIES; i++) begin
    do begin
      va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, `DZ_SIZE_4K, avoid);
    end while (!plain_page(
        va[58:12], c
    ));
    avoid.push_back(va[58:12]);
    push_request(va, `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c, 0);
  end
  // Take the first answer's address before its tag is used again
  while (response_log.size() == mark) @(posedge clk);
  oldest = requests[response_log[mark].tag].va;
  wait_idle(5000);
  if (response_log.size() != mark + ENTRIES) fail("array fill incomplete");

  // Fill a new page in the cycle of a fence of the oldest page
  va = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, `DZ_SIZE_4K, avoid);
  avoid.push_back(va[58:12]);
  base_cases = victim_fenced;
  send_parked(va, c, slot);
  at = cyc + 64'(fence_lead) + 3;
  f = fence_at_page(`DZ_FENCE_SFENCE, oldest[58:12], 0, c);
  f.range = 1;
  f.at = at;
  fence_queue.push_back(f);
  set_due(slot, at - 1);
  hold_all(0);
  wait_idle(500);
  if (victim_fenced != base_cases + 1) begin
    fail($sformatf("%0d fills took a victim the fence cleared, want 1", victim_fenced - base_cases
         ));
  end
  probe(va, 0, c, hit);
  if (!hit) fail("page filled in the fence cycle not found");
  probe(oldest, 0, c, hit);
  if (hit) fail("fenced page still hits");
  end_test("fence_fill_victim");
endtask

// Eight fences back to back while answers land one per cycle: every answer that no fence
// restarts is answered in the cycle after it lands, and a restarted one is sent again
// The model decides which answers a fence reaches. Every fence of the slots' own address space
// leaves their answers older than it, so each fence that reaches an answer by the cycle it would
// be answered restarts it.
task automatic test_fence_burst();
  ctx_t c = load_context(16'h40);
  bit [`DZ_VPN_W-1:0] avoid[$];
  bit [63:0] vas[SLOTS];
  ret_t rets[SLOTS];
  int slot_of[SLOTS];
  longint due[SLOTS];
  bit restart[SLOTS];
  fence_t burst[8];
  int stale_index;
  int want_restarts;
  int mark;
  int flowed = 0;
  longint at;
  longint got;
  longint base_resends;
  bit want_hit;
  bit hit;
  begin_test("fence_burst");
  retake_percent = 0;
  for (int round = 0; round < 8; round++) begin
    stale_index = (round % 2 == 0) ? -1 : urange(0, SLOTS - 1);
    mark = response_log.size();
    base_resends = resends;
    for (int i = 0; i < SLOTS; i++) begin
      vas[i] = find_page(0, c, `DZ_ACC_LOAD, `DZ_PRIV_S, -1, avoid);
      avoid.push_back(vas[i][58:12]);
      rets[i] = translate(vas[i][58:12], `DZ_ACC_LOAD, `DZ_PRIV_S, 0, c);
      send_parked(vas[i], c, slot_of[i]);
    end
    at = cyc + 64'(fence_lead) + 3;
    for (int n = 0; n < 8; n++) begin
      burst[n] = fence_apart(vas[n%SLOTS], c, n % 3 == 0);
      if (n == 2 && stale_index >= 0) begin
        burst[n] = fence_at_page(`DZ_FENCE_SFENCE, vas[stale_index][58:12], 0, c);
      end
      burst[n].at = at + 64'(n);
      fence_queue.push_back(burst[n]);
    end
    want_restarts = 0;
    for (int i = 0; i < SLOTS; i++) begin
      due[i] = at - 1 + 64'(i);
      set_due(slot_of[i], due[i]);
      restart[i] = 0;
      foreach (burst[n]) begin
        if (burst[n].at <= due[i] + 1 && fence_reaches_answer(
                burst[n], 0, c, vas[i][58:12], rets[i]
            )) begin
          restart[i] = 1;
        end
      end
      want_restarts += int'(restart[i]);
    end
    hold_all(0);
    wait_idle(500);
    for (int i = 0; i < SLOTS; i++) begin
      got = answered_at(vas[i], mark);
      if (restart[i] ? (got >= 0 && got <= due[i] + 2) : (got != due[i] + 2)) begin
        fail($sformatf(
             "round %0d: answer %0d in cycle %0d, restart %0d, landed in %0d",
             round,
             i,
             got,
             restart[i],
             due[i]
             ));
      end
      if (!restart[i] && got > at) flowed++;
    end
    if (resends != base_resends + 64'(want_restarts)) begin
      fail($sformatf(
           "round %0d: %0d restarts, want %0d", round, resends - base_resends, want_restarts));
    end
    // An answer filled before a later fence of the burst that clears its entry is gone
    for (int i = 0; i < SLOTS; i++) begin
      want_hit = 1;
      foreach (burst[n]) begin
        if (!restart[i] && burst[n].at > due[i] + 1 && rule_clears(
                burst[n], held_entry(vas[i], 0, c)
            )) begin
          want_hit = 0;
        end
      end
      probe(vas[i], 0, c, hit);
      if (hit != want_hit) begin
        fail($sformatf("round %0d: answer %0d hit %0d, want %0d", round, i, hit, want_hit));
      end
    end
  end
  $display("[%s] %0d: fence_burst: %0d answers returned during the fences", NAME, cyc, flowed);
  if (flowed == 0) fail("no answer returned during a fence burst");
  end_test("fence_burst");
endtask

// Run one named case
task automatic run_named(string name, int random_count);
  case (name)
    "probe_hit": test_probe_hit();
    "probe_absent": test_probe_absent();
    "probe_fence": test_probe_fence();
    "probe_context": test_probe_context();
    "probe_reset": test_probe_reset();
    "probe_meet": test_probe_meet();
    "probe_no_credit": test_probe_no_credit();
    "probe_ready": test_probe_ready();
    "probe_sweep": test_probe_sweep();
    "random_probe": test_random_probe(random_count);
    "fence_answer_uncovered": test_fence_answer_uncovered();
    "fence_answer_mixed": test_fence_answer_mixed();
    "fence_answer_fresh": test_fence_answer_fresh();
    "fence_answer_probe": test_fence_answer_probe();
    "fence_fill_victim": test_fence_fill_victim();
    "fence_burst": test_fence_burst();
    default: begin
      $display("[%s] ERROR: no test %s", NAME, name);
      failed++;
    end
  endcase
  done = 1;
endtask

task automatic run_all(int random_count);
  test_bare_combinations();
  test_hit_under_miss();
  test_superpage_double_fill();
  test_fence_marking();
  test_fence_range();
  if (HYP_EN != 0) test_splinter();
  test_answer_epoch();
  test_page_judging();
  test_range_crossing();
  if (HYP_EN != 0) test_leaf_judging();
  if (HYP_EN != 0) test_gvma_judging();
  test_exact_page();
  test_exact_superpage();
  if (HYP_EN != 0) test_exact_leaf();
  if (HYP_EN != 0) test_exact_gvma();
  test_range_blocks();
  test_huge_fill();
  test_huge_fences();
  test_sv57_local();
  test_starvation();
  test_guard_by_page();
  test_restart_saturation();
  test_epoch();
  test_stale_context();
  test_reset_mid_traffic();
  test_probe_hit();
  test_probe_absent();
  test_probe_fence();
  test_probe_context();
  test_probe_reset();
  test_probe_meet();
  test_probe_no_credit();
  test_probe_ready();
  test_probe_sweep();
  test_fence_answer_uncovered();
  test_fence_answer_mixed();
  test_fence_answer_fresh();
  test_fence_answer_probe();
  test_fence_fill_victim();
  test_fence_burst();
  test_random(random_count);
  test_random_probe(random_count / 4);
  done = 1;
endtask
