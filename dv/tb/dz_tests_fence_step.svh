// Single-page fence step beside lookups, included in tb_top

// Walk completion offered to a slice pipeline
typedef struct {
  longint unsigned at;
  bit taken;
  bit marked;
  bit fill;
  longint unsigned ppn;
} fs_done_t;

// Request offered to a slice by the network
typedef struct {
  longint unsigned at;
  int port;
  bit taken;
} fs_offer_t;

// Logs of the fence step probe, one queue per slice
bit fs_log_on = 1'b0;
longint unsigned fs_marks[MAX_SLICES][$];
fs_done_t fs_dones[MAX_SLICES][$];
fs_offer_t fs_offers[MAX_SLICES][$];
fs_offer_t fs_returns[MAX_SLICES][$];

// Build the probe only with its tests
`ifdef DZ_TEST_fence_step_superpage_fill_race
`define DZ_FENCE_STEP_PROBE
`endif
`ifdef DZ_TEST_fence_step_hits_in_burst
`define DZ_FENCE_STEP_PROBE
`endif
`ifdef DZ_TEST_fence_step_same_cycle_lookup
`define DZ_FENCE_STEP_PROBE
`endif
`ifdef DZ_TEST_fence_step_hvvma_splinter
`define DZ_FENCE_STEP_PROBE
`endif
`ifdef DZ_TEST_fence_step_miss_same_cycle
`define DZ_FENCE_STEP_PROBE
`endif

// Fence step probe. It reads the ports that the other fence probes read: the mark pulse
// (m_mark_valid, high exactly in the stage-1 cycle of a fence step) and the walk completion
// handshake (s_done_valid, s_done_ready, s_done_marked, s_done_fill, s_done_ppn) of each slice's
// dz_l2_pipe, and the request handshake from the network (s_req_valid, s_req_ready, s_req_port) of
// each dz_l2_slice, and the answers on its return bus (m_ret_valid, m_ret_port). Each event is
// logged with the cycle count of the BFMs.
`ifdef DZ_FENCE_STEP_PROBE
for (genvar s = 0; s < NUM_SLICES; s++) begin : g_fence_step_probe
  always @(posedge clk) begin
    if (fs_log_on && !rst) begin
      if (u_dut.g_slice[s].u_slice.u_pipe.m_mark_valid) fs_marks[s].push_back(cycle);
      if (u_dut.g_slice[s].u_slice.u_pipe.s_done_valid) begin
        fs_done_t done;
        done.at = cycle;
        done.taken = u_dut.g_slice[s].u_slice.u_pipe.s_done_ready;
        done.marked = u_dut.g_slice[s].u_slice.u_pipe.s_done_marked;
        done.fill = u_dut.g_slice[s].u_slice.u_pipe.s_done_fill;
        done.ppn = 64'(u_dut.g_slice[s].u_slice.u_pipe.s_done_ppn);
        fs_dones[s].push_back(done);
      end
      if (u_dut.g_slice[s].u_slice.s_req_valid) begin
        fs_offer_t offer;
        offer.at = cycle;
        offer.port = int'(u_dut.g_slice[s].u_slice.s_req_port);
        offer.taken = u_dut.g_slice[s].u_slice.s_req_ready;
        fs_offers[s].push_back(offer);
      end
      if (u_dut.g_slice[s].u_slice.m_ret_valid) begin
        fs_offer_t answer;
        answer.at = cycle;
        answer.port = int'(u_dut.g_slice[s].u_slice.m_ret_port);
        answer.taken = 1'b1;
        fs_returns[s].push_back(answer);
      end
    end
  end
end
`endif

task automatic fs_log_clear();
  for (int s = 0; s < MAX_SLICES; s++) begin
    fs_marks[s].delete();
    fs_dones[s].delete();
    fs_offers[s].delete();
    fs_returns[s].delete();
  end
endtask

// First logged cycle at or after a cycle, or 0
function automatic longint unsigned fs_first(longint unsigned log[$], longint unsigned from);
  foreach (log[i]) if (log[i] >= from) return log[i];
  return 0;
endfunction

function automatic bit fs_is_mark(int slice, longint unsigned at);
  foreach (fs_marks[slice][i]) if (fs_marks[slice][i] == at) return 1'b1;
  return 1'b0;
endfunction

// First offer of a port to a slice at or after a cycle, and the cycle it was taken (0 when none)
function automatic void fs_port_offer(int slice, int port, longint unsigned from,
                                      output longint unsigned offered,
                                      output longint unsigned taken);
  offered = 0;
  taken   = 0;
  foreach (fs_offers[slice][i]) begin
    if (fs_offers[slice][i].port != port || fs_offers[slice][i].at < from) continue;
    if (offered == 0) offered = fs_offers[slice][i].at;
    if (fs_offers[slice][i].taken) begin
      taken = fs_offers[slice][i].at;
      return;
    end
  end
endfunction

// Check that no walk completion entered stage 1 in a fence step cycle of its slice
function automatic void fs_check_dones(string what);
  int bad = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (fs_dones[s][i]) if (fs_dones[s][i].taken && fs_is_mark(s, fs_dones[s][i].at)) bad++;
  check(bad == 0, $sformatf(
        "%s: no walk completion taken in a fence step cycle (%0d taken)", what, bad));
endfunction

// Requests taken by a slice in its own fence step cycles
function automatic int fs_shared_steps(int slice);
  int count = 0;
  foreach (fs_offers[slice][i])
  if (fs_offers[slice][i].taken && fs_is_mark(slice, fs_offers[slice][i].at)) count++;
  return count;
endfunction

// Give every core ASID domain 0, clean the block and start the memory log
task automatic fs_begin(string name, int latency, bit early);
  bit error;
  int fid;
  $display("[%0d] %s: %0d cores, %0d slices", cycle, name, NUM_CORES, NUM_SLICES);
  for (int c = 0; c < NUM_CORES; c++) begin
    u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4 * c), 32'h0, 4'hf, error);
    check(!error, $sformatf("%s: DOMAIN of core %0d written", name, c));
  end
  do_fence(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0), fid);
  precise_memory(latency, early);
  precise_log_start();
endtask

// A side step needs a slice that the fenced page does not hash to
function automatic bit fs_need_slices(string name);
  check(NUM_SLICES > 1, {name, " needs two slices or more, because at one slice no side step exists"
        });
  return NUM_SLICES > 1;
endfunction

// Cycles from a fence's acceptance to its step in a slice, from one fence alone
task automatic fs_step_delay(int core, fence_t fence, int slice, string what, output int delay);
  int fid;
  longint unsigned mark;
  fs_log_clear();
  fs_log_on = 1'b1;
  fid = fence_push(core, fence);
  wait_fence(fid);
  tick(2);
  fs_log_on = 1'b0;
  mark = fs_first(fs_marks[slice], fences[fid].accept_cycle);
  check(mark != 0, $sformatf("%s: the fence stepped in slice %0d", what, slice));
  delay = mark == 0 ? 8 : int'(mark - fences[fid].accept_cycle);
  $display("[%0d] %s: fence steps in slice %0d %0d cycles after acceptance", cycle, what, slice,
           delay);
endtask

// Answer of a request that a fence covers: the new page from the done pulse on, else either page
function automatic void fs_answer_rule(int id, longint unsigned done_cycle, longint unsigned pa_old,
                                       longint unsigned pa_new, int size, string what);
  if (reqs[id].answered && reqs[id].rsp_cycle >= done_cycle)
    expect_ok(id, pa_new, size, 0, {what, ": answer from done on is the new mapping"});
  else if (!reqs[id].answered || reqs[id].ppn != pa_old >> 12)
    expect_ok(id, pa_new, size, 0, {what, ": answer before done is one of the mappings"});
endfunction

// Read pages from both sides of every core at once and expect their new mappings
task automatic fs_expect_everywhere(longint unsigned va[$], longint unsigned pa[$], int size,
                                    int priv, bit virt, string what);
  int ids[$];
  int id;
  for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++)
      foreach (va[i]) begin
        issue(c, side, va[i] + 64'h8 * (2 * c + side), side == SIDE_I ? ACC_FETCH : ACC_LOAD, priv,
              virt, id);
        ids.push_back(id);
      end
  foreach (ids[n]) wait_req(ids[n]);
  foreach (ids[n]) begin
    int k = n % va.size();
    expect_ok(ids[n], pa[k], size, 0, $sformatf(
              "%s: core %0d side %0d page %h after done",
              what,
              reqs[ids[n]].core,
              reqs[ids[n]].side,
              va[k]
              ));
  end
endtask

// Superpage fill in slice A raced by a single-page fence that hashes to slice B

task automatic fs_fill_race(int level, int asid, longint unsigned root, int span, int latency);
  longint unsigned span_bytes = level_span(level);
  longint unsigned va_base = level == 1 ? 64'h0000_0010_0000_0000 : 64'h0000_2000_0000_0000;
  longint unsigned pa_base = level == 1 ? 64'h0000_0040_0000_0000 : 64'h0000_0100_0000_0000;
  string name = $sformatf("fence_step_superpage_fill_race %s", level == 1 ? "2 MiB" : "1 GiB");
  int size = level_size(level);
  int slice_a = 0;
  int slice_b = 1;
  int slice_c = 2 % NUM_SLICES;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int read_delay = latency;
  int present = 2;
  int step_delay = 8;
  int delta = 0;
  int attempts = 0;
  int limit = 3 * (2 * span + 1);
  int missing = 0;
  int marked_count = 0;
  int old_fills = 0;
  int waited = 0;
  bit covered[int];
  longint unsigned region = va_base;
  longint unsigned va_a;
  longint unsigned va_p;
  longint unsigned leaf;
  int read_slice;
  int index;
  int id;

  // Calibrate the completion's offer from the leaf R beat, and the fence's step in slice A
  va_a = page_in_slice(region + 64'h5000, slice_a);
  va_p = page_in_slice(region + 64'h3_0000, slice_b);
  leaf = pt_map(PT_SV48, root, region, pa_base, level, PTE_LEAF_RWX, cycle);
  fs_log_clear();
  fs_log_on = 1'b1;
  translate(0, SIDE_D, va_a, ACC_LOAD, PRIV_S, 0, id);
  fs_log_on = 1'b0;
  expect_ok(id, pa_base + (va_a - region), size, 0, {name, ": calibration walk"});
  precise_wait_read(leaf, reqs[id].accept_cycle, 1, read_slice, index);
  check(index >= 0 && axi_log[read_slice][index].end_cycle != 0, {
        name, ": calibration walk read its leaf"});
  if (index >= 0) begin
    longint unsigned beat = axi_log[read_slice][index].end_cycle;
    read_delay = int'(beat - axi_log[read_slice][index].start_cycle);
    foreach (fs_dones[slice_a][i])
    if (fs_dones[slice_a][i].at >= beat) begin
      present = int'(fs_dones[slice_a][i].at - beat);
      break;
    end
  end
  fs_step_delay(fencer, fence_make(`DZ_FENCE_SFENCE, va_p, 0, 1, asid, 0, 0, 0), slice_a, name,
                step_delay);
  $display(
      "[%0d] %s: leaf R beat %0d cycles after its address, completion offered %0d after the beat",
      cycle, name, read_delay, present);

  for (int step = -span; step <= span && attempts < limit; step++) begin
    longint unsigned pa_old;
    longint unsigned pa_new;
    longint unsigned va_c;
    longint unsigned read_start;
    longint unsigned beat;
    longint unsigned target;
    longint unsigned remap;
    longint unsigned mark;
    longint unsigned done_cycle;
    longint unsigned pages[$];
    longint unsigned pas[$];
    int first = -1;
    int taken = -1;
    int fid;
    int actual;
    bit read_old;
    string at;
    attempts++;
    region = va_base + span_bytes * attempts;
    pa_old = pa_base + 2 * span_bytes * attempts;
    pa_new = pa_old + span_bytes;
    va_a   = page_in_slice(region + 64'h5000, slice_a);
    va_p   = page_in_slice(region + 64'h3_0000, slice_b);
    va_c   = page_in_slice(region + 64'h7_3000, slice_c);
    leaf   = pt_map(PT_SV48, root, region, pa_old, level, PTE_LEAF_RWX, cycle);
    fs_log_clear();
    fs_log_on = 1'b1;

    // Core 0 walks the superpage in slice A; the fence is timed from its leaf read
    issue(0, SIDE_D, va_a + 64'h10, ACC_LOAD, PRIV_S, 0, id);
    precise_wait_read(leaf, reqs[id].accept_cycle, 2000, read_slice, index);
    check(index >= 0, $sformatf("%s, offset %0d: the walk read its leaf", name, step));
    if (index < 0) begin
      fs_log_on = 1'b0;
      wait_idle();
      continue;
    end
    read_start = axi_log[read_slice][index].start_cycle;

    // Remap the superpage after the read took its data, then fence a page of it in slice B
    u_agent.edit_at(cycle, leaf, pt_make_pte(pa_new, PTE_LEAF_RWX));
    target = read_start + longint'(read_delay + present + step - step_delay + delta);
    while (cycle + 1 < target) tick();
    fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, va_p, 0, 1, asid, 0, 0, 0));
    wait_req(id);
    wait_fence(fid);
    tick(2);
    fs_log_on = 1'b0;
    done_cycle = fences[fid].done_cycle;
    beat = axi_log[read_slice][index].end_cycle;
    read_old = axi_log[read_slice][index].data == pt_make_pte(pa_old, PTE_LEAF_RWX);
    remap = mem_last_edit(leaf, fences[fid].accept_cycle);

    // Find the walk's completion and the step in slice A
    foreach (fs_dones[slice_a][i]) if (first < 0 && fs_dones[slice_a][i].at >= beat) first = i;
    if (first >= 0)
      for (int i = first; i < fs_dones[slice_a].size() && taken < 0; i++)
      if (fs_dones[slice_a][i].taken) taken = i;
    mark = fs_first(fs_marks[slice_a], fences[fid].accept_cycle);
    check(first >= 0 && taken >= 0 && mark != 0, $sformatf(
          "%s, offset %0d: the probe saw the completion (%0d, taken %0d) and the step (%0d)",
          name,
          step,
          first >= 0,
          taken >= 0,
          mark
          ));
    if (first < 0 || taken < 0 || mark == 0) begin
      wait_idle();
      continue;
    end
    actual = int'(mark) - int'(fs_dones[slice_a][first].at);

    // Retry an offset that the fence missed, with the timing corrected
    if (actual != step && attempts < limit) begin
      delta += step - actual;
      step--;
    end
    covered[actual] = 1'b1;
    at = $sformatf("%s, step in slice %0d %0d cycles from the completion's offer", name, slice_a,
                   actual);

    // The case must be what it says
    check(read_start < remap && remap < fences[fid].accept_cycle && read_old, $sformatf(
          "%s: leaf read at %0d took the old PTE, remap at %0d, fence accepted at %0d",
          at,
          read_start,
          remap,
          fences[fid].accept_cycle
          ));
    fs_check_dones(at);

    // A completion taken after the step in its slice is marked and fills nothing
    if (fs_dones[slice_a][taken].at > mark) begin
      marked_count++;
      if (fs_dones[slice_a][first].at <= mark) waited++;
      check(fs_dones[slice_a][taken].marked && !fs_dones[slice_a][taken].fill, $sformatf(
            "%s: completion taken at %0d after the step at %0d is marked without fill (marked %0d fill %0d)",
            at,
            fs_dones[slice_a][taken].at,
            mark,
            fs_dones[slice_a][taken].marked,
            fs_dones[slice_a][taken].fill
            ));
    end else if (fs_dones[slice_a][taken].fill) begin
      old_fills++;
    end
    fs_answer_rule(id, done_cycle, pa_old + (va_a - region), pa_new + (va_a - region), size, at);

    // Every core sees the new superpage after done, in every slice
    pages = '{va_a, va_p, va_c};
    pas   = '{pa_new + (va_a - region), pa_new + (va_p - region), pa_new + (va_c - region)};
    fs_expect_everywhere(pages, pas, size, PRIV_S, 0, at);
    wait_idle();
  end

  for (int offset = -span; offset <= span; offset++) if (!covered.exists(offset)) missing++;
  check(missing == 0, $sformatf(
        "%s: step at every offset from %0d to %0d of the completion's offer, %0d missing",
        name,
        -span,
        span,
        missing
        ));
  $display(
      "[%0d] %s: %0d offsets in %0d walks, %0d completions filled the old superpage before the step, %0d taken marked after it (%0d of them offered in or before the step cycle)",
      cycle, name, covered.num(), attempts, old_fills, marked_count, waited);
  check(old_fills > 0 && marked_count > 0 && waited > 0, $sformatf(
        "%s: the sweep met a fill before the step (%0d), a completion after it (%0d) and one offered in the step cycle or before (%0d)",
        name,
        old_fills,
        marked_count,
        waited
        ));
endtask

task automatic test_fence_step_superpage_fill_race();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 6;
  int span = 15;
  int latency = 40;
  if (!fs_need_slices("fence_step_superpage_fill_race")) return;
  void'($value$plusargs("step_span=%d", span));
  fs_begin("fence_step_superpage_fill_race", latency, 1'b1);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  fs_fill_race(1, asid, root, span, latency);
  fs_fill_race(2, asid, root, span, latency);
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// Eight-core bursts of single-page fences under a load of L2 hits

// Load of L2 hits, one request per port and period
int fs_load_running = 0;
int fs_load_ids[$];
longint unsigned fs_load_leaf[int];

task automatic fs_load_port(int port, longint unsigned pages[$], longint unsigned leaves[$],
                            int period);
  int id;
  int n = 0;
  tick($urandom_range(period - 1));
  while (fs_load_running) begin
    int k = n % pages.size();
    issue(port / 2, port % 2, pages[k] + 64'h8 * $urandom_range(511),
          port % 2 == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0, id);
    fs_load_ids.push_back(id);
    fs_load_leaf[id] = leaves[k];
    n++;
    tick(period);
  end
endtask

// Burst window: from the first acceptance to the last done pulse, and to the last step
typedef struct {
  longint unsigned first;
  longint unsigned last_step;
  longint unsigned last;
} fs_window_t;

task automatic fs_burst(int kind, int asid, int slice_f, int n, output fs_window_t window);
  int fids[$];
  bit same = 1'b1;
  string cycles = "";
  for (int c = 0; c < NUM_CORES; c++) begin
    int slice = kind == 0 ? slice_f : c % NUM_SLICES;
    longint unsigned va = page_in_slice(
        64'h0000_0000_6000_0000 + 64'h10_0000 * n + 64'h1_0000 * c, slice
    );
    fids.push_back(fence_push(c, fence_make(`DZ_FENCE_SFENCE, va, 0, 1, asid, 0, 0, 0)));
  end
  foreach (fids[i]) wait_fence(fids[i]);
  window.first = 0;
  window.last  = 0;
  foreach (fids[i]) begin
    cycles = {cycles, $sformatf(" %0d", fences[fids[i]].accept_cycle)};
    if (fences[fids[i]].accept_cycle != fences[fids[0]].accept_cycle) same = 1'b0;
    if (window.first == 0 || fences[fids[i]].accept_cycle < window.first)
      window.first = fences[fids[i]].accept_cycle;
    if (fences[fids[i]].done_cycle > window.last) window.last = fences[fids[i]].done_cycle;
  end
  check(same, $sformatf(
        "fence_step_hits_in_burst: the %0d fences of burst %0d accepted in one cycle (at%s)",
        fids.size(),
        n,
        cycles
        ));
  window.last_step = window.first;
  for (int s = 0; s < NUM_SLICES; s++)
    foreach (fs_marks[s][i])
      if (fs_marks[s][i] >= window.first && fs_marks[s][i] <= window.last &&
    fs_marks[s][i] > window.last_step)
        window.last_step = fs_marks[s][i];
endtask

// Split the hits slower than a bound into the wait before their slice offer, in slice ingress, in
// the slice after it took them and after their answer left the slice, with the step cycles of the
// slice in the ingress wait
function automatic void fs_slow_hits(string what, int ids[$], int bound);
  int before_offer = 0;
  int in_ingress = 0;
  int after_take = 0;
  int after_return = 0;
  int slow = 0;
  foreach (ids[i]) begin
    int rid = ids[i];
    int slice = slice_of(reqs[rid].va);
    int port = 2 * reqs[rid].core + reqs[rid].side;
    int steps = 0;
    longint unsigned offered;
    longint unsigned taken;
    longint unsigned returned = 0;
    if (present_latency(rid) <= bound) continue;
    slow++;
    fs_port_offer(slice, port, reqs[rid].accept_cycle, offered, taken);
    if (offered == 0 || taken == 0 || taken > reqs[rid].rsp_cycle) continue;
    foreach (fs_marks[slice][m])
    if (fs_marks[slice][m] >= offered && fs_marks[slice][m] < taken) steps++;
    foreach (fs_returns[slice][r])
    if (returned == 0 && fs_returns[slice][r].port == port && fs_returns[slice][r].at > taken)
      returned = fs_returns[slice][r].at;
    if (returned == 0 || returned > reqs[rid].rsp_cycle) continue;
    before_offer += int'(offered - reqs[rid].present_cycle);
    in_ingress += int'(taken - offered);
    after_take += int'(returned - taken);
    after_return += int'(reqs[rid].rsp_cycle - returned);
    if (slow <= 12)
      $display(
          "[%0d] fence_step_hits_in_burst: %s: slow hit core %0d side %0d slice %0d presented %0d offered %0d taken %0d on the return bus %0d answered %0d, %0d step cycles in ingress, drain requests of core 0 at %0d",
          cycle,
          what,
          reqs[rid].core,
          reqs[rid].side,
          slice,
          reqs[rid].present_cycle,
          offered,
          taken,
          returned,
          reqs[rid].rsp_cycle,
          steps,
          fs_first(
              drain_req_log[0], taken
          )
      );
  end
  $display(
      "[%0d] fence_step_hits_in_burst: %s: %0d hits above %0d cycles, their cycles before the slice offer %0d, in ingress %0d, from the take to the return bus %0d, from the return bus to the response %0d",
      cycle, what, slow, bound, before_offer, in_ingress, after_take, after_return);
endfunction

task automatic test_fence_step_hits_in_burst();
  longint unsigned root = pt_new_root(PT_SV48);
  longint unsigned pages[32][$];
  longint unsigned leaves[32][$];
  fs_window_t windows[2][$];
  int asid = 1;
  int slice_f = 0;
  int per_port = 64;
  int period = 20;
  int bursts = 96 / NUM_CORES;
  int ports = 2 * NUM_CORES;
  int ids[$];
  int id;
  int next = 0;
  string kind_name[2];
  kind_name[0] = "burst to one slice";
  kind_name[1] = "burst spread over the slices";
  if (!fs_need_slices("fence_step_hits_in_burst")) return;
  void'($value$plusargs("step_bursts=%d", bursts));
  $display("[%0d] fence_step_hits_in_burst: %0d cores, %0d slices, fenced pages in slice %0d",
           cycle, NUM_CORES, NUM_SLICES, slice_f);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));

  // Give each port pages of the slices the fences do not hash to
  for (int k = 0; next < ports * per_port; k++) begin
    longint unsigned va = 64'h0000_0000_2000_0000 + 64'h1000 * k;
    int p = next % ports;
    if (slice_of(va) == slice_f) continue;
    leaves[p].push_back(
        pt_map(PT_SV48, root, va, 64'h3_0000_0000 + (va & 64'hfff_f000), 0, PTE_LEAF_RWX, cycle));
    pages[p].push_back(va);
    next++;
  end

  // Warm each port's pages from the other side of its core, so they sit in the L2 of the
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
  $display(
      "[%0d] fence_step_hits_in_burst: %0d pages warmed, load of one miss per port every %0d cycles",
      cycle, ports * per_port, period);

  // Run the load, then the bursts of each kind
  precise_log_start();
  fs_load_running = 1;
  fs_load_ids.delete();
  fs_load_leaf.delete();
  for (int p = 0; p < ports; p++) begin
    fork
      automatic int port = p;
      fs_load_port(port, pages[port], leaves[port], period);
    join_none
  end
  tick(200);
  fs_log_clear();
  fs_log_on = 1'b1;
  for (int n = 0; n < 2 * bursts; n++) begin
    fs_window_t window;
    int kind = n % 2;
    fs_burst(kind, asid, slice_f, n, window);
    windows[kind].push_back(window);
    tick($urandom_range(100, 60));
  end
  fs_log_on = 1'b0;
  fs_load_running = 0;
  wait fork;
  foreach (fs_load_ids[i]) wait_req(fs_load_ids[i]);

  // Sort the L2 hits of the load by burst kind and report each figure
  for (int kind = 0; kind < 2; kind++) begin
    int during[$];
    int in_steps[$];
    int latency_all[$];
    int walks = 0;
    int l1_hits = 0;
    foreach (fs_load_ids[i]) begin
      int rid = fs_load_ids[i];
      bit in_burst = 1'b0;
      bit in_step = 1'b0;
      if (!reqs[rid].answered) continue;
      foreach (windows[kind][w])
      if (reqs[rid].present_cycle >= windows[kind][w].first &&
        reqs[rid].present_cycle <= windows[kind][w].last) begin
        in_burst = 1'b1;
        in_step  = reqs[rid].present_cycle <= windows[kind][w].last_step;
      end
      if (!in_burst) continue;
      if (latency(rid) <= 1) begin
        l1_hits++;
        continue;
      end
      if (precise_reads_of(
              fs_load_leaf[rid], reqs[rid].accept_cycle, reqs[rid].rsp_cycle
          ) > 0) begin
        walks++;
        continue;
      end
      during.push_back(rid);
      latency_all.push_back(present_latency(rid));
      if (in_step) in_steps.push_back(rid);
    end
    $display(
        "[%0d] fence_step_hits_in_burst: %s, %0d bursts, %0d L2 hits presented during them (%0d up to the last step), %0d L1 hits and %0d walks left out",
        cycle, kind_name[kind], windows[kind].size(), during.size(), in_steps.size(), l1_hits,
        walks);
    latency_compare($sformatf("fence_step_hits_in_burst: L2 hits during a %s", kind_name[kind]),
                    during);
    latency_compare($sformatf(
                    "fence_step_hits_in_burst: L2 hits up to the last step of a %s", kind_name[kind]
                    ), in_steps);
    check(during.size() >= ports * bursts / 2, $sformatf(
          "fence_step_hits_in_burst: %s: %0d L2 hits measured, at least %0d",
          kind_name[kind],
          during.size(),
          ports * bursts / 2
          ));
    fs_slow_hits(kind_name[kind], during, 14);
    measure(kind == 0 ? "l2_hit_p99_in_burst_to_one_slice" : "l2_hit_p99_in_spread_burst",
            percentile(latency_all, 99), 14, "cycles");
  end

  // Report how often a slice that does not own the pages took a request in a step cycle
  for (int s = 0; s < NUM_SLICES; s++)
    $display(
        "[%0d] fence_step_hits_in_burst: slice %0d took %0d requests in %0d fence step cycles",
        cycle,
        s,
        fs_shared_steps(
            s
        ),
        fs_marks[s].size()
    );
  fs_check_dones("fence_step_hits_in_burst");
  axi_log_on = 1'b0;
endtask

// L2 hits and misses of a covering superpage at the step of a single-page fence in their slice

// Present a fence and a request at given cycles, in either order
task automatic fs_present_pair(int fence_core, fence_t fence, longint unsigned fence_at, int core,
                               int side, longint unsigned va, longint unsigned request_at,
                               output int fid, output int id);
  bit fence_pushed = 1'b0;
  bit request_pushed = 1'b0;
  while (!fence_pushed || !request_pushed) begin
    if (!fence_pushed && cycle + 1 >= fence_at) begin
      fid = fence_push(fence_core, fence);
      fence_pushed = 1'b1;
    end
    if (!request_pushed && cycle + 1 >= request_at) begin
      issue(core, side, va, side == SIDE_I ? ACC_FETCH : ACC_LOAD, PRIV_S, 0, id);
      request_pushed = 1'b1;
    end
    if (!fence_pushed || !request_pushed) tick();
  end
endtask

// Sweep a lookup of a 2 MiB page against a fence of another of its pages. With warm set the page
// is in the L2 and the lookup hits it. Otherwise it misses, and with merge set it meets a walk of
// its page from core 0 that read the leaf before the remap.
task automatic fs_lookup_sweep(string name, bit warm, bit merge, int asid, longint unsigned root,
                               int span, int latency, longint unsigned va_base,
                               longint unsigned pa_base);
  int slice_a = 0;
  int slice_b = 1;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int looker = NUM_CORES > 2 ? 2 : (NUM_CORES > 1 ? 1 : 0);
  int port = 2 * looker + SIDE_I;
  int step_delay;
  int offer_delay = 2;
  int delta = 0;
  int attempts = 0;
  int limit = 3 * (2 * span + 1);
  int missing = 0;
  int old_answers = 0;
  int shared = 0;
  bit covered[int];
  longint unsigned region = va_base;
  longint unsigned va_l = page_in_slice(region + 64'h5000, slice_a);
  longint unsigned va_p = page_in_slice(region + 64'h3_0000, slice_b);
  longint unsigned offered;
  longint unsigned taken;
  int id;

  // Calibrate the lookup's offer to slice A from its presentation, and the fence's step there
  void'(pt_map(PT_SV48, root, region, pa_base, 1, PTE_LEAF_RWX, cycle));
  check_map(0, SIDE_D, va_l, ACC_LOAD, PRIV_S, 0, pa_base + (va_l - region), `DZ_SIZE_2M, 0, {
            name, ": calibration walk"});
  fs_log_clear();
  fs_log_on = 1'b1;
  translate(looker, SIDE_I, va_l + 64'h20, ACC_FETCH, PRIV_S, 0, id);
  fs_log_on = 1'b0;
  fs_port_offer(slice_a, port, reqs[id].present_cycle, offered, taken);
  check(offered != 0, {name, ": calibration lookup offered to its slice"});
  if (offered != 0) offer_delay = int'(offered - reqs[id].present_cycle);
  fs_step_delay(fencer, fence_make(`DZ_FENCE_SFENCE, va_p, 0, 1, asid, 0, 0, 0), slice_a, name,
                step_delay);
  $display("[%0d] %s: lookup offered to slice %0d %0d cycles after presentation", cycle, name,
           slice_a, offer_delay);

  for (int step = -span; step <= span && attempts < limit; step++) begin
    longint unsigned pa_old;
    longint unsigned pa_new;
    longint unsigned leaf;
    longint unsigned fence_at;
    longint unsigned request_at;
    longint unsigned mark;
    longint unsigned done_cycle;
    longint unsigned pages[$];
    longint unsigned pas[$];
    int early = -1;
    int fid;
    int actual;
    string at;
    attempts++;
    region = va_base + 64'h20_0000 * attempts;
    pa_old = pa_base + 64'h40_0000 * attempts;
    pa_new = pa_old + 64'h20_0000;
    va_l   = page_in_slice(region + 64'h5000, slice_a);
    va_p   = page_in_slice(region + 64'h3_0000, slice_b);
    leaf   = pt_map(PT_SV48, root, region, pa_old, 1, PTE_LEAF_RWX, cycle);

    // Put the old superpage in slice A, or start a walk of the page that reads the old leaf
    if (warm)
      check_map(0, SIDE_D, va_l, ACC_LOAD, PRIV_S, 0, pa_old + (va_l - region), `DZ_SIZE_2M, 0, {
                name, ": warm walk"});
    fs_log_clear();
    fs_log_on = 1'b1;
    if (merge) begin
      int read_slice;
      int index;
      issue(0, SIDE_D, va_l + 64'h10, ACC_LOAD, PRIV_S, 0, early);
      precise_wait_read(leaf, reqs[early].accept_cycle, 2000, read_slice, index);
      check(index >= 0, $sformatf("%s, offset %0d: the first walk read its leaf", name, step));
    end

    // Remap the superpage, then present the fence and the lookup
    u_agent.edit_at(cycle, leaf, pt_make_pte(pa_new, PTE_LEAF_RWX));
    tick();
    fence_at   = cycle + longint'(span + 8);
    request_at = longint'(fence_at) + longint'(step_delay + step - offer_delay + delta);
    if (request_at <= cycle) request_at = cycle + 1;
    fs_present_pair(fencer, fence_make(`DZ_FENCE_SFENCE, va_p, 0, 1, asid, 0, 0, 0), fence_at,
                    looker, SIDE_I, va_l + 64'h28, request_at, fid, id);
    wait_req(id);
    if (early >= 0) wait_req(early);
    wait_fence(fid);
    tick(2);
    fs_log_on = 1'b0;
    done_cycle = fences[fid].done_cycle;
    mark = fs_first(fs_marks[slice_a], fences[fid].accept_cycle);
    fs_port_offer(slice_a, port, reqs[id].present_cycle, offered, taken);
    check(mark != 0 && offered != 0, $sformatf(
          "%s, offset %0d: the probe saw the step (%0d) and the lookup's offer (%0d)",
          name,
          step,
          mark,
          offered
          ));
    if (mark == 0 || offered == 0) begin
      wait_idle();
      continue;
    end
    actual = int'(offered) - int'(mark);
    $display(
        "[%0d] %s, offset %0d: fence accepted %0d, step %0d, lookup presented %0d, offered %0d, taken %0d, answered %0d, done %0d",
        cycle, name, step, fences[fid].accept_cycle, mark, reqs[id].present_cycle, offered, taken,
        reqs[id].rsp_cycle, done_cycle);
    if (actual != step && attempts < limit) begin
      delta += step - actual;
      step--;
    end
    covered[actual] = 1'b1;
    if (taken != 0 && fs_is_mark(slice_a, taken)) shared++;
    at = $sformatf("%s, lookup offered to slice %0d %0d cycles from the step", name, slice_a,
                   actual);
    check(mem_last_edit(leaf, fences[fid].accept_cycle) < fences[fid].accept_cycle, {
          at, ": the superpage was remapped before the fence"});
    fs_check_dones(at);

    // Answers: the old page only before done
    fs_answer_rule(id, done_cycle, pa_old + (va_l - region), pa_new + (va_l - region), `DZ_SIZE_2M,
                   at);
    if (reqs[id].answered && reqs[id].ppn == (pa_old + (va_l - region)) >> 12) old_answers++;
    if (early >= 0)
      fs_answer_rule(early, done_cycle, pa_old + (va_l - region), pa_new + (va_l - region),
                     `DZ_SIZE_2M, {at, ": first walk"});

    // Requests presented after done get the new mapping everywhere
    pages = '{va_l, va_p};
    pas   = '{pa_new + (va_l - region), pa_new + (va_p - region)};
    fs_expect_everywhere(pages, pas, `DZ_SIZE_2M, PRIV_S, 0, at);
    wait_idle();
  end

  for (int offset = -span; offset <= span; offset++) if (!covered.exists(offset)) missing++;
  check(missing == 0, $sformatf(
        "%s: lookup offered at every offset from %0d to %0d of the step, %0d missing",
        name,
        -span,
        span,
        missing
        ));
  $display(
      "[%0d] %s: %0d offsets in %0d scenarios, %0d answered with the old page before done, %0d lookups taken in the step cycle",
      cycle, name, covered.num(), attempts, old_answers, shared);
endtask

task automatic test_fence_step_same_cycle_lookup();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 7;
  int span = 8;
  if (!fs_need_slices("fence_step_same_cycle_lookup")) return;
  void'($value$plusargs("step_span=%d", span));
  fs_begin("fence_step_same_cycle_lookup", 20, 1'b1);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  fs_lookup_sweep("fence_step_same_cycle_lookup", 1'b1, 1'b0, asid, root, span, 20,
                  64'h0000_0011_0000_0000, 64'h0000_0044_0000_0000);
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

task automatic test_fence_step_miss_same_cycle();
  longint unsigned root = pt_new_root(PT_SV48);
  int asid = 8;
  int span = 6;
  if (!fs_need_slices("fence_step_miss_same_cycle")) return;
  void'($value$plusargs("step_span=%d", span));
  fs_begin("fence_step_miss_same_cycle", 40, 1'b1);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, ctx_make(pt_atp(PT_SV48, root, asid), 0, 0));
  fs_lookup_sweep("fence_step_miss_same_cycle alone", 1'b0, 1'b0, asid, root, span, 40,
                  64'h0000_0012_0000_0000, 64'h0000_0048_0000_0000);
  fs_lookup_sweep("fence_step_miss_same_cycle merged", 1'b0, 1'b1, asid, root, span, 40,
                  64'h0000_0013_0000_0000, 64'h0000_004c_0000_0000);
  axi_log_on = 1'b0;
  bfm_defaults();
endtask

// HFENCE.VVMA of one page of a splintered 2 MiB guest page with hits running in every slice

int fs_splinter_ids[$];

task automatic fs_splinter_load(int core, longint unsigned va, longint unsigned parts[$]);
  int id;
  foreach (parts[i]) begin
    issue(core, SIDE_I, va + parts[i], ACC_FETCH, PRIV_U, 1, id);
    fs_splinter_ids.push_back(id);
    tick(3);
  end
endtask

task automatic test_fence_step_hvvma_splinter();
  guest_t g;
  longint unsigned va = 64'h0000_0000_7000_0000;
  longint unsigned gpa[2];
  longint unsigned pa[2];
  longint unsigned parts[MAX_CORES][$];
  int per_core = 12;
  int fencer = NUM_CORES - 1;
  int cur = 0;
  if (HYP_EN == 0) begin
    check(1'b0, "fence_step_hvvma_splinter needs a build with two-stage translation");
    return;
  end
  if (!fs_need_slices("fence_step_hvvma_splinter")) return;
  fs_begin("fence_step_hvvma_splinter", 20, 1'b0);
  g = guest_new(PT_SV48, PT_SV48X4, 4, 9);
  gpa[0] = 64'h0000_0001_2000_0000;
  gpa[1] = 64'h0000_0001_2400_0000;
  pa[0] = 64'h0000_0009_0000_0000;
  pa[1] = 64'h0000_0009_4000_0000;

  // Back both guest pages by 4 KiB G-stage pages, so every V=1 entry of the leaf is splintered
  for (int k = 0; k < 512; k++)
    for (int m = 0; m < 2; m++)
      void'(pt_map(
          g.gmode, g.groot, gpa[m] + 64'h1000 * k, pa[m] + 64'h1000 * k, 0, PTE_GSTAGE, cycle
      ));
  void'(pt_map_guest(g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa[0], 1, PTE_LEAF_URWX, cycle));
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, guest_ctx(g));

  // Give each core parts of the leaf in every slice, away from the fenced pages
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; parts[c].size() < per_core && k < 60; k++) begin
      longint unsigned part = 64'h1000 * (16 + c * 60 + k);
      if (slice_of(va + part) == parts[c].size() % NUM_SLICES) parts[c].push_back(part);
    end
    check(parts[c].size() == per_core, $sformatf(
          "fence_step_hvvma_splinter: %0d parts picked for core %0d", parts[c].size(), c));
  end

  for (int round = 0; round < NUM_SLICES; round++) begin
    int ids[$];
    int load_ids[$];
    int warm_ids[$];
    int fid;
    int id;
    int old_before = 0;
    int after_done = 0;
    int next = 1 - cur;
    longint unsigned fenced = 64'h1000 * (1 + round);
    longint unsigned done_cycle;
    longint unsigned pages[$];
    longint unsigned pas[$];
    string at = $sformatf("fence_step_hvvma_splinter round %0d", round);
    while (slice_of(va + fenced) != round) fenced += 64'h1000;

    // Cache every core's parts in the L2 from the D sides
    for (int c = 0; c < NUM_CORES; c++)
    foreach (parts[c][i]) begin
      issue(c, SIDE_D, va + parts[c][i], ACC_LOAD, PRIV_U, 1, id);
      warm_ids.push_back(id);
    end
    foreach (warm_ids[i]) wait_req(warm_ids[i]);
    foreach (warm_ids[i])
    expect_ok(warm_ids[i], pa[cur] + (reqs[warm_ids[i]].va - va), `DZ_SIZE_4K, 0, {at, ": warm walk"
              });

    // Move the VS leaf, then fence one page of slice round while the I sides read their parts
    void'(pt_map_guest(
        g.vsmode, g.vsroot, g.gmode, g.groot, va, gpa[next], 1, PTE_LEAF_URWX, cycle
    ));
    fs_log_clear();
    fs_log_on = 1'b1;
    fs_splinter_ids.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      fork
        automatic int core = c;
        fs_splinter_load(core, va, parts[core]);
      join_none
    end
    tick(12);
    fid = fence_push(fencer, fence_make(`DZ_FENCE_HVVMA, va + fenced, 0, 1, g.asid, 0, g.vmid, 0));
    wait fork;
    load_ids = fs_splinter_ids;
    foreach (load_ids[i]) wait_req(load_ids[i]);
    wait_fence(fid);
    tick(2);
    fs_log_on  = 1'b0;
    done_cycle = fences[fid].done_cycle;

    // Hits of the load must reach every slice around its step
    for (int s = 0; s < NUM_SLICES; s++) begin
      longint unsigned mark = fs_first(fs_marks[s], fences[fid].accept_cycle);
      int near = 0;
      foreach (fs_offers[s][i])
      if (fs_offers[s][i].port % 2 == SIDE_I && fs_offers[s][i].at + 2 >= mark &&
        fs_offers[s][i].at <= mark + 2)
        near++;
      check(mark != 0 && near > 0, $sformatf(
            "%s: the load offered requests to slice %0d within two cycles of its step at %0d (%0d offers)",
            at,
            s,
            mark,
            near
            ));
    end
    fs_check_dones(at);

    // No answer from done on is old
    foreach (load_ids[i]) begin
      int rid = load_ids[i];
      longint unsigned offset = (reqs[rid].va - va) & ~64'hfff;
      fs_answer_rule(rid, done_cycle, pa[cur] + offset, pa[next] + offset, `DZ_SIZE_4K, at);
      if (reqs[rid].rsp_cycle >= done_cycle) after_done++;
      else if (reqs[rid].ppn == (pa[cur] + offset) >> 12) old_before++;
    end
    $display(
        "[%0d] %s: %0d hits of the load, %0d old answers before done, %0d answers from done on",
        cycle, at, load_ids.size(), old_before, after_done);
    for (int s = 0; s < NUM_SLICES; s++)
    $display(
        "[%0d] %s: slice %0d took %0d requests in its step cycle", cycle, at, s, fs_shared_steps(s)
    );

    // The slice the page hashes to reads its set in the step, so it takes no request beside it
    check(fs_shared_steps(round) == 0, $sformatf(
          "%s: slice %0d, which the fenced page hashes to, took no request in its step cycle (%0d)",
          at,
          round,
          fs_shared_steps(
              round
          )
          ));

    // After done every part is new on both sides of the next core, which keeps the I side of each
    // core free of its own parts for the next round
    for (int c = 0; c < NUM_CORES; c++)
    foreach (parts[c][i]) begin
      issue((c + 1) % NUM_CORES, SIDE_I, va + parts[c][i] + 64'h40, ACC_FETCH, PRIV_U, 1, id);
      ids.push_back(id);
      issue((c + 1) % NUM_CORES, SIDE_D, va + parts[c][i] + 64'h48, ACC_LOAD, PRIV_U, 1, id);
      ids.push_back(id);
    end
    foreach (ids[i]) wait_req(ids[i]);
    foreach (ids[i])
    expect_ok(ids[i], pa[next] + (reqs[ids[i]].va - va), `DZ_SIZE_4K, 0, {at, ": part after done"});
    pages = '{va + fenced, va + 64'h1f_f000, va};
    pas   = '{pa[next] + fenced, pa[next] + 64'h1f_f000, pa[next]};
    fs_expect_everywhere(pages, pas, `DZ_SIZE_4K, PRIV_U, 1, at);
    wait_idle();
    cur = next;
  end
  axi_log_on = 1'b0;
  bfm_defaults();
endtask
