// Holding register probe tests, included in tb_top

// Miss slots of a side, and the L2-hit bound under load from presentation
localparam int HOLD_SLOTS = 4;
localparam int HOLD_BOUND = 14;

// One address space of a test
typedef struct {
  bit virt;
  pt_mode_e mode;
  longint unsigned root;
  guest_t guest;
  ctx_t ctx;
} hold_space_t;

// One port's four walks and its fifth request
typedef struct {
  int core;
  int side;
  int warm_core;
  int warm_side;
  longint unsigned miss_va[HOLD_SLOTS];
  longint unsigned miss_pa[HOLD_SLOTS];
  longint unsigned miss_leaf[HOLD_SLOTS];
  int miss_id[HOLD_SLOTS];
  longint unsigned fifth_va;
  longint unsigned fifth_pa;
  longint unsigned fifth_leaf;
  int fifth_id;
} hold_port_t;

// Settings, and the cursors that give every run pages no earlier run has touched
int hold_latency = 300;
int hold_span = 10;
longint unsigned hold_cursor = 64'h0000_0000_6000_0000;
longint unsigned hold_pa_cursor = 64'h0000_0006_0000_0000;
longint unsigned hold_gpa_cursor = 64'h0000_0001_0000_0000;

// Ready watch of one port. A request counts as outstanding from the edge after its acceptance up
// to the cycle before its response.
bit hold_watch_on = 1'b0;
int hold_watch_core = 0;
int hold_watch_side = SIDE_D;
int hold_watch_open = 0;
int hold_watch_full_cycles = 0;
int hold_watch_full_ready = 0;
int hold_watch_low_cycles = 0;
longint unsigned hold_watch_first_bad = 0;

always @(posedge clk) begin
  if (hold_watch_on && !rst) begin
    bit ready;
    bit valid;
    bit answer;
    int open;
    ready = hold_watch_side == SIDE_D ? s_dreq_ready[hold_watch_core] :
        s_ireq_ready[hold_watch_core];
    valid = hold_watch_side == SIDE_D ? s_dreq_valid[hold_watch_core] :
        s_ireq_valid[hold_watch_core];
    answer = hold_watch_side == SIDE_D ? m_drsp_valid[hold_watch_core] :
        m_irsp_valid[hold_watch_core];
    open = hold_watch_open - int'(answer);
    if (open > HOLD_SLOTS) begin
      hold_watch_full_cycles++;
      if (ready) begin
        hold_watch_full_ready++;
        if (hold_watch_first_bad == 0) hold_watch_first_bad = cycle;
      end
    end else if (!ready) begin
      hold_watch_low_cycles++;
    end
    hold_watch_open += int'(valid && ready) - int'(answer);
  end
end

// Responses that carry the tag of a request outstanding at the last reset
bit hold_stale_on = 1'b0;
bit hold_stale_tag[MAX_CORES][2][MAX_TAGS];
int hold_stale_seen = 0;

always @(posedge clk) begin
  if (hold_stale_on && !rst) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (m_irsp_valid[c] && hold_stale_tag[c][SIDE_I][m_irsp_tag[c*TAG_W+:TAG_W]]) begin
        hold_stale_seen++;
        $display("[%0d] probe_reset: core %0d I side answers tag %0d from before reset", cycle, c,
                 m_irsp_tag[c*TAG_W+:TAG_W]);
      end
      if (m_drsp_valid[c] && hold_stale_tag[c][SIDE_D][m_drsp_tag[c*TAG_W+:TAG_W]]) begin
        hold_stale_seen++;
        $display("[%0d] probe_reset: core %0d D side answers tag %0d from before reset", cycle, c,
                 m_drsp_tag[c*TAG_W+:TAG_W]);
      end
    end
  end
end

function automatic int hold_access(int side);
  return side == SIDE_I ? ACC_FETCH : ACC_LOAD;
endfunction

// Next 4 KiB page in a slice, each in a 16-page block of its own
function automatic longint unsigned hold_page(int slice);
  longint unsigned base = hold_cursor;
  hold_cursor += 64'h1_0000;
  for (int k = 0; k < 4; k++)
  if (slice_of(base + 64'h1000 * k) == slice % NUM_SLICES) return base + 64'h1000 * k;
  return base;
endfunction

function automatic longint unsigned hold_new_pa();
  longint unsigned pa = hold_pa_cursor;
  hold_pa_cursor += 64'h1000;
  return pa;
endfunction

function automatic hold_space_t hold_space_v0(pt_mode_e mode, int asid);
  hold_space_t sp;
  sp.virt = 1'b0;
  sp.mode = mode;
  sp.root = pt_new_root(mode);
  sp.ctx  = ctx_make(pt_atp(mode, sp.root, asid), 0, 0);
  return sp;
endfunction

function automatic hold_space_t hold_space_v1(pt_mode_e vsmode, pt_mode_e gmode, int asid,
                                              int vmid);
  hold_space_t sp;
  sp.virt  = 1'b1;
  sp.mode  = vsmode;
  sp.root  = 0;
  sp.guest = guest_new(vsmode, gmode, asid, vmid);
  sp.ctx   = guest_ctx(sp.guest);
  return sp;
endfunction

// Map a 4 KiB page, through a guest-physical page of its own at V=1; return the host address of
// the leaf PTE that a walk reads for it
function automatic longint unsigned hold_map(hold_space_t sp, longint unsigned va,
                                             longint unsigned pa);
  longint unsigned gpa;
  if (!sp.virt) return pt_map(sp.mode, sp.root, va, pa, 0, PTE_LEAF_RWX, cycle);
  gpa = hold_gpa_cursor;
  hold_gpa_cursor += 64'h1000;
  return pt_gpa_to_pa(
      sp.guest.gmode,
      sp.guest.groot,
      guest_map(
          sp.guest, va, gpa, 0, PTE_LEAF_RWX, pa, 0, PTE_GSTAGE)
  );
endfunction

// A port of another core warms a port's fifth page into the L2, or the other side at one core
function automatic hold_port_t hold_port_new(int core, int side);
  hold_port_t port;
  port.core = core;
  port.side = side;
  port.warm_core = NUM_CORES > 1 ? (core + 1) % NUM_CORES : core;
  port.warm_side = NUM_CORES > 1 ? side : 1 - side;
  port.fifth_id = -1;
  for (int k = 0; k < HOLD_SLOTS; k++) port.miss_id[k] = -1;
  return port;
endfunction

task automatic hold_slow();
  precise_memory(hold_latency, 1'b0);
endtask

task automatic hold_fast();
  precise_memory(20, 1'b0);
endtask

// Give every core ASID domain 0, so that a page warmed by one core hits the L2 for another
task automatic hold_share_domains(string name);
  bit error;
  int fid;
  for (int c = 0; c < NUM_CORES; c++) begin
    u_apb.write(12'(`DZ_REG_DOMAIN_BASE + 4 * c), 32'h0, 4'hf, error);
    check(!error, $sformatf("%s: DOMAIN of core %0d written", name, c));
  end
  do_fence(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 1), fid);
  if (HYP_EN != 0) do_fence(0, fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 1, 0, 1), fid);
endtask

task automatic hold_begin(string name, int latency);
  hold_latency = latency;
  void'($value$plusargs("probe_latency=%d", hold_latency));
  void'($value$plusargs("probe_span=%d", hold_span));
  $display("[%0d] %s: %0d cores, %0d slices, slow walks read at %0d cycles, sweep span %0d", cycle,
           name, NUM_CORES, NUM_SLICES, hold_latency, hold_span);
  hold_share_domains(name);
  hold_fast();
  precise_log_start();
endtask

task automatic hold_set_ctx_all(ctx_t ctx);
  for (int c = 0; c < NUM_CORES; c++) ctx_push(c, ctx);
  for (int c = 0; c < NUM_CORES; c++) drain_queue(c);
endtask

// Map each port's four miss pages and its fifth page, and warm the fifth pages into the L2 from
// their warming ports when asked
task automatic hold_prepare(hold_space_t sp, ref hold_port_t ports[$], input bit warm,
                            input string name);
  int ids[$];
  int id;
  foreach (ports[p]) begin
    for (int k = 0; k < HOLD_SLOTS; k++) begin
      ports[p].miss_va[k]   = hold_page(k + p);
      ports[p].miss_pa[k]   = hold_new_pa();
      ports[p].miss_leaf[k] = hold_map(sp, ports[p].miss_va[k], ports[p].miss_pa[k]);
    end
    ports[p].fifth_va   = hold_page(p);
    ports[p].fifth_pa   = hold_new_pa();
    ports[p].fifth_leaf = hold_map(sp, ports[p].fifth_va, ports[p].fifth_pa);
  end
  if (!warm) return;
  foreach (ports[p]) begin
    issue(ports[p].warm_core, ports[p].warm_side, ports[p].fifth_va + 64'h40, hold_access(
          ports[p].warm_side), PRIV_S, sp.virt, id);
    ids.push_back(id);
  end
  foreach (ids[p]) begin
    wait_req(ids[p]);
    expect_ok(ids[p], ports[p].fifth_pa, `DZ_SIZE_4K, 0, $sformatf(
              "%s: core %0d side %0d warms the fifth page of core %0d side %0d",
              name,
              ports[p].warm_core,
              ports[p].warm_side,
              ports[p].core,
              ports[p].side
              ));
  end
endtask

// Present every port's four misses, and wait until each is accepted and has had time for its L2
// lookup, two cycles for each miss that its slice takes in turn, so that a fifth request meets
// walks and not a queue of lookups
task automatic hold_issue_misses(hold_space_t sp, ref hold_port_t ports[$]);
  bit waiting = 1'b1;
  int settle = 8 + 2 * (HOLD_SLOTS * ports.size() + NUM_SLICES - 1) / NUM_SLICES;
  int id;
  foreach (ports[p])
    for (int k = 0; k < HOLD_SLOTS; k++) begin
      issue(ports[p].core, ports[p].side, ports[p].miss_va[k] + 64'h8 * k, hold_access(ports[p].side
            ), PRIV_S, sp.virt, id);
      ports[p].miss_id[k] = id;
    end
  while (waiting) begin
    tick();
    waiting = 1'b0;
    foreach (ports[p])
    for (int k = 0; k < HOLD_SLOTS; k++) if (!reqs[ports[p].miss_id[k]].accepted) waiting = 1'b1;
  end
  tick(settle);
endtask

// Present every port's fifth request in one cycle
task automatic hold_issue_fifths(hold_space_t sp, ref hold_port_t ports[$]);
  int id;
  foreach (ports[p]) begin
    issue(ports[p].core, ports[p].side, ports[p].fifth_va + 64'h10, hold_access(ports[p].side),
          PRIV_S, sp.virt, id);
    ports[p].fifth_id = id;
  end
endtask

// Misses of a port outstanding in the cycle a request was accepted
function automatic int hold_open_at(hold_port_t port, longint unsigned at);
  int open = 0;
  for (int k = 0; k < HOLD_SLOTS; k++) begin
    int id = port.miss_id[k];
    if (reqs.exists(
            id
        ) && reqs[id].accepted && reqs[id].accept_cycle < at &&
            (!reqs[id].answered || reqs[id].rsp_cycle > at))
      open++;
  end
  return open;
endfunction

// First response of a port's four misses, or 0
function automatic longint unsigned hold_first_answer(hold_port_t port);
  longint unsigned first = 0;
  for (int k = 0; k < HOLD_SLOTS; k++) begin
    int id = port.miss_id[k];
    if (reqs.exists(id) && reqs[id].answered && (first == 0 || reqs[id].rsp_cycle < first))
      first = reqs[id].rsp_cycle;
  end
  return first;
endfunction

// First read of a PTE word started at or after a cycle: its start and R beat, or 0
function automatic void hold_leaf_read(longint unsigned addr, longint unsigned from,
                                       output longint unsigned start, output longint unsigned beat);
  start = 0;
  beat  = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (!axi_log[s][i].atomic && axi_log[s][i].addr == addr && axi_log[s][i].start_cycle >= from &&
        (start == 0 || axi_log[s][i].start_cycle < start)) begin
    start = axi_log[s][i].start_cycle;
    beat  = axi_log[s][i].end_cycle;
  end
endfunction

// Check a fifth request that must hit the L2 behind four walks
function automatic void hold_check_hit(hold_port_t port, string name, ref int worst);
  int id = port.fifth_id;
  int open;
  int reads;
  string what = $sformatf("%s: core %0d side %0d", name, port.core, port.side);
  if (!reqs.exists(id) || !reqs[id].answered) return;
  expect_ok(id, port.fifth_pa, `DZ_SIZE_4K, 0, {what, ", fifth request"});
  expect_model(id, {what, ", fifth request (model)"});
  open  = hold_open_at(port, reqs[id].accept_cycle);
  reads = precise_reads_of(port.fifth_leaf, reqs[id].accept_cycle, reqs[id].rsp_cycle);
  check(open == HOLD_SLOTS, $sformatf(
        "%s: four misses outstanding when the fifth request was accepted (%0d)", what, open));
  check(reads == 0, $sformatf(
        "%s: fifth request answered from the L2 without reading its leaf (%0d reads)", what, reads
        ));
  $display(
      "[%0d] %s: fifth request presented %0d, accepted %0d, answered %0d, %0d cycles from presentation, %0d misses outstanding at its answer",
      cycle, what, reqs[id].present_cycle, reqs[id].accept_cycle, reqs[id].rsp_cycle,
      present_latency(id), hold_open_at(port, reqs[id].rsp_cycle));
  if (present_latency(id) > worst) worst = present_latency(id);
endfunction

// Wait for a port's misses and check that each was walked and translated
task automatic hold_check_misses(hold_port_t port, string name);
  string what = $sformatf("%s: core %0d side %0d", name, port.core, port.side);
  for (int k = 0; k < HOLD_SLOTS; k++) begin
    int id = port.miss_id[k];
    int reads;
    wait_req(id, 200000);
    if (!reqs.exists(id) || !reqs[id].answered) continue;
    expect_ok(id, port.miss_pa[k], `DZ_SIZE_4K, 0, $sformatf("%s, miss %0d", what, k));
    expect_model(id, $sformatf("%s, miss %0d (model)", what, k));
    reads = precise_reads_of(port.miss_leaf[k], reqs[id].accept_cycle, reqs[id].rsp_cycle);
    check(reads > 0 && latency(id) >= hold_latency, $sformatf(
          "%s, miss %0d: walked (%0d leaf reads, %0d cycles)", what, k, reads, latency(id)));
  end
endtask

// Four slow walks on each port, then a fifth request to a page the L2 holds on every port at once
task automatic hold_behind_walks(hold_space_t sp, ref hold_port_t ports[$], input string name);
  int worst = 0;
  hold_prepare(sp, ports, 1'b1, name);
  hold_slow();
  hold_issue_misses(sp, ports);
  hold_issue_fifths(sp, ports);
  foreach (ports[p]) wait_req(ports[p].fifth_id, 200000);
  foreach (ports[p]) hold_check_hit(ports[p], name, worst);
  foreach (ports[p]) hold_check_misses(ports[p], name);
  hold_fast();
  measure({name, "_fifth_latency_max"}, worst, HOLD_BOUND, "cycles");
endtask

// An L2 hit behind four walks on one D side
task automatic test_probe_hit_behind_walks();
  hold_space_t sp;
  hold_port_t  ports[$];
  hold_begin("probe_hit_behind_walks", 300);
  sp = hold_space_v0(PT_SV48, 16'h51);
  hold_set_ctx_all(sp.ctx);
  ports.push_back(hold_port_new(0, SIDE_D));
  hold_behind_walks(sp, ports, "probe_hit_behind_walks");
endtask

// The same at V=1, over Sv48x4 and over Sv57x4
task automatic test_probe_two_stage();
  pt_mode_e vsmodes[2] = '{PT_SV48, PT_SV57};
  pt_mode_e gmodes[2] = '{PT_SV48X4, PT_SV57X4};
  string names[2] = '{"probe_two_stage_sv48x4", "probe_two_stage_sv57x4"};
  hold_begin("probe_two_stage", 200);
  check(HYP_EN != 0, "probe_two_stage needs a build with two-stage translation");
  if (HYP_EN == 0) return;
  for (int m = 0; m < 2; m++) begin
    hold_space_t sp = hold_space_v1(vsmodes[m], gmodes[m], 16'h61 + m, 14'h21 + m);
    hold_port_t ports[$];
    $display("[%0d] probe_two_stage: %s", cycle, names[m]);
    hold_set_ctx_all(sp.ctx);
    ports.push_back(hold_port_new(0, SIDE_D));
    hold_behind_walks(sp, ports, names[m]);
    wait_idle();
  end
endtask

// Every port at once
task automatic test_probe_all_ports();
  hold_space_t sp;
  hold_port_t  ports[$];
  hold_begin("probe_all_ports", 300);
  sp = hold_space_v0(PT_SV48, 16'h57);
  hold_set_ctx_all(sp.ctx);
  for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++) ports.push_back(hold_port_new(c, side));
  hold_behind_walks(sp, ports, "probe_all_ports");
endtask

// Start the ready watch of one port with nothing outstanding on it
task automatic hold_watch_start(int core, int side);
  hold_watch_core = core;
  hold_watch_side = side;
  hold_watch_open = 0;
  hold_watch_full_cycles = 0;
  hold_watch_full_ready = 0;
  hold_watch_low_cycles = 0;
  hold_watch_first_bad = 0;
  hold_watch_on = 1'b1;
endtask

// Answers of a port to requests accepted from a cycle on that were not L1 hits
function automatic int hold_miss_answers(int core, int side, longint unsigned from);
  int count = 0;
  foreach (reqs[i])
  if (reqs[i].core == core && reqs[i].side == side && reqs[i].answered && latency(
          i
      ) > 1 && reqs[i].accept_cycle >= from)
    count++;
  return count;
endfunction

// Miss answers of a port whose response falls in a window of cycles
function automatic int hold_answers_between(int core, int side, longint unsigned first,
                                            longint unsigned last);
  int count = 0;
  foreach (reqs[i])
  if (reqs[i].core == core && reqs[i].side == side && reqs[i].answered && latency(
          i
      ) > 1 && reqs[i].rsp_cycle >= first && reqs[i].rsp_cycle <= last)
    count++;
  return count;
endfunction

// A fifth request that misses the L2 waits for a slot and walks, and the side accepts its L1 hits
// only once the holding register is free
task automatic test_probe_miss_then_walk();
  hold_space_t sp;
  hold_port_t ports[$];
  hold_port_t port;
  longint unsigned hit_va;
  longint unsigned hit_pa;
  longint unsigned read_start;
  longint unsigned read_beat;
  longint unsigned slot_free;
  int hits[$];
  longint unsigned watch_from;
  int hits_early = 0;
  int miss_answers = 0;
  int id;
  int fifth;
  string name = "probe_miss_then_walk";
  hold_begin(name, 300);
  sp = hold_space_v0(PT_SV48, 16'h52);
  hold_set_ctx_all(sp.ctx);
  ports.push_back(hold_port_new(0, SIDE_D));
  hold_prepare(sp, ports, 1'b0, name);

  // Put the page of the hits into the side's own L1
  hit_va = hold_page(1);
  hit_pa = hold_new_pa();
  void'(hold_map(sp, hit_va, hit_pa));
  translate(0, SIDE_D, hit_va, ACC_LOAD, PRIV_S, 0, id);
  expect_ok(id, hit_pa, `DZ_SIZE_4K, 0, {name, ": the hit page walked"});

  // Fill the slots and the holding register, then queue hits behind the fifth request
  hold_slow();
  hold_watch_start(0, SIDE_D);
  watch_from = cycle;
  hold_issue_misses(sp, ports);
  hold_issue_fifths(sp, ports);
  fifth = ports[0].fifth_id;
  for (int n = 0; n < 40; n++) begin
    issue(0, SIDE_D, hit_va + 64'h8 * n, ACC_LOAD, PRIV_S, 0, id);
    hits.push_back(id);
  end
  wait_req(fifth, 200000);
  foreach (hits[i]) wait_req(hits[i], 200000);
  hold_check_misses(ports[0], name);
  wait_idle();
  hold_watch_on = 1'b0;
  port = ports[0];

  // The fifth request walks once a slot frees, as an ordinary miss
  if (reqs[fifth].answered) begin
    expect_ok(fifth, port.fifth_pa, `DZ_SIZE_4K, 0, {name, ": fifth request"});
    expect_model(fifth, {name, ": fifth request (model)"});
    hold_leaf_read(port.fifth_leaf, reqs[fifth].accept_cycle, read_start, read_beat);
    slot_free = hold_first_answer(port);
    check(hold_open_at(port, reqs[fifth].accept_cycle) == HOLD_SLOTS, $sformatf(
          "%s: four misses outstanding when the fifth request was accepted", name));
    check(read_start != 0 && read_beat != 0 && reqs[fifth].rsp_cycle > read_beat, $sformatf(
          "%s: fifth request answered at %0d after its leaf read (address %0d, data %0d)",
          name,
          reqs[fifth].rsp_cycle,
          read_start,
          read_beat
          ));
    check(latency(fifth) >= hold_latency, $sformatf(
          "%s: fifth request answered no earlier than a read of memory takes (%0d cycles, reads take %0d)",
          name,
          latency(
              fifth
          ),
          hold_latency
          ));
    check(slot_free != 0 && read_start > slot_free, $sformatf(
          "%s: the fifth request's walk began at %0d, after the first slot freed at %0d",
          name,
          read_start,
          slot_free
          ));
    $display(
        "[%0d] %s: fifth request accepted %0d, first slot free %0d, leaf read %0d to %0d, answered %0d",
        cycle, name, reqs[fifth].accept_cycle, slot_free, read_start, read_beat,
        reqs[fifth].rsp_cycle);
  end

  // Count the misses the side answered while watched, each of which may hold ready low a cycle
  miss_answers = hold_miss_answers(0, SIDE_D, watch_from);

  // Hits are L1 hits, taken only while the holding register is free
  foreach (hits[i]) begin
    if (!reqs[hits[i]].answered) continue;
    expect_ok(hits[i], hit_pa, `DZ_SIZE_4K, 0, $sformatf("%s: hit %0d", name, i));
    check(latency(hits[i]) == 1, $sformatf(
          "%s: hit %0d answered %0d cycles after acceptance", name, i, latency(hits[i])));
    if (reqs[fifth].answered && reqs[hits[i]].accept_cycle < reqs[fifth].rsp_cycle) hits_early++;
  end
  $display(
      "[%0d] %s: holding register full for %0d cycles, ready high in %0d of them (first %0d), ready low in %0d other cycles for %0d miss answers, %0d of %0d hits accepted before the fifth request's answer",
      cycle, name, hold_watch_full_cycles, hold_watch_full_ready, hold_watch_first_bad,
      hold_watch_low_cycles, miss_answers, hits_early, hits.size());
  check(hold_watch_full_cycles > 0, {name, ": the side held four misses and a fifth"});
  check(hold_watch_full_ready == 0, $sformatf(
        "%s: ready low while four misses and a fifth are outstanding (%0d cycles high, first %0d)",
        name,
        hold_watch_full_ready,
        hold_watch_first_bad
        ));
  check(hold_watch_low_cycles <= miss_answers, $sformatf(
        "%s: ready low with at most four misses outstanding only while answering a miss (%0d cycles for %0d answers)",
        name,
        hold_watch_low_cycles,
        miss_answers
        ));
  check(
      hits_early > 0, $sformatf(
      "%s: hits accepted while the fifth request walked (%0d of %0d)", name, hits_early, hits.size()
      ));
  hold_fast();
endtask

// One run of the fence test: four walks, then after a delay the fifth request to a page the L2
// holds, and a single-page SFENCE.VMA of that page at an offset from it, after the second agent
// remaps it. Each outcome is counted in counts: old page, new page, within the bound.
task automatic hold_fenced_run(hold_space_t sp, int asid, int offset, int delay, string at,
                               ref int counts[3]);
  hold_port_t ports[$];
  hold_port_t port;
  longint unsigned pa_new;
  int fencer = NUM_CORES > 1 ? 1 : 0;
  int first = offset - 1 < 0 ? offset - 1 : 0;
  int last = offset > 0 ? offset : 0;
  int fid = -1;
  int fifth = -1;
  int after;
  int actual;
  bit old_seen;
  ports.push_back(hold_port_new(0, SIDE_D));
  hold_prepare(sp, ports, 1'b1, at);
  port   = ports[0];
  pa_new = hold_new_pa();
  hold_slow();
  hold_issue_misses(sp, ports);
  tick(delay);

  // Present the fifth request at 0, the fence at the offset and the remap a cycle before it
  for (int t = first; t <= last; t++) begin
    if (t == offset - 1) u_agent.edit_at(cycle, port.fifth_leaf, pt_make_pte(pa_new, PTE_LEAF_RWX));
    if (t == offset)
      fid = fence_push(fencer, fence_make(`DZ_FENCE_SFENCE, port.fifth_va, 0, 1, asid, 0, 0, 0));
    if (t == 0) begin
      issue(0, SIDE_D, port.fifth_va + 64'h10, ACC_LOAD, PRIV_S, 0, fifth);
      ports[0].fifth_id = fifth;
    end
    if (t < last) tick();
  end
  port = ports[0];

  // Send a request of the page right after done, while the walks may still hold the slots
  wait_fence(fid);
  issue(0, SIDE_D, port.fifth_va + 64'h20, ACC_LOAD, PRIV_S, 0, after);
  wait_req(fifth, 200000);
  wait_req(after, 200000);
  actual = int'(fences[fid].present_cycle) - int'(reqs[fifth].present_cycle);
  check(actual == offset, $sformatf(
        "%s: fence presented %0d cycles from the fifth request", at, actual));

  // Check the answers against the fence
  old_seen = reqs[fifth].answered && reqs[fifth].ppn == port.fifth_pa >> 12;
  if (reqs[fifth].rsp_cycle >= fences[fid].done_cycle || !old_seen)
    expect_ok(fifth, pa_new, `DZ_SIZE_4K, 0, {at, ": fifth request after done, or not the old page"
              });
  if (old_seen) counts[0]++;
  else counts[1]++;
  if (present_latency(fifth) <= HOLD_BOUND) counts[2]++;
  expect_ok(after, pa_new, `DZ_SIZE_4K, 0, {at, ": core 0 right after done"});
  $display(
      "[%0d] %s: fifth presented %0d, answered %0d (%0d cycles) with the %s page, first walk answered %0d, fence accepted %0d, done %0d, request after done answered %0d",
      cycle, at, reqs[fifth].present_cycle, reqs[fifth].rsp_cycle, present_latency(fifth),
      old_seen ? "old" : "new", hold_first_answer(port), fences[fid].accept_cycle,
      fences[fid].done_cycle, reqs[after].rsp_cycle);
  hold_check_misses(port, at);
  hold_fast();

  // After done every port that can hold the page must see the new one
  check_map(0, SIDE_I, port.fifth_va + 64'h28, ACC_FETCH, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
            at, ": core 0 I side after done"});
  check_map(0, SIDE_D, port.fifth_va + 64'h30, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
            at, ": core 0 D side after done"});
  check_map(port.warm_core, port.warm_side, port.fifth_va + 64'h38, hold_access(port.warm_side),
            PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {at, ": warming port after done"});
  if (fencer != 0)
    check_map(fencer, SIDE_D, port.fifth_va + 64'h48, ACC_LOAD, PRIV_S, 0, pa_new, `DZ_SIZE_4K, 0, {
              at, ": issuing core after done"});
  wait_idle();
endtask

// A single-page SFENCE.VMA of the fifth request's page presented at each offset from the fifth
// request, first well before the walks end, then with the fifth request timed so that its answer
// meets the walks' answers at the L1
task automatic test_probe_fenced();
  hold_space_t sp;
  hold_port_t ports[$];
  int asid = 16'h53;
  int counts[3] = '{0, 0, 0};
  int meet_counts[3] = '{0, 0, 0};
  int walk_time;
  int delay;
  string name = "probe_fenced";
  hold_begin(name, 100);
  sp = hold_space_v0(PT_SV48, asid);
  hold_set_ctx_all(sp.ctx);
  for (int offset = -hold_span; offset <= hold_span; offset++)
    hold_fenced_run(sp, asid, offset, 0, $sformatf(
                    "%s, fence %0d cycles from the fifth request", name, offset), counts);
  $display(
      "[%0d] %s: %0d offsets, fifth request answered with the old page at %0d, the new page at %0d, within %0d cycles at %0d",
      cycle, name, 2 * hold_span + 1, counts[0], counts[1], HOLD_BOUND, counts[2]);

  // Time the first walk answer from the point where the fifth request would be presented
  ports.push_back(hold_port_new(0, SIDE_D));
  hold_prepare(sp, ports, 1'b0, name);
  hold_slow();
  hold_issue_misses(sp, ports);
  walk_time = int'(cycle);
  hold_check_misses(ports[0], {name, ", calibration"});
  walk_time = int'(hold_first_answer(ports[0])) - walk_time;
  hold_fast();
  wait_idle();
  $display("[%0d] %s: first walk answered %0d cycles after the fifth request would be presented",
           cycle, name, walk_time);

  // Present the fifth request so that an L2 hit would return as the walks answer
  for (int shift = -4; shift <= 4; shift += 2)
    for (int offset = -2; offset <= 4; offset += 2) begin
      delay = walk_time - HOLD_BOUND / 2 + shift;
      if (delay < 0) delay = 0;
      hold_fenced_run(sp, asid, offset, delay, $sformatf(
                      "%s, fifth request %0d cycles before the first walk answer, fence %0d from it",
                      name,
                      walk_time - delay,
                      offset
                      ), meet_counts);
    end
  $display(
      "[%0d] %s: beside the walk answers, fifth request answered with the old page at %0d, the new page at %0d, within %0d cycles at %0d",
      cycle, name, meet_counts[0], meet_counts[1], HOLD_BOUND, meet_counts[2]);
endtask

// A new satp, with a new ASID and other tables, right after the fifth request
task automatic test_probe_ctx_switch();
  hold_space_t sp;
  string name = "probe_ctx_switch";
  hold_begin(name, 100);
  sp = hold_space_v0(PT_SV48, 16'h54);
  hold_set_ctx_all(sp.ctx);
  for (int gap = 0; gap <= hold_span; gap++) begin
    hold_port_t ports[$];
    hold_port_t port;
    hold_space_t other = hold_space_v0(PT_SV48, 16'h70 + gap);
    longint unsigned pa_other = hold_new_pa();
    longint unsigned switched;
    int fifth;
    string at = $sformatf("%s, update %0d cycles after the fifth request", name, gap);
    ports.push_back(hold_port_new(0, SIDE_D));
    hold_prepare(sp, ports, 1'b1, at);
    port = ports[0];
    void'(hold_map(other, port.fifth_va, pa_other));
    hold_slow();
    hold_issue_misses(sp, ports);
    hold_issue_fifths(sp, ports);
    fifth = ports[0].fifth_id;
    port  = ports[0];
    tick(gap);
    ctx_push(0, other.ctx);
    drain_queue(0);
    switched = ctx_accept_log[0][ctx_accept_log[0].size()-1];

    // The fifth request completes under its own context
    wait_req(fifth, 200000);
    expect_ok(fifth, port.fifth_pa, `DZ_SIZE_4K, 0, {at, ": fifth request in its own context"});
    expect_model(fifth, {at, ": fifth request (model)"});
    $display(
        "[%0d] %s: fifth accepted %0d, update accepted %0d, fifth answered %0d (%0d cycles from presentation)",
        cycle, at, reqs[fifth].accept_cycle, switched, reqs[fifth].rsp_cycle, present_latency(fifth
        ));

    // The new context sees its own tables, on the same side and on the other
    check_map(0, SIDE_D, port.fifth_va + 64'h20, ACC_LOAD, PRIV_S, 0, pa_other, `DZ_SIZE_4K, 0, {
              at, ": D side in the new context"});
    check_map(0, SIDE_I, port.fifth_va + 64'h28, ACC_FETCH, PRIV_S, 0, pa_other, `DZ_SIZE_4K, 0, {
              at, ": I side in the new context"});
    hold_check_misses(port, at);
    hold_fast();

    // And the old context its own again
    set_ctx(0, sp.ctx);
    check_map(0, SIDE_D, port.fifth_va + 64'h30, ACC_LOAD, PRIV_S, 0, port.fifth_pa, `DZ_SIZE_4K, 0,
              {at, ": D side back in the old context"});
    wait_idle();
  end
endtask

// A reset at each cycle while the fifth request's probe can be in flight
task automatic test_probe_reset();
  hold_space_t sp;
  string name = "probe_reset";
  int stale_total = 0;
  int fifth_open = 0;
  hold_begin(name, 300);
  sp = hold_space_v0(PT_SV48, 16'h55);
  hold_set_ctx_all(sp.ctx);
  for (int offset = 0; offset <= hold_span + 6; offset++) begin
    hold_port_t ports[$];
    hold_port_t port;
    longint unsigned reset_at;
    longint unsigned release_cycle;
    int tag_saved[MAX_CORES][2];
    int first_ids[2];
    int stale = 0;
    int ids[$];
    int id;
    string at = $sformatf("%s, reset %0d cycles after the fifth request", name, offset);
    ports.push_back(hold_port_new(0, SIDE_D));
    hold_prepare(sp, ports, 1'b1, at);
    hold_slow();
    hold_issue_misses(sp, ports);
    hold_issue_fifths(sp, ports);
    port = ports[0];
    tick(offset);

    // Note the tags outstanding at reset, whose answers must never come
    for (int c = 0; c < MAX_CORES; c++)
    for (int s = 0; s < 2; s++) for (int t = 0; t < MAX_TAGS; t++) hold_stale_tag[c][s][t] = 1'b0;
    foreach (reqs[i])
    if (!reqs[i].answered) begin
      hold_stale_tag[reqs[i].core][reqs[i].side][reqs[i].tag] = 1'b1;
      stale++;
    end
    rst_cmd = 1'b1;
    tick();
    reset_at = cycle;
    if (reqs[port.fifth_id].answered) begin
      $display("[%0d] %s: fifth request answered at %0d, before reset", cycle, at,
               reqs[port.fifth_id].rsp_cycle);
    end else begin
      fifth_open++;
    end
    tick(2);

    // Keep the tags moving on, so that an answer from before reset cannot meet a new request
    for (int c = 0; c < MAX_CORES; c++)
    for (int s = 0; s < 2; s++) tag_saved[c][s] = tag_next[c][s];
    bfm_flush();
    for (int c = 0; c < MAX_CORES; c++)
    for (int s = 0; s < 2; s++) tag_next[c][s] = tag_saved[c][s];
    hold_stale_on = 1'b1;
    hold_fast();

    // Present a request on each side of core 0 in the first cycle after reset
    first_ids[SIDE_D] = req_push(0, SIDE_D, port.fifth_va + 64'h18, ACC_LOAD, PRIV_S, 0);
    first_ids[SIDE_I] = req_push(0, SIDE_I, port.fifth_va + 64'h18, ACC_FETCH, PRIV_S, 0);
    rst_cmd = 1'b0;
    release_cycle = cycle;
    tick(2);
    for (int s = 0; s < 2; s++) begin
      wait_req(first_ids[s]);
      check(reqs[first_ids[s]].accepted && reqs[first_ids[s]].accept_cycle == release_cycle + 1,
            $sformatf(
            "%s: side %0d request taken in the first cycle after reset (accepted %0d at %0d, reset released at %0d)",
            at,
            s,
            reqs[first_ids[s]].accepted,
            reqs[first_ids[s]].accept_cycle,
            release_cycle
            ));
      expect_identity(first_ids[s], $sformatf("%s: side %0d request in satp Bare after reset", at, s
                      ));
      check(present_latency(first_ids[s]) == 1, $sformatf(
            "%s: side %0d Bare request answered %0d cycles from presentation",
            at,
            s,
            present_latency(
                first_ids[s]
            )
            ));
    end
    $display("[%0d] %s: reset from %0d to %0d with %0d requests outstanding", cycle, at, reset_at,
             release_cycle, stale);

    // Check that traffic after reset translates the pages of before it
    hold_share_domains(at);
    hold_set_ctx_all(sp.ctx);
    issue(0, SIDE_D, port.fifth_va + 64'h20, ACC_LOAD, PRIV_S, 0, id);
    ids.push_back(id);
    for (int k = 0; k < HOLD_SLOTS; k++) begin
      issue(0, SIDE_D, port.miss_va[k] + 64'h20, ACC_LOAD, PRIV_S, 0, id);
      ids.push_back(id);
    end
    issue(port.warm_core, port.warm_side, port.fifth_va + 64'h28, hold_access(port.warm_side),
          PRIV_S, 0, id);
    ids.push_back(id);
    foreach (ids[i]) wait_req(ids[i]);
    foreach (ids[i]) begin
      longint unsigned pa = i == 0 || i == HOLD_SLOTS + 1 ? port.fifth_pa : port.miss_pa[i-1];
      expect_ok(ids[i], pa, `DZ_SIZE_4K, 0, $sformatf("%s: request %0d after reset", at, i));
      expect_model(ids[i], $sformatf("%s: request %0d after reset (model)", at, i));
    end
    wait_idle();
    tick(hold_latency + 50);
    hold_stale_on = 1'b0;
    stale_total += hold_stale_seen;
    check(hold_stale_seen == 0, $sformatf(
          "%s: %0d answers with tags from before reset", at, hold_stale_seen));
    hold_stale_seen = 0;
  end
  $display(
      "[%0d] %s: %0d resets, %0d with the fifth request outstanding, %0d answers from before reset",
      cycle, name, hold_span + 7, fifth_open, stale_total);
  check(fifth_open > 0, $sformatf("%s: a reset met the fifth request outstanding", name));
endtask

// A slot frees while the fifth request waits for its probe's answer: an L1 hit and an L1 miss
// presented behind it must be accepted without waiting for that answer
task automatic test_probe_ready_slot_free();
  hold_space_t sp;
  hold_port_t ports[$];
  longint unsigned hit_va;
  longint unsigned hit_pa;
  int walk_time;
  int met = 0;
  int id;
  string name = "probe_ready_slot_free";
  hold_begin(name, 100);
  sp = hold_space_v0(PT_SV48, 16'h56);
  hold_set_ctx_all(sp.ctx);
  hit_va = hold_page(1);
  hit_pa = hold_new_pa();
  void'(hold_map(sp, hit_va, hit_pa));

  // Time the first walk answer from the point where the fifth request would be presented, the
  // second time with the walk caches as the runs find them
  for (int round = 0; round < 2; round++) begin
    ports.delete();
    ports.push_back(hold_port_new(0, SIDE_D));
    hold_prepare(sp, ports, 1'b1, name);
    hold_slow();
    hold_issue_misses(sp, ports);
    walk_time = int'(cycle);
    hold_check_misses(ports[0], {name, ", calibration"});
    walk_time = int'(hold_first_answer(ports[0])) - walk_time;
    hold_fast();
    wait_idle();
  end
  $display("[%0d] %s: first walk answered %0d cycles after the fifth request would be presented",
           cycle, name, walk_time);

  // Present the fifth request, a hit and a miss at each lead on the first walk answer
  for (int lead = 0; lead <= HOLD_BOUND; lead++) begin
    hold_port_t run[$];
    hold_port_t port;
    longint unsigned miss_va = hold_page(2);
    longint unsigned miss_pa = hold_new_pa();
    longint unsigned watch_from;
    longint unsigned freed;
    int delay = walk_time - lead < 0 ? 0 : walk_time - lead;
    int fifth;
    int hit;
    int miss;
    int answers;
    string at = $sformatf("%s, fifth request %0d cycles before the first walk answer", name, lead);
    run.push_back(hold_port_new(0, SIDE_D));
    hold_prepare(sp, run, 1'b1, at);
    port = run[0];

    // Put the hit page in the side's L1 and the miss page in the L2
    void'(hold_map(sp, miss_va, miss_pa));
    translate(0, SIDE_D, hit_va + 64'h8, ACC_LOAD, PRIV_S, 0, id);
    expect_ok(id, hit_pa, `DZ_SIZE_4K, 0, {at, ": hit page"});
    translate(port.warm_core, port.warm_side, miss_va, hold_access(port.warm_side), PRIV_S, 0, id);
    expect_ok(id, miss_pa, `DZ_SIZE_4K, 0, {at, ": miss page warmed"});

    hold_slow();
    hold_watch_start(0, SIDE_D);
    watch_from = cycle;
    hold_issue_misses(sp, run);
    tick(delay);
    hold_issue_fifths(sp, run);
    fifth = run[0].fifth_id;
    port  = run[0];
    issue(0, SIDE_D, hit_va + 64'h10, ACC_LOAD, PRIV_S, 0, hit);
    issue(0, SIDE_D, miss_va + 64'h18, ACC_LOAD, PRIV_S, 0, miss);
    wait_req(fifth, 200000);
    wait_req(hit, 200000);
    wait_req(miss, 200000);
    hold_check_misses(port, at);
    wait_idle();
    hold_watch_on = 1'b0;
    hold_fast();

    // Check the answers, then the ready rule of the interface specification
    expect_ok(fifth, port.fifth_pa, `DZ_SIZE_4K, 0, {at, ": fifth request"});
    expect_model(fifth, {at, ": fifth request (model)"});
    expect_ok(hit, hit_pa, `DZ_SIZE_4K, 0, {at, ": hit"});
    check(latency(hit) == 1, $sformatf(
          "%s: hit answered %0d cycles after acceptance", at, latency(hit)));
    expect_ok(miss, miss_pa, `DZ_SIZE_4K, 0, {at, ": miss behind the hit"});
    expect_model(miss, {at, ": miss behind the hit (model)"});
    answers = hold_miss_answers(0, SIDE_D, watch_from);
    freed   = hold_first_answer(port);
    $display(
        "[%0d] %s: fifth presented %0d, answered %0d, first slot free %0d, hit accepted %0d, miss accepted %0d and answered %0d, ready low in %0d cycles with at most four misses outstanding for %0d miss answers",
        cycle, at, reqs[fifth].present_cycle, reqs[fifth].rsp_cycle, freed, reqs[hit].accept_cycle,
        reqs[miss].accept_cycle, reqs[miss].rsp_cycle, hold_watch_low_cycles, answers);
    check(hold_watch_full_ready == 0, $sformatf(
          "%s: ready low while four misses and a fifth are outstanding (%0d cycles high, first %0d)",
          at,
          hold_watch_full_ready,
          hold_watch_first_bad
          ));
    check(hold_watch_low_cycles <= answers, $sformatf(
          "%s: ready low with at most four misses outstanding only while answering a miss (%0d cycles for %0d answers)",
          at,
          hold_watch_low_cycles,
          answers
          ));
    // Once a slot is free the side has four misses outstanding, so ready may be low only in the
    // cycles in which it answers a miss, and the other walks can answer right after the first
    if (reqs[fifth].accept_cycle < freed && reqs[fifth].rsp_cycle >= freed + 4) begin
      met++;
      check(reqs[hit].accept_cycle <= freed + hold_answers_between(
            0, SIDE_D, freed + 1, reqs[hit].accept_cycle) + 1, $sformatf(
            "%s: hit accepted at %0d, after the slot's answer at %0d, later than the miss answers in between allow",
            at,
            reqs[hit].accept_cycle,
            freed
            ));
      check(reqs[miss].accept_cycle <= reqs[hit].accept_cycle + 1 + hold_answers_between(
            0, SIDE_D, reqs[hit].accept_cycle + 1, reqs[miss].accept_cycle) + 1, $sformatf(
            "%s: miss accepted at %0d, after the hit at %0d, later than the miss answers in between allow",
            at,
            reqs[miss].accept_cycle,
            reqs[hit].accept_cycle
            ));
    end
  end
  $display("[%0d] %s: a slot freed while the fifth request waited at %0d of %0d leads", cycle,
           name, met, HOLD_BOUND + 1);
  check(met > 0, $sformatf(
        "%s: a slot freed while the fifth request waited for its answer at %0d leads", name, met));
endtask
