// Resets in mid-traffic, included in tb_top

// Probe slots of a core: V=0 on the I and D sides, then V=1 on the I and D sides
localparam int PROBE_SLOTS = 4;
localparam int PROBE_ASID = 9;
localparam int PROBE_VMID = 9;

// What must be outstanding when reset is asserted
localparam int TRIGGER_UPDATE = 0;
localparam int TRIGGER_FENCE = 1;
localparam int TRIGGER_WALK = 2;

// Register offsets of the interface specification, section Configuration registers
localparam logic [11:0] SPEC_REG_VERSION = 12'h004;
localparam logic [11:0] SPEC_REG_CTRL = 12'h010;
localparam logic [11:0] SPEC_REG_DOMAIN = 12'h020;
localparam logic [11:0] SPEC_REG_COUNTER = 12'h100;
localparam int SPEC_COUNTER_FENCES = 5;

// Inputs presented while reset is held: I request, D request, context, fence, APB write, drain
// acknowledge
localparam int REFUSED_KINDS = 6;

typedef struct {
  longint unsigned va;
  longint unsigned pa;
  longint unsigned leaf;
  int priv;
  int access;
  bit virt;
} reset_probe_t;

reset_probe_t reset_probes[MAX_CORES][PROBE_SLOTS];
ctx_t reset_probe_ctx;

// Memory transfers outstanding, by slice and AXI ID
bit reset_reads_open[MAX_SLICES][1<<`DZ_AXI_ID_W];
bit reset_updates_open[MAX_SLICES][1<<`DZ_AXI_ID_W];

// Reset watch
bit reset_watch = 1'b0;
bit reset_watch_before = 1'b0;
int reset_cycles_watched = 0;
int reset_cycles_held = 0;
int reset_first_cycles = 0;
int reset_refused[REFUSED_KINDS];

// First-cycle APB transfer
logic [31:0] reset_apb_data;
bit reset_apb_error;
bit reset_apb_done;

always @(posedge clk) begin
  // Track reads and AtomicCompares from their handshakes
  if (rst) begin
    for (int s = 0; s < MAX_SLICES; s++)
    for (int i = 0; i < (1 << `DZ_AXI_ID_W); i++) begin
      reset_reads_open[s][i]   = 1'b0;
      reset_updates_open[s][i] = 1'b0;
    end
  end else begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (m_axi_rvalid[s] && m_axi_rready[s])
        reset_reads_open[s][m_axi_rid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]] = 1'b0;
      if (m_axi_bvalid[s] && m_axi_bready[s])
        reset_updates_open[s][m_axi_bid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]] = 1'b0;
      if (m_axi_arvalid[s] && m_axi_arready[s])
        reset_reads_open[s][m_axi_arid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]] = 1'b1;
      if (m_axi_awvalid[s] && m_axi_awready[s])
        reset_updates_open[s][m_axi_awid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]] = 1'b1;
    end
  end

  // Check every reset cycle, the first included: no ready or valid output high
  if (reset_watch && rst) begin
    reset_cycles_watched++;
    check(
        s_ireq_ready == 0 && s_dreq_ready == 0 && s_ctx_ready == 0 && s_fence_ready == 0 &&
            m_irsp_valid == 0 && m_drsp_valid == 0 && s_fence_done == 0 && m_drain_req == 0 &&
            m_axi_arvalid == 0 && m_axi_awvalid == 0 && m_axi_wvalid == 0 && m_axi_rready == 0 &&
            m_axi_bready == 0 && !s_apb_pready,
        $sformatf(
        "reset cycle %0d: outputs quiet (ireq_ready %b dreq_ready %b ctx_ready %b fence_ready %b irsp_valid %b drsp_valid %b fence_done %b drain_req %b arvalid %b awvalid %b wvalid %b rready %b bready %b pready %b)",
        cycle,
        s_ireq_ready,
        s_dreq_ready,
        s_ctx_ready,
        s_fence_ready,
        m_irsp_valid,
        m_drsp_valid,
        s_fence_done,
        m_drain_req,
        m_axi_arvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_rready,
        m_axi_bready,
        s_apb_pready
        ));
    if (s_ireq_valid != 0) reset_refused[0]++;
    if (s_dreq_valid != 0) reset_refused[1]++;
    if (s_ctx_valid != 0) reset_refused[2]++;
    if (s_fence_valid != 0) reset_refused[3]++;
    if (s_apb_psel && s_apb_penable && s_apb_pwrite) reset_refused[4]++;
    if (m_drain_ack != 0) reset_refused[5]++;
  end

  // Check the first cycle after reset: every channel ready
  if (reset_watch && !rst && reset_watch_before) begin
    reset_first_cycles++;
    check(
        &s_ireq_ready && &s_dreq_ready && &s_ctx_ready && &s_fence_ready && s_apb_pready &&
              &m_axi_rready && &m_axi_bready,
        $sformatf(
        "first cycle %0d after reset: every channel ready (ireq %b dreq %b ctx %b fence %b pready %b rready %b bready %b)",
        cycle,
        s_ireq_ready,
        s_dreq_ready,
        s_ctx_ready,
        s_fence_ready,
        s_apb_pready,
        m_axi_rready,
        m_axi_bready
        ));
  end
  reset_watch_before = rst;
end

// Drain requests since the last reset, each checked against the fences accepted before it
int reset_fences_since = 0;
int reset_drains_since[MAX_CORES];
int reset_drains_checked = 0;
bit reset_drain_armed = 1'b0;

always @(posedge clk) begin
  if (reset_watch && rst) begin
    reset_drain_armed  = 1'b1;
    reset_fences_since = 0;
    for (int c = 0; c < MAX_CORES; c++) reset_drains_since[c] = 0;
  end else if (reset_watch && reset_drain_armed) begin

    // Match the k-th drain request of a core with the k-th fence accepted at an earlier edge
    for (int c = 0; c < NUM_CORES; c++) begin
      if (m_drain_req[c]) begin
        reset_drains_since[c]++;
        reset_drains_checked++;
        check(reset_drains_since[c] <= reset_fences_since, $sformatf(
              "cycle %0d: drain request %0d to core %0d since reset, after %0d fences accepted since reset",
              cycle,
              reset_drains_since[c],
              c,
              reset_fences_since
              ));
      end
    end
    for (int c = 0; c < NUM_CORES; c++)
    if (s_fence_valid[c] && s_fence_ready[c]) reset_fences_since++;
  end
end

function automatic int reset_open_reads();
  int count = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  for (int i = 0; i < (1 << `DZ_AXI_ID_W); i++) count += reset_reads_open[s][i];
  return count;
endfunction

function automatic int reset_open_updates();
  int count = 0;
  for (int s = 0; s < NUM_SLICES; s++)
  for (int i = 0; i < (1 << `DZ_AXI_ID_W); i++) count += reset_updates_open[s][i];
  return count;
endfunction

function automatic int reset_open_fences();
  int count = 0;
  foreach (fences[i]) if (fences[i].accepted && !fences[i].done) count++;
  return count;
endfunction

function automatic int reset_open_requests();
  int count = 0;
  foreach (reqs[i]) if (reqs[i].accepted && !reqs[i].answered) count++;
  return count;
endfunction

function automatic bit reset_trigger_met(int trigger);
  case (trigger)
    TRIGGER_UPDATE: return reset_open_updates() > 0;
    TRIGGER_FENCE: return reset_open_fences() > 0 && reset_open_reads() > 0;
    default: return reset_open_reads() >= 2;
  endcase
endfunction

// Check that the coming edge completes no R beat, B response or fence
function automatic bit reset_edge_quiet();
  return (m_axi_rvalid & m_axi_rready) == 0 && (m_axi_bvalid & m_axi_bready) == 0 &&
      s_fence_done == 0;
endfunction

// Map every probe page again under new roots with the same ASID and VMID, at new physical pages
function automatic void reset_probes_make(int round);
  pt_mode_e mode = (round % 2 != 0) ? PT_SV39 : PT_SV48;
  longint unsigned root = pt_new_root(mode);
  guest_t g;
  reset_probe_ctx = ctx_make(pt_atp(mode, root, PROBE_ASID), 0, 0);
  if (HYP_EN != 0) begin
    g = guest_new(mode, (round % 2 != 0) ? PT_SV39X4 : PT_SV48X4, PROBE_ASID, PROBE_VMID);
    reset_probe_ctx.vsatp = pt_atp(g.vsmode, g.vsroot, PROBE_ASID);
    reset_probe_ctx.hgatp = pt_atp(g.gmode, g.groot, PROBE_VMID);
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      reset_probe_t probe;
      longint unsigned page = 64'h2_4000_0000 + 64'h4_0000 * c + 64'h1000 * slot;
      longint unsigned bits = PTE_V | PTE_R | PTE_W | PTE_X;
      probe.virt   = slot >= 2;
      probe.priv   = $urandom_range(1) ? PRIV_U : PRIV_S;
      probe.access = (slot % 2 == SIDE_I) ? ACC_FETCH : $urandom_range(3, 1);
      if (probe.priv == PRIV_U) bits |= PTE_U;

      // Leave A or D clear now and then, so that the first walks after reset update them
      if ($urandom_range(3) != 0) bits |= PTE_A;
      if ($urandom_range(1) != 0) bits |= PTE_D;
      probe.va   = page + (longint'($urandom_range(511)) << 3);
      probe.pa   = 64'h50_0000_0000 + 64'h100_0000 * round + 64'h1_0000 * c + 64'h1000 * slot;
      probe.leaf = 0;
      if (!probe.virt) begin
        probe.leaf = pt_map(mode, root, page, probe.pa, 0, bits, cycle);
      end else if (HYP_EN != 0) begin
        longint unsigned gpa = 64'h3_0000_0000 + 64'h10_0000 * c + 64'h1000 * slot;
        probe.leaf = pt_gpa_to_pa(g.gmode, g.groot,
                                  guest_map(g, page, gpa, 0, bits, probe.pa, 0, PTE_GSTAGE));
      end
      reset_probes[c][slot] = probe;
    end
  end
endfunction

function automatic int reset_probe_push(int core, int slot);
  reset_probe_t probe = reset_probes[core][slot];
  return req_push(core, slot % 2, probe.va, probe.access, probe.priv, probe.virt);
endfunction

// Compare a probe's answer with the mapping the test made
function automatic void reset_probe_expect(int core, int slot, int id, string what);
  reset_probe_t probe = reset_probes[core][slot];
  if (probe.virt && HYP_EN == 0) begin
    expect_fault(id, `DZ_FAULT_ACCESS, 0, 0, $sformatf("%s, core %0d slot %0d", what, core, slot));
  end else begin
    expect_ok(id, probe.pa, `DZ_SIZE_4K, 0, $sformatf("%s, core %0d slot %0d", what, core, slot));
  end
endfunction

function automatic bit reset_leaf_read(longint unsigned leaf, longint unsigned after);
  for (int s = 0; s < NUM_SLICES; s++)
  foreach (axi_log[s][i])
  if (!axi_log[s][i].atomic && axi_log[s][i].addr == leaf && axi_log[s][i].start_cycle > after)
    return 1'b1;
  return 1'b0;
endfunction

function automatic fence_t reset_fence(int core);
  case ($urandom_range(
      4
  ))
    0: return fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 1);
    1: return fence_make(`DZ_FENCE_SFENCE, reset_probes[core][1].va, 0, 1, PROBE_ASID, 0, 0, 0);
    2: return fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, PROBE_ASID, 0, 0, 0);
    3: return fence_make(`DZ_FENCE_HVVMA, 0, 1, 0, 0, 1, PROBE_VMID, 0);
    default: return fence_make(`DZ_FENCE_HGVMA, 0, 1, 0, 0, 1, 0, 1);
  endcase
endfunction

// Fence events since reset that a counter read with its setup phase in cycle setup sees. A fence
// counts in the cycle after its acceptance, and fences accepted in one cycle, or while earlier ones
// wait, count one per cycle in the cycles that follow. An event in cycle t is seen from setup t+2.
function automatic longint unsigned reset_fences_counted(longint unsigned release_cycle,
                                                         longint unsigned setup);
  longint unsigned accepted[longint unsigned];
  longint unsigned waiting = 0;
  longint unsigned counted = 0;
  foreach (fences[i])
  if (fences[i].accepted && fences[i].accept_cycle > release_cycle) begin
    if (!accepted.exists(fences[i].accept_cycle)) accepted[fences[i].accept_cycle] = 0;
    accepted[fences[i].accept_cycle]++;
  end

  // Step through the cycles up to the last event the read sees
  for (longint unsigned t = release_cycle + 1; t + 2 <= setup; t++) begin
    if (waiting > 0) begin
      counted++;
      waiting--;
    end
    if (accepted.exists(t)) waiting += accepted[t];
  end
  return counted;
endfunction

// Check that each done pulse after a reset follows one drain acknowledge of every core per fence
task automatic reset_check_drains(longint unsigned release_cycle);
  longint unsigned done_cycles[$];
  string drains = "";
  for (int c = 0; c < NUM_CORES; c++) drains = {drains, $sformatf(" %0d", reset_drains_since[c])};
  $display("[%0d] reset_first_cycle: %0d fences accepted since reset, drain requests by core:%s",
           cycle, reset_fences_since, drains);
  foreach (fences[i])
    if (fences[i].accepted && fences[i].done && fences[i].accept_cycle > release_cycle)
      done_cycles.push_back(fences[i].done_cycle);
  done_cycles.sort();
  foreach (done_cycles[j]) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      int acks = 0;
      foreach (drain_ack_log[c][k]) if (drain_ack_log[c][k] <= done_cycles[j]) acks++;
      check(acks >= j + 1, $sformatf(
            "done pulse %0d after reset at %0d: core %0d has acknowledged %0d drains, expected %0d",
            j + 1,
            done_cycles[j],
            c,
            acks,
            j + 1
            ));
    end
  end
endtask

// One reset in mid-traffic, then every kind of access in the first cycles after it
task automatic reset_round(int round, int requests, space_t spaces[$], ref int outstanding_seen[4],
                           ref int total_refreshed);
  int at_request = next_req_id + requests * NUM_CORES;
  int trigger = round % 3;
  int length = round == 0 ? 1 : $urandom_range(6, 2);
  int waited = 0;
  int open_requests;
  int open_fences;
  int open_reads;
  int open_updates;
  int bare_ids[MAX_CORES][2];
  int probe_ids[MAX_CORES][PROBE_SLOTS];
  int refresh_ids[MAX_CORES][PROBE_SLOTS];
  int refreshed = 0;
  int fence_ids[$];
  int apb_kind = round % 4;
  int apb_core = $urandom_range(NUM_CORES - 1);
  int domain_written = (apb_core + 3) % 8;
  logic [11:0] apb_address;
  longint unsigned release_cycle;
  longint unsigned fences_after;
  longint unsigned counter_setup;
  logic [31:0] data;
  bit error;
  string trigger_name = "PTE reads";
  string apb_name = "VERSION read";
  if (trigger == TRIGGER_UPDATE && SVADU_EN == 0) trigger = TRIGGER_WALK;
  if (trigger == TRIGGER_UPDATE) trigger_name = "an AtomicCompare";
  if (trigger == TRIGGER_FENCE) trigger_name = "a fence";
  if (apb_kind == 0) apb_name = "DOMAIN read";
  if (apb_kind == 1) apb_name = "DOMAIN write";
  if (apb_kind == 2) apb_name = "CTRL read";

  // Run traffic, with the registers away from their reset values
  while (next_req_id < at_request && cores_running > 0) tick();
  for (int c = 0; c < NUM_CORES; c++) begin
    u_apb.write(SPEC_REG_DOMAIN + 12'(4 * c), 32'((c + 1 + round % 7) % 8), 4'h1, error);
    check(!error, "reset_first_cycle: DOMAIN write before reset accepted");
  end
  u_apb.write(SPEC_REG_CTRL, 32'h0, 4'h1, error);
  check(!error, "reset_first_cycle: CTRL write before reset accepted");

  // Return to a falling edge, because an APB transfer ends on a rising one
  tick();

  // Translate the probes again under their old mapping, so that the TLBs hold it at reset. Hold
  // the traffic until every side has tags for them, so that they follow their context update
  // with nothing between, and switch each core back to its space after them.
  traffic_hold = 1'b1;
  for (int c = 0; c < NUM_CORES; c++)
    for (int side = 0; side < 2; side++) while (tag_count - tags_in_use(c, side) < 3) tick();
  for (int c = 0; c < NUM_CORES; c++) begin
    ctx_push(c, reset_probe_ctx);
    for (int slot = 0; slot < PROBE_SLOTS; slot++) refresh_ids[c][slot] = reset_probe_push(c, slot);
    ctx_push(c, spaces[core_space[c]].ctx);
  end
  traffic_hold = 1'b0;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      int id = refresh_ids[c][slot];
      wait_req(id);
      reset_probe_expect(c, slot, id, $sformatf("reset %0d: probe before reset", round));
      if (reqs.exists(id) && reqs[id].answered) refreshed++;
    end
  end
  $display("[%0d] reset_first_cycle: reset %0d, %0d probes translated again before it", cycle,
           round, refreshed);
  total_refreshed += refreshed;

  // Assert reset while the trigger's transfer is outstanding, at an edge that completes no R beat,
  // B response or fence
  while (!(reset_trigger_met(
      trigger
  ) && reset_edge_quiet()) && waited < 4000 && cores_running > 0) begin
    tick();
    waited++;
  end
  reset_cycles_held += length;
  reset_stimulus = 1'b1;
  rst_cmd = 1'b1;
  tick();

  // Count the work outstanding at the edge where reset rose. A handshake at that edge still
  // completes, and the next edge discards the rest.
  open_requests = reset_open_requests();
  open_fences = reset_open_fences();
  open_reads = reset_open_reads();
  open_updates = reset_open_updates();
  $display(
      "[%0d] reset_first_cycle: reset %0d for %0d cycles, waited %0d cycles for %s, with %0d requests, %0d fences, %0d PTE reads and %0d AtomicCompares outstanding",
      cycle, round, length, waited, trigger_name, open_requests, open_fences, open_reads,
      open_updates);
  check(open_requests > 0, $sformatf("reset %0d: requests outstanding at reset", round));
  check(reset_trigger_met(trigger), $sformatf(
        "reset %0d: %s outstanding at reset (%0d fences, %0d PTE reads, %0d AtomicCompares)",
        round,
        trigger_name,
        open_fences,
        open_reads,
        open_updates
        ));
  if (open_requests > 0) outstanding_seen[0]++;
  if (open_reads > 0) outstanding_seen[1]++;
  if (open_fences > 0) outstanding_seen[2]++;
  if (open_updates > 0) outstanding_seen[3]++;

  // Map the probe pages again under new roots, so that a translation kept over reset is seen
  reset_probes_make(round + 1);
  tick(length - 1);

  // Queue the accesses of the first cycles: context and requests under the reset context, then
  // V=0 and V=1 probes that must walk
  bfm_flush();
  reset_count++;
  resets_done++;
  for (int s = 0; s < NUM_SLICES; s++) axi_log[s].delete();
  axi_log_on = 1'b1;
  for (int c = 0; c < NUM_CORES; c++) begin
    space_t  sp = spaces[core_space[c]];
    region_t region = sp.pool[POOL_WIDE][$urandom_range(sp.pool[POOL_WIDE].size()-1)];

    // Present the first request of each side with the context update. Use the V bit of the
    // space the core ran before reset, which translates their address.
    ctx_with_req[c] = 1'b1;
    ctx_push(c, reset_probe_ctx);
    bare_ids[c][0] = req_push(c, SIDE_I, region_address(region), ACC_FETCH, PRIV_S, sp.virt);
    bare_ids[c][1] = req_push(c, SIDE_D, region_address(region), ACC_LOAD, PRIV_U, sp.virt);
    for (int slot = 0; slot < PROBE_SLOTS; slot++) probe_ids[c][slot] = reset_probe_push(c, slot);
    foreach (core_q[c][i]) core_q[c][i].gap = 0;
    if (NUM_CORES == 1 || c == 0 || (c != NUM_CORES - 1 && $urandom_range(1)))
      fence_ids.push_back(fence_push(c, reset_fence(c)));
  end

  // Queue the first-cycle APB transfer
  apb_address = apb_kind == 0 || apb_kind == 1 ? SPEC_REG_DOMAIN + 12'(4 * apb_core) :
      apb_kind == 2 ? SPEC_REG_CTRL : SPEC_REG_VERSION;
  reset_apb_done = 1'b0;
  fork
    begin
      if (apb_kind == 1) u_apb.write(apb_address, 32'(domain_written), 4'h1, reset_apb_error);
      else u_apb.read(apb_address, reset_apb_data, reset_apb_error);
      reset_apb_done = 1'b1;
    end
  join_none
  release_cycle = cycle;
  rst_cmd = 1'b0;
  tick();
  reset_stimulus = 1'b0;
  tick(4);
  for (int c = 0; c < NUM_CORES; c++) ctx_with_req[c] = 1'b0;

  // Check what was accepted in the first cycles
  for (int c = 0; c < NUM_CORES; c++) begin
    check(ctx_accept_log[c].size() > 0 && ctx_accept_log[c][0] == release_cycle + 1, $sformatf(
          "reset %0d: core %0d context update taken in the first cycle after reset", round, c));
    for (int side = 0; side < 2; side++)
    check(
        reqs[bare_ids[c][side]].accepted &&
                reqs[bare_ids[c][side]].accept_cycle == release_cycle + 1,
        $sformatf(
        "reset %0d: core %0d side %0d request taken in the first cycle after reset (accepted %0d at %0d)",
        round,
        c,
        side,
        reqs[bare_ids[c][side]].accepted,
        reqs[bare_ids[c][side]].accept_cycle
        ));
    for (int slot = 0; slot < PROBE_SLOTS; slot++)
    check(
        reqs[probe_ids[c][slot]].accepted &&
                reqs[probe_ids[c][slot]].accept_cycle == release_cycle + 2 + slot / 2,
        $sformatf(
        "reset %0d: core %0d probe %0d taken in cycle %0d after reset (accepted %0d at %0d)",
        round,
        c,
        slot,
        2 + slot / 2,
        reqs[probe_ids[c][slot]].accepted,
        reqs[probe_ids[c][slot]].accept_cycle
        ));
  end
  foreach (fence_ids[i])
    check(fences[fence_ids[i]].accepted && fences[fence_ids[i]].accept_cycle == release_cycle + 1,
          $sformatf(
          "reset %0d: fence of core %0d taken in the first cycle after reset (accepted %0d at %0d)",
          round,
          fences[fence_ids[i]].core,
          fences[fence_ids[i]].accepted,
          fences[fence_ids[i]].accept_cycle
          ));
  wait (reset_apb_done);
  check(u_apb.setup_cycle == release_cycle + 1 && u_apb.access_cycle == release_cycle + 2,
        $sformatf(
        "reset %0d: APB transfer with its setup phase in the first cycle after reset and no wait state (setup %0d, access %0d, release %0d)",
        round,
        u_apb.setup_cycle,
        u_apb.access_cycle,
        release_cycle
        ));

  // Check the first-cycle APB transfer against the reset values of the interface specification
  check(!reset_apb_error, $sformatf("reset %0d: first-cycle APB transfer without error", round));
  case (apb_kind)
    0:
    check(reset_apb_data[2:0] == 3'(apb_core), $sformatf(
          "reset %0d: DOMAIN[%0d] read in the first cycle is %0d, expected its reset value %0d",
          round,
          apb_core,
          reset_apb_data[2:0],
          apb_core
          ));
    1:
    apb_expect(apb_address, 32'(domain_written), 32'h7, 1'b0,
               "reset_first_cycle: DOMAIN written in the first cycle");
    2:
    check(reset_apb_data[1:0] == 2'b01, $sformatf(
          "reset %0d: CTRL read in the first cycle is %h, expected reset value 0x1",
          round,
          reset_apb_data
          ));
    default:
    check(reset_apb_data == 32'h0001_0000, $sformatf(
          "reset %0d: VERSION read in the first cycle is %h", round, reset_apb_data));
  endcase

  // Check the other registers: reset values, and a fence counter that restarted from zero
  for (int c = 0; c < NUM_CORES; c++)
    if (!(apb_kind == 1 && c == apb_core))
      apb_expect(SPEC_REG_DOMAIN + 12'(4 * c), 32'(c), 32'h7, 1'b0,
                 "reset_first_cycle: DOMAIN reset value");
  apb_expect(SPEC_REG_CTRL, 32'h1, 32'h3, 1'b0, "reset_first_cycle: CTRL reset value");
  u_apb.read(SPEC_REG_COUNTER + 12'(8 * SPEC_COUNTER_FENCES), data, error);
  begin
    string accepts = "";
    longint unsigned expected = reset_fences_counted(release_cycle, u_apb.setup_cycle);
    foreach (fences[i])
    if (fences[i].accepted && fences[i].accept_cycle > release_cycle &&
          fences[i].accept_cycle <= u_apb.setup_cycle)
      accepts = {accepts, $sformatf(" %0d", fences[i].accept_cycle)};
    fences_after  = expected;
    counter_setup = u_apb.setup_cycle;
    check(!error && data == expected, $sformatf(
          "reset %0d: fence counter %0d read with its setup phase in cycle %0d, expected %0d (fences accepted since reset in cycles%s)",
          round,
          data,
          u_apb.setup_cycle,
          expected,
          accepts
          ));
  end

  // Wait for the first-cycle work and check each answer
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int side = 0; side < 2; side++) begin
      int id = bare_ids[c][side];
      wait_req(id);
      expect_ok(
          id, reqs[id].va & ~64'hfff, `DZ_SIZE_4K, 0, $sformatf(
          "reset %0d: core %0d side %0d request under the reset context (Bare)", round, c, side));
      check(reqs[id].answered && present_latency(id) == 1, $sformatf(
            "reset %0d: core %0d side %0d Bare answer at hit latency from presentation (presented at %0d, %0d cycles)",
            round,
            c,
            side,
            reqs[id].present_cycle,
            reqs[id].answered ? present_latency(
                id
            ) : -1
            ));
    end
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      int id = probe_ids[c][slot];
      wait_req(id);
      reset_probe_expect(c, slot, id, $sformatf("reset %0d: probe after reset", round));
      if (reset_probes[c][slot].leaf != 0)
        check(reset_leaf_read(reset_probes[c][slot].leaf, release_cycle), $sformatf(
              "reset %0d: core %0d probe %0d walked (leaf PTE %h read after reset)",
              round,
              c,
              slot,
              reset_probes[c][slot].leaf
              ));
    end
  end
  foreach (fence_ids[i]) wait_fence(fence_ids[i]);
  reset_check_drains(release_cycle);
  axi_log_on = 1'b0;
  $display(
      "[%0d] reset_first_cycle: reset %0d done, %0d first-cycle fences, %0d fences since reset by the counter read with its setup phase in cycle %0d, APB %s",
      cycle, round, fence_ids.size(), fences_after, counter_setup, apb_name);
endtask

task automatic test_reset_first_cycle();
  int rounds;
  int requests;
  int outstanding_seen[4];
  int total_refreshed = 0;
  space_t spaces[$];
  space_desc_t descs[$];
  int id;
  if (!$value$plusargs("resets=%d", rounds)) rounds = 6;
  if (!$value$plusargs("requests=%d", requests)) requests = 60;
  fence_pct = 6;
  wide_pages = 256;
  hot_ways = 10;
  error_pages = 1;
  race_pct = 50;
  foreach (outstanding_seen[i]) outstanding_seen[i] = 0;
  foreach (reset_refused[i]) reset_refused[i] = 0;
  reset_drains_checked = 0;
  reset_drain_armed = 1'b0;

  // Memory with backpressure, random latency and reordering
  for (int s = 0; s < NUM_SLICES; s++) begin
    axi_cfg[s].ar_ready_pct = $urandom_range(100, 50);
    axi_cfg[s].aw_ready_pct = $urandom_range(100, 40);
    axi_cfg[s].w_ready_pct = $urandom_range(100, 40);
    axi_cfg[s].r_latency_min = 2;
    axi_cfg[s].r_latency_max = 30;
    axi_cfg[s].b_latency_min = 1;
    axi_cfg[s].b_latency_max = 12;
    axi_cfg[s].atomic_delay = $urandom_range(4, 1);
    axi_cfg[s].reorder = 1'b1;
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    req_gap_pct[c]   = 30;
    req_gap_max[c]   = 3;
    drain_delay[c]   = $urandom_range(24, 8);
    domain_shadow[c] = c;
  end

  // Spaces of the random test at a smaller size
  descs.push_back(space_desc(SPACE_HOST, "sv48", PT_SV48, PT_SV48X4, 1, 0, 0, wide_pages, 0));
  descs.push_back(space_desc(SPACE_HOST, "sv39", PT_SV39, PT_SV39X4, 2, 0, 1, wide_pages / 2, 0));
  if (HYP_EN != 0) begin
    descs.push_back(space_desc(
                    SPACE_GUEST, "sv48_over_sv48x4", PT_SV48, PT_SV48X4, 1, 5, 0, wide_pages / 2, 0
                    ));
    descs.push_back(space_desc(SPACE_GONLY, "gstage_only", PT_SV48, PT_SV48X4, 0, 7, 2, 0, 0));
  end
  foreach (descs[i]) spaces.push_back(space_new(descs[i]));
  random_spaces = spaces;

  // Probe pages, translated once so that the L1s, the L2 and the walk caches hold them
  reset_probes_make(0);
  $display("[%0d] reset_first_cycle: %0d spaces, probes cached on every core", cycle,
           spaces.size());
  for (int c = 0; c < NUM_CORES; c++) begin
    set_ctx(c, reset_probe_ctx);
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      translate(c, slot % 2, reset_probes[c][slot].va, reset_probes[c][slot].access,
                reset_probes[c][slot].priv, reset_probes[c][slot].virt, id);
      reset_probe_expect(c, slot, id, "probe before reset");
    end
  end

  // Traffic with agent edits, and the resets
  reset_watch = 1'b1;
  u_agent.random_pct = 3;
  u_agent.race_pct = race_pct;
  traffic_done = 1'b0;
  traffic_stop = 1'b0;
  cores_running = NUM_CORES;
  $display("[%0d] reset_first_cycle: %0d resets, each after %0d requests per core, %0d%% fences",
           cycle, rounds, requests, fence_pct);
  for (int c = 0; c < NUM_CORES; c++) begin
    fork
      automatic int core = c;
      begin
        random_core(core, spaces, 1000000);
        cores_running--;
      end
    join_none
  end
  for (int r = 0; r < rounds; r++)
    reset_round(r, requests, spaces, outstanding_seen, total_refreshed);

  // Stop the traffic once the last round is checked
  traffic_stop = 1'b1;
  while (cores_running > 0) tick();
  traffic_stop = 1'b0;
  traffic_done = 1'b1;
  u_agent.random_pct = 0;
  u_agent.race_pct = 0;
  wait_idle(400000);
  reset_watch = 1'b0;

  // Check that the resets met the traffic and the refused inputs they were meant to
  $display(
      "[%0d] reset_first_cycle: %0d resets with requests, %0d with PTE reads, %0d with fences, %0d with AtomicCompares outstanding",
      cycle, outstanding_seen[0], outstanding_seen[1], outstanding_seen[2], outstanding_seen[3]);
  $display(
      "[%0d] reset_first_cycle: %0d reset cycles watched, refused inputs presented in them: I %0d, D %0d, context %0d, fence %0d, APB write %0d, drain acknowledge %0d",
      cycle, reset_cycles_watched, reset_refused[0], reset_refused[1], reset_refused[2],
      reset_refused[3], reset_refused[4], reset_refused[5]);
  check(total_refreshed == rounds * NUM_CORES * PROBE_SLOTS, $sformatf(
        "reset_first_cycle: %0d probes translated under their old mapping just before a reset",
        total_refreshed
        ));
  check(
      outstanding_seen[0] == rounds && outstanding_seen[1] > 0 && outstanding_seen[2] > 0 &&
            (SVADU_EN == 0 || outstanding_seen[3] > 0),
      "reset_first_cycle: requests at every reset, and PTE reads, fences and AtomicCompares at some reset");
  check(reset_cycles_watched == reset_cycles_held, $sformatf(
        "reset_first_cycle: %0d reset cycles watched, %0d held",
        reset_cycles_watched,
        reset_cycles_held
        ));
  check(reset_first_cycles == rounds, $sformatf(
        "reset_first_cycle: %0d first cycles after reset checked, expected %0d",
        reset_first_cycles,
        rounds
        ));
  foreach (reset_refused[i])
    check(reset_refused[i] > 0, $sformatf(
          "reset_first_cycle: refused input %0d presented during reset", i));
  check(reset_drains_checked > 0, $sformatf(
        "reset_first_cycle: %0d drain requests after resets checked against the fences before them",
        reset_drains_checked
        ));
endtask
