// Miss handler checker

`include "dz_defs.vh"

module dz_mshr_chk #(
    parameter integer MSHR_ENTRIES = 16,
    parameter integer MSHR_W = 4,
    parameter integer NUM_CORES = 8,
    parameter integer STARVE_LIMIT = 8,
    parameter integer RESTART_W = 5,
    parameter integer HISTORY = 32,
    parameter integer AGE_W = 6
) (
    input logic clk,
    input logic rst,

    input logic [2:0] state_reg[MSHR_ENTRIES],
    input logic [MSHR_W-1:0] link_reg[MSHR_ENTRIES],
    input logic [MSHR_W:0] queue_head_reg,
    input logic [MSHR_W:0] queue_tail_reg,
    input logic alloc_write,
    input logic alloc_valid,
    input logic free_any,
    input logic [`DZ_PORT_W:0] alloc_entry,
    input logic alloc_miss,
    input logic requeue_valid,
    input logic [MSHR_W-1:0] requeue_index,
    input logic release_valid,
    input logic [MSHR_W-1:0] release_index,
    input logic finish_valid,
    input logic finish_marked,
    input logic [MSHR_W-1:0] finish_index,
    input logic m_start_valid,
    input logic [MSHR_W-1:0] m_start_mshr,
    input logic m_replay_valid,
    input logic [MSHR_W-1:0] m_replay_index,
    input logic nofill_reg[MSHR_ENTRIES],
    input logic [RESTART_W-1:0] restart_reg[MSHR_ENTRIES],
    input logic freed,
    input logic fence_starve,

    input logic s_mark_valid,
    input logic alloc_waiter,
    input logic [MSHR_W-1:0] alloc_link,
    input logic requeue_waiter,
    input logic [MSHR_W-1:0] requeue_link,
    input logic m_start_nofill,
    input logic [AGE_W-1:0] age_reg[MSHR_ENTRIES],
    input logic stale_reg[MSHR_ENTRIES]
);

  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_PENDING = 3'd1;
  localparam logic [2:0] STATE_WALKING = 3'd2;
  localparam logic [2:0] STATE_WAITER = 3'd3;
  localparam logic [2:0] STATE_REPLAY = 3'd4;
  localparam logic [2:0] STATE_REPLAYING = 3'd5;

  // Count primaries waiting for a walker, and linked waiters
  logic [MSHR_W:0] queued;
  int pending;
  bit orphan;
  bit starving;
  bit over_bound;
  always_comb begin
    queued = queue_tail_reg - queue_head_reg;
    pending = 0;
    orphan = 1'b0;
    starving = 1'b0;
    over_bound = 1'b0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (state_reg[i] != STATE_FREE && int'(restart_reg[i]) >= STARVE_LIMIT) starving = 1'b1;
      if (int'(restart_reg[i]) > STARVE_LIMIT + NUM_CORES) over_bound = 1'b1;
      if (state_reg[i] == STATE_PENDING) pending++;
      if (state_reg[i] == STATE_WAITER && state_reg[link_reg[i]] != STATE_PENDING &&
          state_reg[link_reg[i]] != STATE_WALKING)
        orphan = 1'b1;
      if (state_reg[i] > STATE_REPLAYING) orphan = 1'b1;
    end
  end

  initial begin
    if ((1 << MSHR_W) < MSHR_ENTRIES) $fatal(1, "dz_mshr: MSHR_W too narrow for MSHR_ENTRIES");
  end

  // Every waiter linked to a live primary
  a_no_orphan :
  assert property (@(posedge clk) disable iff (rst) !orphan);

  // Start queue holds exactly the waiting primaries
  a_queue_matches :
  assert property (@(posedge clk) disable iff (rst) int'(queued) == pending);

  // Updates only from the expected states
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> free_any);
  a_alloc_written :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> alloc_write);

  // Only a missed request takes an MSHR, so a gate on the request's pass keeps it out whole
  a_alloc_missed :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> alloc_miss);
  a_requeue_replaying :
  assert property (@(posedge clk) disable iff (rst) requeue_valid |->
      state_reg[requeue_index] == STATE_REPLAYING);
  a_release_replaying :
  assert property (@(posedge clk) disable iff (rst) release_valid |->
      state_reg[release_index] == STATE_REPLAYING);
  a_finish_walking :
  assert property (@(posedge clk) disable iff (rst) finish_valid |->
      state_reg[finish_index] == STATE_WALKING);
  a_start_pending :
  assert property (@(posedge clk) disable iff (rst) m_start_valid |->
      state_reg[m_start_mshr] == STATE_PENDING);
  a_replay_woken :
  assert property (@(posedge clk) disable iff (rst) m_replay_valid |->
      state_reg[m_replay_index] == STATE_REPLAY);

  // A marked walk's primary stays and replays without fill
  a_marked_replays :
  assert property (@(posedge clk) disable iff (rst) finish_valid && finish_marked |=>
      state_reg[$past(
      finish_index
  )] == STATE_REPLAY);
  a_marked_replay_nofill :
  assert property (@(posedge clk) disable iff (rst) finish_valid && finish_marked |=>
      nofill_reg[$past(
      finish_index
  )]);

  // Count restarts one per marked walk end, and clear them for a new miss
  logic [RESTART_W-1:0] restart_last[MSHR_ENTRIES];
  logic [MSHR_ENTRIES-1:0] restart_due;
  logic [MSHR_ENTRIES-1:0] free_last;
  logic [MSHR_ENTRIES-1:0] restart_bad;
  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      restart_last[i] <= restart_reg[i];
      restart_due[i] <= finish_valid && finish_marked && (finish_index == i ||
          (state_reg[i] == STATE_WAITER && link_reg[i] == finish_index));
      free_last[i] <= state_reg[i] == STATE_FREE;
    end
  end
  always_comb begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      restart_bad[i] = 1'b0;
      if (free_last[i] && state_reg[i] != STATE_FREE && restart_reg[i] != '0) restart_bad[i] = 1'b1;
      if (!free_last[i] && restart_reg[i] != restart_last[i] &&
          !(restart_due[i] && restart_reg[i] == restart_last[i] + 1'b1)) begin
        restart_bad[i] = 1'b1;
      end
      if (!free_last[i] && restart_due[i] && restart_reg[i] != restart_last[i] + 1'b1 &&
          restart_last[i] != '1) begin
        restart_bad[i] = 1'b1;
      end
    end
  end
  a_restart_counted :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> restart_bad == '0);

  // Starvation flag while a live entry is at the limit, dropped once it frees
  a_starve_raised :
  assert property (@(posedge clk) disable iff (rst) starving |=> fence_starve);
  a_starve_dropped :
  assert property (@(posedge clk) disable iff (rst) !starving |=> !fence_starve);
  a_restart_bound :
  assert property (@(posedge clk) disable iff (rst) !over_bound);

  // A stale miss walks without fill and takes no waiters
  a_stale_start_nofill :
  assert property (@(posedge clk) disable iff (rst) m_start_valid && stale_reg[m_start_mshr] |->
      m_start_nofill);
  a_no_merge_on_stale :
  assert property (@(posedge clk) disable iff (rst) (alloc_valid && alloc_waiter) |->
      !stale_reg[alloc_link]);
  a_no_requeue_on_stale :
  assert property (@(posedge clk) disable iff (rst) (requeue_valid && requeue_waiter) |->
      !stale_reg[requeue_link]);

  // A live miss counts every fence up to the history depth, and is stale from the one after
  logic [MSHR_ENTRIES-1:0] age_bad;
  logic [MSHR_ENTRIES-1:0] stale_bad;
  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      age_bad[i]   <= 1'b0;
      stale_bad[i] <= 1'b0;
      if (state_reg[i] != STATE_FREE) begin
        if (s_mark_valid && int'(age_reg[i]) < HISTORY) age_bad[i] <= 1'b1;
        if (s_mark_valid && int'(age_reg[i]) == HISTORY) stale_bad[i] <= 1'b1;
        if (stale_reg[i]) stale_bad[i] <= 1'b1;
      end
    end
  end
  logic [AGE_W-1:0] age_last[MSHR_ENTRIES];
  logic [MSHR_ENTRIES-1:0] live_last;
  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      age_last[i]  <= age_reg[i];
      live_last[i] <= state_reg[i] != STATE_FREE;
    end
  end
  logic [MSHR_ENTRIES-1:0] aging_wrong;
  always_comb begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      aging_wrong[i] = 1'b0;
      if (live_last[i] && state_reg[i] != STATE_FREE) begin
        if (age_bad[i] && age_reg[i] != age_last[i] + 1'b1) aging_wrong[i] = 1'b1;
        if (stale_bad[i] && !stale_reg[i]) aging_wrong[i] = 1'b1;
      end
    end
  end
  a_age_and_stale :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> aging_wrong == '0);

  // Reference order of the misses refused an MSHR, from the outcomes of the compare stage
  // A request that missed and took no MSHR is refused and joins the end once. It leaves when a
  // later pass hits or takes an MSHR.
  localparam integer ENTRY_W = `DZ_PORT_W + 1;
  localparam integer REF_DEPTH = 1 << ENTRY_W;
  logic [ENTRY_W-1:0] ref_refused[REF_DEPTH];
  int ref_count;
  int ref_position;
  int free_count;
  logic refused_now;
  logic first_leaves;
  logic wake_due;
  always_comb begin
    ref_position = -1;
    for (int i = 0; i < REF_DEPTH; i++) begin
      if (i < ref_count && ref_refused[i] == alloc_entry && ref_position < 0) ref_position = i;
    end
    free_count = 0;
    for (int i = 0; i < MSHR_ENTRIES; i++) if (state_reg[i] == STATE_FREE) free_count++;
    refused_now = alloc_write && alloc_miss && !alloc_valid;
    first_leaves = alloc_write && !refused_now && ref_position == 0;
    wake_due = first_leaves && (free_count - int'(alloc_valid)) > 0;
  end
  always_ff @(posedge clk) begin
    if (rst) begin
      ref_count <= 0;
    end else if (refused_now && ref_position < 0 && ref_count < REF_DEPTH) begin
      ref_refused[ref_count] <= alloc_entry;
      ref_count <= ref_count + 1;
    end else if (alloc_write && !refused_now && ref_position >= 0) begin
      for (int i = 0; i < REF_DEPTH - 1; i++) begin
        if (i >= ref_position) ref_refused[i] <= ref_refused[i+1];
      end
      ref_count <= ref_count - 1;
    end
  end

  // While a miss is refused, a free MSHR goes only to the one refused first
  a_refused_first :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |->
      (ref_count == 0 || ref_position == 0));

  // The first refused miss, or any miss while none is refused, takes a free MSHR
  a_first_takes_free :
  assert property (@(posedge clk) disable iff (rst)
      alloc_write && alloc_miss && free_count > 0 && (ref_count == 0 || ref_position == 0) |->
      alloc_valid);

  // Every ingress entry of the slice fits the order
  a_refused_fits :
  assert property (@(posedge clk) disable iff (rst) refused_now && ref_position < 0 |->
      ref_count < 4 * NUM_CORES);

  // One freed pulse per cycle that frees, or in which the first refused miss leaves an MSHR free
  a_freed_pulse :
  assert property (@(posedge clk) disable iff (rst)
      (finish_valid && !finish_marked) || release_valid || wake_due |=> freed);
  a_freed_only :
  assert property (@(posedge clk) disable iff (rst) freed |-> $past(
      (finish_valid && !finish_marked) || release_valid || wake_due
  ));

endmodule

bind dz_mshr dz_mshr_chk #(
    .MSHR_ENTRIES(MSHR_ENTRIES),
    .MSHR_W(MSHR_W),
    .NUM_CORES(NUM_CORES),
    .STARVE_LIMIT(STARVE_LIMIT),
    .RESTART_W(RESTART_W),
    .HISTORY(HISTORY),
    .AGE_W(AGE_W)
) u_mshr_chk (.*);
