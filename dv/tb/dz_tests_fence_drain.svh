// Live fence load followed by a bounded drain, included in tb_top

// Cycles the block gets to answer everything once the load and the fences stop
localparam int DRAIN_LIMIT = 80000;

// Fence bursts under the live load, then no new work: every request and fence must finish
task automatic test_fence_drain();
  int rounds = 4;
  int kinds[$] = '{LK_SINGLE, LK_ASID};
  int open_reqs;
  int waited = 0;
  int last_open;
  int stalled = 0;
  void'($value$plusargs("rounds=%d", rounds));
  if (HYP_EN != 0 && NUM_CORES > 1)
    kinds = '{LK_SINGLE, LK_SINGLE_GPA, LK_ASID, LK_VMID, LK_GVMA_ALL};
  live_setup(1'b1);
  live_start();
  tick(1500);

  // Fence every core at once, without waiting for the fences to finish
  for (int round = 0; round < rounds; round++) begin
    foreach (kinds[i]) begin
      for (int c = 0; c < NUM_CORES; c++) void'(live_push(kinds[i], c));
      tick($urandom_range(160, 60));
    end
    $display("[%0d] fence_drain: round %0d of %0d presented, %0d requests and %0d fences open",
             cycle, round + 1, rounds, outstanding_reqs(), outstanding_fences());
  end

  // Stop the load and count down what is open
  // The port loops end within one miss period; the tracker runs on until everything is answered.
  live_running = 0;
  tick(LIVE_PERIOD + 1);
  last_open = outstanding_reqs() + outstanding_fences();
  $display("[%0d] fence_drain: load stopped with %0d requests and %0d fences open", cycle,
           outstanding_reqs(), outstanding_fences());
  while (outstanding_reqs() + outstanding_fences() > 0 && waited < DRAIN_LIMIT) begin
    tick(1000);
    waited += 1000;
    open_reqs = outstanding_reqs() + outstanding_fences();
    stalled = open_reqs == last_open ? stalled + 1000 : 0;
    last_open = open_reqs;
    $display("[%0d] fence_drain: %0d requests and %0d fences open after %0d cycles, none answered for %0d",
             cycle, outstanding_reqs(), outstanding_fences(), waited, stalled);
  end
  check(outstanding_reqs() == 0 && outstanding_fences() == 0, $sformatf(
        "fence_drain: everything answered within %0d cycles of the load stopping", DRAIN_LIMIT));
  $display("[%0d] fence_drain: drained in %0d cycles, %0d requests of load", cycle, waited,
           live_requests);
  live_probe();
  wait_idle(20000);
endtask
