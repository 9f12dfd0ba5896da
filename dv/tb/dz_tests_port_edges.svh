// Handshakes at their edges, included in tb_top

localparam int EDGE_PAGES = 8;
localparam int EDGE_SLOW_DRAIN = 40;
localparam int EDGE_STRAY_DELAY = 10;
localparam int EDGE_RESET_CYCLES = 3;

// An acknowledge that answers no drain request, then a fence that every core acknowledges
task automatic test_drain_ack_unrequested();
  longint unsigned root = pt_new_root(PT_SV39);
  longint unsigned base = 64'h0000_0000_4000_0000;
  longint unsigned old_pa = 64'h5_1000_0000;
  longint unsigned new_pa = 64'h5_2000_0000;
  longint unsigned release_cycle;
  longint unsigned stray_cycle = 0;
  int stray_count = 0;
  int requests_seen = 0;
  int ids[$];
  int during[$];
  int fid;
  ctx_t ctx;

  // Map the pages
  for (int k = 0; k < EDGE_PAGES; k++)
    void'(pt_map(
        PT_SV39, root, base + 64'h1000 * k, old_pa + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    ));
  ctx = ctx_make(pt_atp(PT_SV39, root, 1), 0, 0);

  // Reset, with a context and loads queued for the first cycle after it
  $display("[%0d] drain_ack_unrequested: reset", cycle);
  tick();
  rst_cmd = 1'b1;
  tick(4);
  bfm_flush();
  for (int c = 0; c < NUM_CORES; c++) begin
    ctx_push(c, ctx);
    for (int k = 0; k < EDGE_PAGES; k++) begin
      int id = req_push(c, SIDE_D, base + 64'h1000 * k + 64'h8 * c, ACC_LOAD, PRIV_S, 0);
      check(id >= 0, "load queued during reset");
      if (id >= 0) ids.push_back(id);
    end
  end
  rst_cmd = 1'b0;
  release_cycle = cycle + 1;

  // Acknowledge from core 0 with no drain request, while the loads walk
  drain_ack_unrequested[0].push_back(release_cycle + EDGE_STRAY_DELAY);
  while (cycle < release_cycle + EDGE_STRAY_DELAY + 4) begin
    tick();
    if (!rst && m_drain_ack[0]) begin
      stray_count++;
      stray_cycle = cycle;
    end
    if (!rst && m_drain_req != 0) requests_seen++;
  end
  $display("[%0d] drain_ack_unrequested: core 0 acknowledged at %0d, %0d cycles after reset",
           cycle, stray_cycle, int'(stray_cycle - release_cycle));
  check(stray_count == 1 && stray_cycle == release_cycle + EDGE_STRAY_DELAY, $sformatf(
        "one acknowledge from core 0, %0d cycles after reset (seen %0d, the last at %0d)",
        EDGE_STRAY_DELAY,
        stray_count,
        stray_cycle
        ));
  check(requests_seen == 0, $sformatf(
        "no drain request before any fence (seen in %0d cycles)", requests_seen));

  // Check the loads against the mapping
  foreach (ids[i]) begin
    wait_req(ids[i]);
    expect_ok(ids[i], old_pa + reqs[ids[i]].va - base, `DZ_SIZE_4K, 0, $sformatf(
              "core %0d load before the fence", reqs[ids[i]].core));
  end

  // Remap, then fence from core 0 with core 0 acknowledging last
  $display("[%0d] drain_ack_unrequested: SFENCE.VMA of all addresses and ASIDs", cycle);
  for (int k = 0; k < EDGE_PAGES; k++)
    void'(pt_map(
        PT_SV39, root, base + 64'h1000 * k, new_pa + 64'h1000 * k, 0, PTE_LEAF_RWX, cycle
    ));
  drain_delay[0] = EDGE_SLOW_DRAIN;
  fid = fence_push(0, fence_make(`DZ_FENCE_SFENCE, 0, 1, 0, 0, 1, 0, 0));

  // Keep loads in flight on every core while the fence runs
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; k < EDGE_PAGES; k += 3) begin
      int id;
      issue(c, SIDE_D, base + 64'h1000 * k + 64'h10, ACC_LOAD, PRIV_S, 0, id);
      during.push_back(id);
    end
  end
  wait_fence(fid);
  foreach (during[i]) begin
    longint unsigned page;
    wait_req(during[i]);
    page = reqs[during[i]].va - base >> 12;
    check(
        reqs[during[i]].fault == `DZ_FAULT_NONE &&
              (reqs[during[i]].ppn == (old_pa >> 12) + page ||
               reqs[during[i]].ppn == (new_pa >> 12) + page),
        $sformatf(
        "core %0d load during the fence: old or new page expected, seen %s",
        reqs[during[i]].core,
        rsp_string(
            during[i]
        )
        ));
  end

  // Check each core's drain request and answer against the done pulse
  for (int c = 0; c < NUM_CORES; c++) begin
    check(drain_req_log[c].size() == 1 && drain_ack_log[c].size() == 1, $sformatf(
          "core %0d got one drain request and answered once (requests %0d, answers %0d)",
          c,
          drain_req_log[c].size(),
          drain_ack_log[c].size()
          ));
    if (drain_ack_log[c].size() > 0)
      check(fences[fid].done && drain_ack_log[c][0] <= fences[fid].done_cycle, $sformatf(
            "core %0d answered at %0d, before the done pulse at %0d",
            c,
            drain_ack_log[c][0],
            fences[fid].done_cycle
            ));
  end
  if (drain_req_log[0].size() > 0 && drain_ack_log[0].size() > 0)
    check(drain_ack_log[0][0] >= drain_req_log[0][0] + EDGE_SLOW_DRAIN, $sformatf(
          "core 0 answered its drain request %0d cycles after it, expected %0d or more",
          int'(drain_ack_log[0][0] - drain_req_log[0][0]),
          EDGE_SLOW_DRAIN
          ));
  $display(
      "[%0d] drain_ack_unrequested: fence accepted at %0d, core 0 answered at %0d, done at %0d",
      cycle, fences[fid].accept_cycle, drain_ack_log[0].size() > 0 ? drain_ack_log[0][0] : 0,
      fences[fid].done_cycle);

  // Read every page from every core after done
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; k < EDGE_PAGES; k++) begin
      int id;
      translate(c, SIDE_D, base + 64'h1000 * k + 64'h18, ACC_LOAD, PRIV_S, 0, id);
      expect_ok(id, new_pa + 64'h1000 * k, `DZ_SIZE_4K, 0, $sformatf(
                "core %0d page %0d after the fence", c, k));
    end
  end
  bfm_defaults();
endtask

// Hold one APB transfer through a reset of three cycles, with its setup phase in the cycle
// before the reset or in the reset's first cycle, and check the phases seen at the port
task automatic apb_hold_through_reset(string what, bit write, logic [11:0] address,
                                      logic [31:0] value, bit setup_in_reset,
                                      output logic [31:0] data, output bit error);
  longint unsigned start_cycle;
  int reset_from = setup_in_reset ? 1 : 2;
  int first_after = reset_from + EDGE_RESET_CYCLES;
  string seen = "";
  string expected = "";

  // Name each sampled cycle: r in reset, then S setup, A access, W access waiting, - idle
  for (int k = 1; k <= 7; k++) begin
    bit in_reset = k >= reset_from && k < first_after;
    expected = {expected, in_reset ? "r" : " "};
    if (k == 1) expected = {expected, "S"};
    else if (k < first_after) expected = {expected, "W"};
    else if (k == first_after) expected = {expected, "A"};
    else expected = {expected, "-"};
  end

  // Present the transfer and reset the block around it
  tick();
  $display("[%0d] apb_held_reset: %s", cycle, what);
  u_apb.hold_in_reset = 1'b1;
  start_cycle = cycle;
  u_apb.start_transfer(write, address, value, write ? 4'hf : 4'h0);
  fork
    begin
      for (int k = 1; k <= 7; k++) begin
        tick();
        seen = {seen, rst ? "r" : " "};
        if (!s_apb_psel) seen = {seen, "-"};
        else if (!s_apb_penable) seen = {seen, "S"};
        else seen = {seen, s_apb_pready ? "A" : "W"};
      end
    end
  join_none
  if (!setup_in_reset) tick();
  rst_cmd = 1'b1;
  tick(EDGE_RESET_CYCLES);
  bfm_flush();
  rst_cmd = 1'b0;
  u_apb.finish_transfer(data, error);
  u_apb.hold_in_reset = 1'b0;
  wait fork;

  // Compare the phases and the completing cycle
  check(seen == expected, $sformatf("%s: phases '%s', expected '%s'", what, seen, expected));
  check(u_apb.setup_cycle == start_cycle + 1 && u_apb.access_cycle == start_cycle + first_after,
        $sformatf(
        "%s: setup at %0d and completion at %0d, expected %0d and %0d",
        what,
        u_apb.setup_cycle,
        u_apb.access_cycle,
        start_cycle + 1,
        start_cycle + first_after
        ));
endtask

// APB transfers held through a reset of the block
task automatic test_apb_held_reset();
  logic [31:0] data;
  bit error;
  for (int setup_in_reset = 0; setup_in_reset < 2; setup_in_reset++) begin
    string when = setup_in_reset ? "setup in the first reset cycle" : "setup before reset";
    logic [31:0] domain = setup_in_reset ? 32'h6 : 32'h5;

    // Read ID, which reset clears to zero
    apb_hold_through_reset({"read of ID, ", when}, 1'b0, `DZ_REG_ID, 32'h0, bit'(setup_in_reset),
                           data, error);
    check(data == 32'h0 && !error, $sformatf(
          "held read of ID, %s: data %h error %0d, expected 0 and 0", when, data, error));
    apb_expect(`DZ_REG_ID, 32'h445A_544C, '1, 0, {"ID after the held read, ", when});

    // Read and write addresses that would fail outside reset
    apb_hold_through_reset({"read of an unmapped address, ", when}, 1'b0, 12'h0fc, 32'h0,
                           bit'(setup_in_reset), data, error);
    check(data == 32'h0 && !error, $sformatf(
          "held read of an unmapped address, %s: data %h error %0d, expected 0 and 0",
          when,
          data,
          error
          ));
    apb_hold_through_reset({"write of ID, ", when}, 1'b1, `DZ_REG_ID, 32'h0, bit'(setup_in_reset),
                           data, error);
    check(!error, $sformatf("held write of ID, %s: error %0d, expected 0", when, error));

    // Write DOMAIN of core 0, which reset sets to zero, and read it back
    apb_hold_through_reset({"write of DOMAIN, ", when}, 1'b1, `DZ_REG_DOMAIN_BASE, domain,
                           bit'(setup_in_reset), data, error);
    check(!error, $sformatf("held write of DOMAIN, %s: error %0d, expected 0", when, error));
    apb_expect(`DZ_REG_DOMAIN_BASE, domain, 32'h7, 0, {"DOMAIN after the held write, ", when});
    for (int c = 1; c < NUM_CORES; c++)
    apb_expect(12'(`DZ_REG_DOMAIN_BASE + 4 * c), 32'(c), 32'h7, 0, {
               "other DOMAIN after the held write, ", when});
  end
endtask
