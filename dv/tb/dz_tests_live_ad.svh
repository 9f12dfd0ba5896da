// A/D updates in the live fence runs, included in tb_top

// Load shape with +live_ad
localparam int LIVE_AD_STORE_PCT = 25;
localparam int LIVE_AD_RACE_PCT = 25;
localparam int LIVE_AD_CLEARS = 2;
localparam int LIVE_AD_CLEAR_SPREAD = 100;

// Share of leaves built with A or D clear (+live_ad=PCT, 0 when absent), and the share of
// AtomicCompares to them that the agent races (+live_ad_race=PCT)
int live_ad_pct = 0;
int live_ad_race_pct = LIVE_AD_RACE_PCT;
int live_ad_leaves = 0;
int live_ad_built_clear = 0;
int live_ad_stores = 0;

// AtomicCompares executed and lost in the memory models at the start and end of the measurement
int live_ad_count_at[2];
int live_ad_lost_at[2];

function automatic int live_ad_count();
  int total = 0;
  for (int s = 0; s < NUM_SLICES; s++) total += atomic_count[s];
  return total;
endfunction

function automatic int live_ad_lost();
  int total = 0;
  for (int s = 0; s < NUM_SLICES; s++) total += atomic_lost[s];
  return total;
endfunction

// Read the knob before the tables are built
function automatic void live_ad_setup();
  if (!$value$plusargs("live_ad=%d", live_ad_pct)) live_ad_pct = 0;
  if (!$value$plusargs("live_ad_race=%d", live_ad_race_pct)) live_ad_race_pct = LIVE_AD_RACE_PCT;
  live_ad_leaves = 0;
  live_ad_built_clear = 0;
  live_ad_stores = 0;
  for (int i = 0; i < 2; i++) begin
    live_ad_count_at[i] = 0;
    live_ad_lost_at[i]  = 0;
  end
  if (live_ad_pct == 0) return;
  check(live_ad_pct > 0 && live_ad_pct <= 100 && live_ad_race_pct >= 0 && live_ad_race_pct <= 100,
        $sformatf(
        "fence_live: +live_ad=%0d and +live_ad_race=%0d are percentages",
        live_ad_pct,
        live_ad_race_pct
        ));
  check(SVADU_EN != 0, "fence_live: +live_ad needs a build with Svadu");
  u_agent.ad_watched.delete();
  u_agent.clears.delete();
  u_agent.ad_race_pct = live_ad_race_pct;
  $display(
      "[%0d] fence_live: A/D updates on, %0d%% of leaves built with A or D clear, %0d%% of D-side requests are stores, the agent clears A or D on %0d pages per space at each fence and races %0d%% of the AtomicCompares",
      cycle, live_ad_pct, LIVE_AD_STORE_PCT, LIVE_AD_CLEARS, live_ad_race_pct);
endfunction

// A leaf's bits, with A, D or both cleared on a share of the leaves
function automatic longint unsigned live_ad_bits(longint unsigned bits);
  if (live_ad_pct == 0) return bits;
  live_ad_leaves++;
  if ($urandom_range(99) >= live_ad_pct) return bits;
  live_ad_built_clear++;
  case ($urandom_range(
      2
  ))
    0: return bits & ~PTE_A;
    1: return bits & ~PTE_D;
    default: return bits & ~(PTE_A | PTE_D);
  endcase
endfunction

// Let the agent race the AtomicCompares to a leaf
function automatic void live_ad_watch(longint unsigned leaf);
  if (live_ad_pct != 0) u_agent.watch_ad(leaf);
endfunction

function automatic void live_ad_watch_gpa(longint unsigned gpa);
  if (live_ad_pct != 0) u_agent.watch_ad(pt_find(live_guest.gmode, live_guest.groot, gpa, 0));
endfunction

// Have the agent clear A, D or both of a leaf within the next cycles
function automatic void live_ad_clear_soon(longint unsigned leaf);
  longint unsigned mask;
  case ($urandom_range(
      2
  ))
    0: mask = PTE_A;
    1: mask = PTE_D;
    default: mask = PTE_A | PTE_D;
  endcase
  u_agent.clear_bits_at(cycle + $urandom_range(LIVE_AD_CLEAR_SPREAD), leaf, mask);
endfunction

// Clear the leaves of one working-set page: the host leaf, or the guest's VS leaf and G-stage leaf
function automatic void live_ad_clear_page(int space, int k);
  live_ad_clear_soon(live_leaf[space][k]);
  if (space == LS_GUEST)
    live_ad_clear_soon(pt_find(live_guest.gmode, live_guest.groot, live_gpa[k], 0));
endfunction

// At each fence the agent clears A or D of the fenced page and of a few others, so that the
// walks of the refill make AtomicCompares while the fence and the edits are in flight
function automatic void live_ad_fence(int space, int page);
  if (live_ad_pct == 0) return;
  if (page >= 0) live_ad_clear_page(space, page);
  for (int s = 0; s < (live_has_guest() ? 2 : 1); s++)
  for (int n = 0; n < LIVE_AD_CLEARS; n++) live_ad_clear_page(s, $urandom_range(live_pages - 1));
endfunction

// Access of one load request: fetch on the I side, a load or now and then a store on the D side
function automatic int live_ad_access(int side);
  if (side == SIDE_I) return ACC_FETCH;
  if (live_ad_pct == 0 || $urandom_range(99) >= LIVE_AD_STORE_PCT) return ACC_LOAD;
  live_ad_stores++;
  return ACC_STORE;
endfunction

// Note the counts when the measurement starts and stops
function automatic void live_ad_mark(int at);
  live_ad_count_at[at] = live_ad_count();
  live_ad_lost_at[at]  = live_ad_lost();
endfunction

// Report the AtomicCompares of the run and of the measurement, and check them with +live_ad
task automatic live_ad_report();
  longint unsigned retried;
  int made = live_ad_count_at[1] - live_ad_count_at[0];
  int lost = live_ad_lost_at[1] - live_ad_lost_at[0];
  apb_counter(4, retried);
  $display(
      "[%0d] fence_live: A/D updates: %0d AtomicCompares in the run, %0d lost, %0d checked by the scoreboard, counter reports %0d lost and retried; %0d made and %0d lost under the measured load",
      cycle, live_ad_count(), live_ad_lost(), u_scoreboard.updates_checked, retried, made, lost);
  if (live_ad_pct == 0) return;
  $display(
      "[%0d] fence_live: A/D updates: %0d of %0d leaves built with A or D clear, %0d stores, %0d clears and %0d racing edits by the agent",
      cycle, live_ad_built_clear, live_ad_leaves, live_ad_stores, u_agent.ad_clears_done,
      u_agent.ad_race_edits);
  check(made > 0, $sformatf("fence_live: the measured load made AtomicCompares (%0d)", made));
  if (live_ad_race_pct > 0) begin
    check(lost > 0, $sformatf(
          "fence_live: AtomicCompares of the measured load lost to the agent (%0d)", lost));
    check(u_agent.ad_race_edits > 0, $sformatf(
          "fence_live: the agent edited PTEs under their AtomicCompares (%0d racing edits)",
          u_agent.ad_race_edits
          ));
  end
  check(u_agent.ad_clears_done > 0, $sformatf(
        "fence_live: the agent cleared A or D bits during the run (%0d clears)",
        u_agent.ad_clears_done
        ));
  check(u_scoreboard.updates_checked == live_ad_count(), $sformatf(
        "fence_live: the scoreboard checked every AtomicCompare (%0d of %0d)",
        u_scoreboard.updates_checked,
        live_ad_count()
        ));
  check(retried == longint'(live_ad_lost()), $sformatf(
        "fence_live: the counter of lost compares (%0d) equals the lost AtomicCompares (%0d)",
        retried,
        live_ad_lost()
        ));
endtask
