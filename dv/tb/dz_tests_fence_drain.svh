// Fence bursts on the cold-page load, then a bounded drain, included in tb_top

// Drain bound: a fixed allowance plus the walker time of every walk still owed on the busiest slice
localparam int DRAIN_BASE = 5000;
localparam int DRAIN_WALKERS = 4;
localparam int DRAIN_READ_OVERHEAD = 4;
localparam int DRAIN_HOST_READS = 4;
localparam int DRAIN_GUEST_READS = 24;
localparam int DRAIN_QUIET = 3000;

// Fences presented by the test
int drain_fences[$];

function automatic int drain_fences_open();
  int count = 0;
  foreach (drain_fences[i]) if (!fences[drain_fences[i]].done) count++;
  return count;
endfunction

function automatic int drain_requests_open();
  int count = 0;
  foreach (live_open[i]) if (reqs.exists(live_open[i]) && !reqs[live_open[i]].answered) count++;
  return count;
endfunction

// Walks that one open request can still need: one, or three when a covering fence was accepted
// after it (a marked walk in flight, the slice's replay and the L1's resend), and two more for each
// open fence that covers its address space, up to the starvation guard's limit of restarts
function automatic int drain_walks_owed(req_rec_t r);
  int covering = 0;
  bit restarted = 1'b0;
  foreach (drain_fences[i]) begin
    fence_rec_t rec = fences[drain_fences[i]];
    if (!fence_covers_space(rec.fence, r)) continue;
    if (!rec.done) covering++;
    if (r.accepted && rec.accepted && rec.accept_cycle >= r.accept_cycle) restarted = 1'b1;
  end
  if (covering > GUARD_RESTARTS + NUM_CORES) covering = GUARD_RESTARTS + NUM_CORES;
  return (restarted ? 3 : 1) + 2 * covering;
endfunction

// Cycles the busiest slice's walkers need for every walk still owed, each a full walk of its space
function automatic longint unsigned drain_walk_cycles(output int busiest, output int requests);
  longint unsigned cycles[MAX_SLICES];
  int count[MAX_SLICES];
  longint unsigned worst = 0;
  busiest  = 0;
  requests = 0;
  for (int s = 0; s < MAX_SLICES; s++) begin
    cycles[s] = 0;
    count[s]  = 0;
  end
  foreach (live_open[i]) begin
    int id = live_open[i];
    req_rec_t r;
    int reads;
    int s;
    if (!reqs.exists(id) || reqs[id].answered) continue;
    r = reqs[id];
    if (!r.accepted) r.ctx = ctx_now[r.core];
    reads = r.virt ? DRAIN_GUEST_READS : DRAIN_HOST_READS;
    s = slice_of(r.va);
    cycles[s] += longint'(drain_walks_owed(r)) * reads * (LIVE_LATENCY_MAX + DRAIN_READ_OVERHEAD);
    count[s]++;
  end
  for (int s = 0; s < NUM_SLICES; s++) begin
    if (cycles[s] > worst) begin
      worst = cycles[s];
      busiest = s;
      requests = count[s];
    end
  end
  return worst;
endfunction

// List what is still open when the bound has passed
function automatic void drain_report_open(longint unsigned stop_cycle);
  int per_port[32];
  longint unsigned oldest[32];
  longint unsigned oldest_va[32];
  for (int p = 0; p < 32; p++) begin
    per_port[p] = 0;
    oldest[p] = 0;
    oldest_va[p] = 0;
  end
  foreach (live_open[i]) begin
    int id = live_open[i];
    int p;
    if (!reqs.exists(id) || reqs[id].answered) continue;
    p = 2 * reqs[id].core + reqs[id].side;
    per_port[p]++;
    if (oldest[p] == 0 || (reqs[id].accepted && reqs[id].accept_cycle < oldest[p])) begin
      oldest[p] = reqs[id].accepted ? reqs[id].accept_cycle : cycle;
      oldest_va[p] = reqs[id].va;
    end
  end
  for (int p = 0; p < 2 * NUM_CORES; p++)
    if (per_port[p] > 0)
      $display("[%0d] fence_drain: core %0d %s side has %0d open, oldest va %h accepted at %0d",
               cycle, p / 2, p % 2 == SIDE_D ? "D" : "I", per_port[p], oldest_va[p], oldest[p]);
  foreach (drain_fences[i]) begin
    fence_rec_t rec = fences[drain_fences[i]];
    if (!rec.done)
      $display("[%0d] fence_drain: fence %0d of core %0d (%s) open, presented at %0d, %s", cycle,
               drain_fences[i], rec.core, fence_kind(rec.fence), rec.present_cycle,
               rec.accepted ? $sformatf("accepted at %0d", rec.accept_cycle) : "not accepted");
  end
  $display("[%0d] fence_drain: last response at %0d, %0d cycles after the load stopped at %0d",
           cycle, live_last_answer, int'(live_last_answer - stop_cycle), stop_cycle);
endfunction

// Every port misses on cold pages while every core fences in rounds; then the load stops and
// every open request and fence must finish within the bound
task automatic test_fence_drain();
  int kinds[$];
  int rounds = 25;
  int open_requests;
  int open_fences;
  int busiest;
  int busiest_requests;
  int last_open;
  int stalled = 0;
  int worst_fence = 0;
  longint unsigned walk_cycles;
  longint unsigned bound;
  longint unsigned stop_cycle;
  longint unsigned next_report;
  bit drained;
  void'($value$plusargs("rounds=%d", rounds));
  live_kinds(kinds);
  live_setup(1'b1);
  drain_fences.delete();
  live_start();
  tick(1500);

  // Fence every core at once, kind after kind, without waiting for the fences to finish
  for (int round = 0; round < rounds; round++) begin
    foreach (kinds[i]) begin
      for (int c = 0; c < NUM_CORES; c++) drain_fences.push_back(live_push(kinds[i], c));
      tick($urandom_range(160, 60));
    end
    $display("[%0d] fence_drain: round %0d of %0d presented, %0d requests and %0d fences open",
             cycle, round + 1, rounds, drain_requests_open(), drain_fences_open());
    tick($urandom_range(500, 300));
  end

  // Stop the load; a port loop ends once its last request has a tag
  live_running = 0;
  live_measuring = 1'b0;
  live_ad_mark(1);
  stop_cycle = cycle;
  while (live_ports > 0 && cycle - stop_cycle < DRAIN_BASE) tick();
  check(live_ports == 0, $sformatf(
        "fence_drain: every port loop ended within %0d cycles of the stop", DRAIN_BASE));

  // Bound the drain by the walks still owed
  open_requests = drain_requests_open();
  open_fences = drain_fences_open();
  walk_cycles = drain_walk_cycles(busiest, busiest_requests);
  bound = cycle - stop_cycle + DRAIN_BASE + walk_cycles / DRAIN_WALKERS;
  $display(
      "[%0d] fence_drain: load stopped at %0d with %0d requests and %0d fences open; slice %0d has %0d of the requests and %0d cycles of walks owed; bound %0d cycles from the stop",
      cycle, stop_cycle, open_requests, open_fences, busiest, busiest_requests, walk_cycles, bound);

  // Count down what is open
  last_open = open_requests + open_fences;
  next_report = cycle + 1000;
  while (drain_requests_open() + drain_fences_open() > 0 && cycle - stop_cycle < bound) begin
    tick(16);
    if (cycle >= next_report) begin
      int now_open = drain_requests_open() + drain_fences_open();
      stalled = now_open == last_open ? stalled + 1000 : 0;
      last_open = now_open;
      next_report += 1000;
      $display(
          "[%0d] fence_drain: %0d requests and %0d fences open %0d cycles after the stop, none finished for %0d",
          cycle, drain_requests_open(), drain_fences_open(), int'(cycle - stop_cycle), stalled);
    end
  end
  drained = drain_requests_open() == 0 && drain_fences_open() == 0;
  if (drained) begin
    $display("[%0d] fence_drain: drained %0d cycles after the load stopped, within %0d", cycle,
             int'(cycle - stop_cycle), bound);
  end else begin
    drain_report_open(stop_cycle);
    live_guard_report();
    live_response_report();
    $display("[%0d] fence_drain: %s", cycle, cycle - live_last_answer > DRAIN_QUIET ?
             "no response for more than the quiet limit: deadlock" :
             "responses still arrive: slower than the bound");
  end
  check(drained, $sformatf(
        "fence_drain: %0d requests and %0d fences open at the stop finished within %0d cycles",
        open_requests, open_fences, bound));
  if (!drained) begin
    $display("tb_top %s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
    $fatal(1, "tb_top %s: open work did not drain", test_name);
  end
  wait fork;

  // Fence latencies of this load, without a target
  // The specification's fence targets hold under another load (interface specification, section
  // Fences), so these latencies are only reported.
  foreach (drain_fences[i]) begin
    fence_rec_t rec = fences[drain_fences[i]];
    if (int'(rec.done_cycle - rec.present_cycle) > worst_fence)
      worst_fence = int'(rec.done_cycle - rec.present_cycle);
  end
  $display(
      "[%0d] fence_drain: %0d requests, %0d fences, slowest fence %0d cycles from presentation to done",
      cycle, live_requests, drain_fences.size(), worst_fence);

  // Read the remapped pages again, then count
  live_probe();
  wait_idle(20000);
  live_guard_report();
  live_response_report();
  live_counters();
endtask
