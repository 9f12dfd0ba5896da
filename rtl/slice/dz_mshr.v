// L2 miss handler

`include "dz_defs.vh"

module dz_mshr #(
    parameter integer MSHR_ENTRIES = 16,
    parameter integer MSHR_W = 4,
    parameter integer NUM_CORES = 8,
    parameter integer STARVE_LIMIT = 8,
    parameter integer HISTORY = 32,
    parameter integer AGE_W = 6
) (
    input wire clk,
    input wire rst,

    // Fence entering stage 1
    input wire                        s_mark_valid,
    input wire [`DZ_FENCE_TYPE_W-1:0] s_mark_type,
    input wire [      `DZ_ASID_W-1:0] s_mark_asid,
    input wire                        s_mark_asid_all,
    input wire [      `DZ_VMID_W-1:0] s_mark_vmid,
    input wire                        s_mark_vmid_all,
    input wire                        s_mark_addr_all,

    // Merge search from the compare stage
    input  wire [   `DZ_VPN_W-1:0] search_vpn,
    input  wire                    search_virt,
    input  wire [  `DZ_VMID_W-1:0] search_vmid,
    input  wire                    search_s1bare,
    input  wire [`DZ_DOMAIN_W-1:0] search_domain,
    input  wire                    search_self_valid,
    input  wire [      MSHR_W-1:0] search_self,
    output wire                    search_merge,
    output wire [      MSHR_W-1:0] search_merge_index,
    output wire                    free_any,

    // Ingress entry of the request in the compare stage, and whether it missed
    input wire [`DZ_PORT_W:0] alloc_entry,
    input wire                alloc_miss,

    // New entry from a request that missed, its payload written for every request
    input wire                  alloc_write,
    input wire                  alloc_valid,
    input wire                  alloc_waiter,
    input wire [    MSHR_W-1:0] alloc_link,
    input wire [`DZ_PORT_W-1:0] alloc_port,
    input wire [`DZ_SLOT_W-1:0] alloc_slot,
    input wire [ `DZ_VPN_W-1:0] alloc_vpn,
    input wire [ `DZ_ACC_W-1:0] alloc_access,
    input wire [`DZ_PRIV_W-1:0] alloc_priv,
    input wire                  alloc_virt,
    input wire [`DZ_SNAP_W-1:0] alloc_ctx,
    input wire                  alloc_nofill,
    input wire [     AGE_W-1:0] alloc_age,
    input wire                  alloc_stale,
    input wire [   HISTORY-1:0] alloc_cover,

    // Replay outcome from the compare stage
    input wire              requeue_valid,
    input wire [MSHR_W-1:0] requeue_index,
    input wire              requeue_waiter,
    input wire [MSHR_W-1:0] requeue_link,
    input wire              release_valid,
    input wire [MSHR_W-1:0] release_index,

    // Walk end from the compare stage
    input wire              finish_valid,
    input wire              finish_marked,
    input wire [MSHR_W-1:0] finish_index,

    // Replays into the pipeline
    output wire                  m_replay_valid,
    input  wire                  m_replay_ready,
    output wire [    MSHR_W-1:0] m_replay_index,
    output wire [`DZ_PORT_W-1:0] m_replay_port,
    output wire [`DZ_SLOT_W-1:0] m_replay_slot,
    output wire [ `DZ_VPN_W-1:0] m_replay_vpn,
    output wire [ `DZ_ACC_W-1:0] m_replay_access,
    output wire [`DZ_PRIV_W-1:0] m_replay_priv,
    output wire                  m_replay_virt,
    output wire [`DZ_SNAP_W-1:0] m_replay_ctx,
    output wire                  m_replay_nofill,

    // Entry read for a walk completion
    input  wire [    MSHR_W-1:0] done_index,
    output wire [`DZ_PORT_W-1:0] done_port,
    output wire [`DZ_SLOT_W-1:0] done_slot,
    output wire [ `DZ_VPN_W-1:0] done_vpn,
    output wire [ `DZ_ACC_W-1:0] done_access,
    output wire [`DZ_PRIV_W-1:0] done_priv,
    output wire                  done_virt,
    output wire [`DZ_SNAP_W-1:0] done_ctx,
    output wire                  done_nofill,
    output wire                  done_stale,
    output wire [   HISTORY-1:0] done_cover,

    // Walk starts
    output wire                  m_start_valid,
    input  wire                  m_start_ready,
    output wire [    MSHR_W-1:0] m_start_mshr,
    output wire [ `DZ_VPN_W-1:0] m_start_vpn,
    output wire [ `DZ_ACC_W-1:0] m_start_access,
    output wire [`DZ_PRIV_W-1:0] m_start_priv,
    output wire                  m_start_virt,
    output wire [`DZ_SNAP_W-1:0] m_start_ctx,
    output wire                  m_start_nofill,

    // Status
    output wire freed,
    output wire fence_starve
);

  // Entry states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_FREE = 3'd0;
  localparam [STATE_W-1:0] STATE_PENDING = 3'd1;
  localparam [STATE_W-1:0] STATE_WALKING = 3'd2;
  localparam [STATE_W-1:0] STATE_WAITER = 3'd3;
  localparam [STATE_W-1:0] STATE_REPLAY = 3'd4;
  localparam [STATE_W-1:0] STATE_REPLAYING = 3'd5;

  // The shared functions read only some of their inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [`DZ_MODE_W-1:0] MODE_BARE = `DZ_MODE_BARE;
  localparam integer QUEUE_DEPTH = 1 << MSHR_W;
  localparam integer QUEUE_W = MSHR_W + 1;
  localparam [AGE_W-1:0] AGE_FULL = HISTORY[AGE_W-1:0];

  // Ingress entries that can hold a refused miss: two sides per core, two entries per side
  localparam integer ENTRY_W = `DZ_PORT_W + 1;
  localparam integer REFUSED_DEPTH = 4 * NUM_CORES;

  // Restart counts reach at most the limit plus one per fence held when the guard takes hold
  localparam integer RESTART_W = $clog2(STARVE_LIMIT + NUM_CORES + 1);
  localparam [RESTART_W-1:0] RESTART_LIMIT = STARVE_LIMIT[RESTART_W-1:0];

  // Stop elaboration outside the specification's range or with an index too narrow
  generate
    if (MSHR_ENTRIES < 1 || MSHR_ENTRIES > 255 || (1 << MSHR_W) < MSHR_ENTRIES) begin : g_range
      dz_mshr_entries_must_be_1_to_255_and_fit_mshr_w u_stop ();
    end
  endgenerate

  integer a;
  integer b;
  integer c;
  integer d;
  integer e;
  integer f;
  integer g;
  integer h;

  // Entry state and payload
  reg [STATE_W-1:0] state_reg[0:MSHR_ENTRIES-1];
  reg [STATE_W-1:0] state_next[0:MSHR_ENTRIES-1];
  reg [MSHR_W-1:0] link_reg[0:MSHR_ENTRIES-1];
  reg [MSHR_W-1:0] link_next[0:MSHR_ENTRIES-1];
  reg [RESTART_W-1:0] restart_reg[0:MSHR_ENTRIES-1];
  reg [RESTART_W-1:0] restart_next[0:MSHR_ENTRIES-1];
  reg [`DZ_PORT_W-1:0] port_reg[0:MSHR_ENTRIES-1];
  reg [`DZ_SLOT_W-1:0] slot_reg[0:MSHR_ENTRIES-1];
  reg [`DZ_VPN_W-1:0] vpn_reg[0:MSHR_ENTRIES-1];
  reg [`DZ_ACC_W-1:0] access_reg[0:MSHR_ENTRIES-1];
  reg [`DZ_PRIV_W-1:0] priv_reg[0:MSHR_ENTRIES-1];
  reg virt_reg[0:MSHR_ENTRIES-1];
  reg [`DZ_SNAP_W-1:0] ctx_reg[0:MSHR_ENTRIES-1];
  reg nofill_reg[0:MSHR_ENTRIES-1];

  // Fences that entered after each miss's request epoch
  // age_reg counts them from the exact distance taken at allocation and saturates at the
  // history depth, so it never wraps however long the miss waits. stale_reg is set by one of
  // them that covers the miss at every address, or once the oldest of them has left the
  // history. cover_reg marks, by age, the address fences of its address space.
  reg [AGE_W-1:0] age_reg[0:MSHR_ENTRIES-1];
  reg [AGE_W-1:0] age_next[0:MSHR_ENTRIES-1];
  reg stale_reg[0:MSHR_ENTRIES-1];
  reg stale_next[0:MSHR_ENTRIES-1];
  reg [HISTORY-1:0] cover_reg[0:MSHR_ENTRIES-1];
  reg [HISTORY-1:0] cover_next[0:MSHR_ENTRIES-1];

  // Walk start queue, oldest primary first
  reg [MSHR_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_W-1:0] queue_head_reg;
  reg [QUEUE_W-1:0] queue_head_next;
  reg [QUEUE_W-1:0] queue_tail_reg;
  reg [QUEUE_W-1:0] queue_tail_next;

  // Replay round-robin pointer
  reg [MSHR_W-1:0] replay_ptr_reg;
  reg [MSHR_W-1:0] replay_ptr_next;

  // Misses refused an MSHR, in the order of their first refusal, oldest in slot 0
  reg [ENTRY_W-1:0] refused_reg[0:REFUSED_DEPTH-1];
  reg [ENTRY_W-1:0] refused_next[0:REFUSED_DEPTH-1];
  reg [REFUSED_DEPTH-1:0] refused_valid_reg;
  reg [REFUSED_DEPTH-1:0] refused_valid_next;

  reg freed_reg;
  reg freed_next;
  reg starve_reg;
  reg starve_next;

  // Find merge target
  // A primary already known to be stale fills nothing, so a new miss does not wait on it. One
  // that turns out stale at its completion wakes its waiters, which then walk for themselves.
  reg merge_found;
  reg [MSHR_W-1:0] merge_index;
  reg [MSHR_ENTRIES-1:0] merge_hits;
  reg primary;
  always @(*) begin
    merge_found = 1'b0;
    merge_index = {MSHR_W{1'b0}};
    for (a = 0; a < MSHR_ENTRIES; a = a + 1) begin
      primary = (state_reg[a] == STATE_PENDING) || (state_reg[a] == STATE_WALKING);
      merge_hits[a] = primary && !nofill_reg[a] && !stale_reg[a] &&
          (vpn_reg[a] == search_vpn) &&
          (virt_reg[a] == search_virt) &&
          (!search_virt || ctx_reg[a][`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO] == search_vmid) &&
          ((virt_reg[a] && ctx_reg[a][`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO] == MODE_BARE) == search_s1bare) &&
          (ctx_reg[a][`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO] == search_domain) &&
          !(search_self_valid && search_self == a[MSHR_W-1:0]);
    end
    for (a = MSHR_ENTRIES - 1; a >= 0; a = a - 1) begin
      if (merge_hits[a]) begin
        merge_found = 1'b1;
        merge_index = a[MSHR_W-1:0];
      end
    end
  end

  // Find free entry, and whether a second one is free
  reg free_found;
  reg free_second;
  reg [MSHR_W-1:0] free_index;
  always @(*) begin
    free_found  = 1'b0;
    free_second = 1'b0;
    free_index  = {MSHR_W{1'b0}};
    for (b = MSHR_ENTRIES - 1; b >= 0; b = b - 1) begin
      if (state_reg[b] == STATE_FREE) begin
        free_second = free_found;
        free_found  = 1'b1;
        free_index  = b[MSHR_W-1:0];
      end
    end
  end

  // Open a free entry only to the oldest refused miss, or to any miss while none is refused
  // A newer miss picked before a refused one is woken would otherwise take the entry that freed
  // for it, so the refused miss could lose every free. The compares read registers only.
  reg [REFUSED_DEPTH-1:0] refused_match;
  reg [REFUSED_DEPTH-1:0] refused_shift;
  reg refused_seen;
  always @(*) begin
    refused_seen = 1'b0;
    for (g = 0; g < REFUSED_DEPTH; g = g + 1) begin
      refused_match[g] = refused_valid_reg[g] && refused_reg[g] == alloc_entry;
      refused_seen = refused_seen || refused_match[g];
      refused_shift[g] = refused_seen;
    end
  end
  wire refused_known = |refused_match;
  wire refused_head = refused_match[0];
  wire alloc_open = free_found && (!refused_valid_reg[0] || refused_head);
  wire alloc_refuse = alloc_write && alloc_miss && !alloc_open;
  wire refused_leave = alloc_write && !alloc_refuse && refused_known;
  wire refused_push = alloc_refuse && !refused_known && !refused_valid_reg[REFUSED_DEPTH-1];
  wire [REFUSED_DEPTH-1:0] refused_tail = ~refused_valid_reg &
      {refused_valid_reg[REFUSED_DEPTH-2:0], 1'b1};

  // Keep the refused misses in order, removing the one that leaves and appending a new one
  always @(*) begin
    for (h = 0; h < REFUSED_DEPTH; h = h + 1) begin
      refused_next[h] = refused_reg[h];
      refused_valid_next[h] = refused_valid_reg[h];
      if (refused_push && refused_tail[h]) begin
        refused_next[h] = alloc_entry;
        refused_valid_next[h] = 1'b1;
      end
    end
    if (refused_leave) begin
      for (h = 0; h < REFUSED_DEPTH - 1; h = h + 1) begin
        if (refused_shift[h]) begin
          refused_next[h] = refused_reg[h+1];
          refused_valid_next[h] = refused_valid_reg[h+1];
        end
      end
      refused_valid_next[REFUSED_DEPTH-1] = 1'b0;
    end
  end

  // Pick replay round robin
  reg replay_found;
  reg [MSHR_W-1:0] replay_index;
  integer rotated;
  always @(*) begin
    replay_found = 1'b0;
    replay_index = {MSHR_W{1'b0}};
    for (c = MSHR_ENTRIES - 1; c >= 0; c = c - 1) begin
      rotated = {{32 - MSHR_W{1'b0}}, replay_ptr_reg} + c;
      if (rotated >= MSHR_ENTRIES) rotated = rotated - MSHR_ENTRIES;
      if (state_reg[rotated] == STATE_REPLAY) begin
        replay_found = 1'b1;
        replay_index = rotated[MSHR_W-1:0];
      end
    end
  end

  // Walk start head
  wire queue_empty = queue_head_reg == queue_tail_reg;
  wire [MSHR_W-1:0] start_index = queue_reg[queue_head_reg[MSHR_W-1:0]];
  wire start_fire = m_start_valid && m_start_ready;
  wire replay_fire = m_replay_valid && m_replay_ready;
  wire alloc_primary = alloc_valid && !alloc_waiter;
  wire requeue_primary = requeue_valid && !requeue_waiter;
  wire queue_push = alloc_primary || requeue_primary;
  wire [MSHR_W-1:0] push_index = alloc_primary ? free_index : requeue_index;

  // Compute next entry states
  always @(*) begin
    for (d = 0; d < MSHR_ENTRIES; d = d + 1) begin
      state_next[d] = state_reg[d];
      link_next[d] = link_reg[d];
      restart_next[d] = restart_reg[d];

      // Wake waiters of a finished walk
      if (finish_valid && state_reg[d] == STATE_WAITER && link_reg[d] == finish_index) begin
        state_next[d] = STATE_REPLAY;
      end
      if (finish_valid && finish_index == d[MSHR_W-1:0]) begin
        state_next[d] = finish_marked ? STATE_REPLAY : STATE_FREE;
      end

      // Count one restart per marked walk end, for its primary and each waiter
      if (finish_valid && finish_marked && restart_reg[d] != {RESTART_W{1'b1}} &&
          ((finish_index == d[MSHR_W-1:0]) ||
           (state_reg[d] == STATE_WAITER && link_reg[d] == finish_index))) begin
        restart_next[d] = restart_reg[d] + 1'b1;
      end
      if (start_fire && start_index == d[MSHR_W-1:0]) begin
        state_next[d] = STATE_WALKING;
      end
      if (replay_fire && replay_index == d[MSHR_W-1:0]) begin
        state_next[d] = STATE_REPLAYING;
      end
      if (release_valid && release_index == d[MSHR_W-1:0]) begin
        state_next[d] = STATE_FREE;
      end
      if (requeue_valid && requeue_index == d[MSHR_W-1:0]) begin
        state_next[d] = requeue_waiter ? STATE_WAITER : STATE_PENDING;
        link_next[d]  = requeue_link;
      end
      if (alloc_valid && free_index == d[MSHR_W-1:0]) begin
        state_next[d] = alloc_waiter ? STATE_WAITER : STATE_PENDING;
        link_next[d] = alloc_link;
        restart_next[d] = {RESTART_W{1'b0}};
      end
    end
  end

  // Judge every entry against the fence entering stage 1
  // The entry written in this cycle is judged by the miss written into it.
  reg [MSHR_ENTRIES-1:0] enter_space;
  reg [MSHR_ENTRIES-1:0] enter_stale;
  reg alloc_space;
  always @(*) begin
    for (f = 0; f < MSHR_ENTRIES; f = f + 1) begin
      enter_space[f] = dz_fence_space(
        s_mark_type,
        s_mark_asid,
        s_mark_asid_all,
        s_mark_vmid,
        s_mark_vmid_all,
        virt_reg[f],
        1'b0,
        ctx_reg[f][`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO],
        ctx_reg[f][`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO]
      );
      enter_stale[f] = s_mark_valid && ((enter_space[f] && s_mark_addr_all) ||
                                        (age_reg[f] == AGE_FULL));
    end
    alloc_space = dz_fence_space(
      s_mark_type,
      s_mark_asid,
      s_mark_asid_all,
      s_mark_vmid,
      s_mark_vmid_all,
      alloc_virt,
      1'b0,
      alloc_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO],
      alloc_ctx[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO]
    );
  end

  // Age the fence records of every entry
  wire enter_address = !s_mark_addr_all && (s_mark_type != `DZ_FENCE_HGVMA);
  reg [AGE_W-1:0] age_base;
  reg stale_base;
  reg [HISTORY-1:0] cover_base;
  reg space_base;
  always @(*) begin
    for (f = 0; f < MSHR_ENTRIES; f = f + 1) begin
      age_base   = age_reg[f];
      stale_base = stale_reg[f];
      cover_base = cover_reg[f];
      space_base = enter_space[f];
      if (alloc_write && free_found && free_index == f[MSHR_W-1:0]) begin
        age_base   = alloc_age;
        stale_base = alloc_stale;
        cover_base = alloc_cover;
        space_base = alloc_space;
      end
      age_next[f]   = age_base;
      stale_next[f] = stale_base;
      cover_next[f] = cover_base;

      // Shift the new fence in, and drop the oldest, which makes a miss that counts it stale
      if (s_mark_valid) begin
        stale_next[f] = stale_base || (space_base && s_mark_addr_all) || (age_base == AGE_FULL);
        cover_next[f] = {cover_base[HISTORY-2:0], space_base && enter_address};
        if (age_base != AGE_FULL) age_next[f] = age_base + 1'b1;
      end
    end
  end

  // Starve while a live entry has reached the limit
  always @(*) begin
    starve_next = 1'b0;
    for (d = 0; d < MSHR_ENTRIES; d = d + 1) begin
      if (state_reg[d] != STATE_FREE && restart_reg[d] >= RESTART_LIMIT) starve_next = 1'b1;
    end
  end

  // Advance queue and replay pointer
  always @(*) begin
    queue_head_next = queue_head_reg + {{QUEUE_W - 1{1'b0}}, start_fire};
    queue_tail_next = queue_tail_reg + {{QUEUE_W - 1{1'b0}}, queue_push};
    replay_ptr_next = replay_fire ? replay_index + 1'b1 : replay_ptr_reg;

    // Wake the refused misses also when the oldest leaves and an entry stays free for the next
    freed_next = (finish_valid && !finish_marked) || release_valid ||
        (refused_leave && refused_head && (alloc_valid ? free_second : free_found));
  end

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < MSHR_ENTRIES; e = e + 1) begin
        state_reg[e] <= STATE_FREE;
        link_reg[e] <= {MSHR_W{1'b0}};
        restart_reg[e] <= {RESTART_W{1'b0}};
      end
      for (e = 0; e < REFUSED_DEPTH; e = e + 1) begin
        refused_reg[e] <= {ENTRY_W{1'b0}};
      end
      refused_valid_reg <= {REFUSED_DEPTH{1'b0}};
      queue_head_reg <= {QUEUE_W{1'b0}};
      queue_tail_reg <= {QUEUE_W{1'b0}};
      replay_ptr_reg <= {MSHR_W{1'b0}};
      freed_reg <= 1'b0;
      starve_reg <= 1'b0;
    end else begin
      for (e = 0; e < MSHR_ENTRIES; e = e + 1) begin
        state_reg[e] <= state_next[e];
        link_reg[e] <= link_next[e];
        restart_reg[e] <= restart_next[e];
      end
      for (e = 0; e < REFUSED_DEPTH; e = e + 1) begin
        refused_reg[e] <= refused_next[e];
      end
      refused_valid_reg <= refused_valid_next;
      queue_head_reg <= queue_head_next;
      queue_tail_reg <= queue_tail_next;
      replay_ptr_reg <= replay_ptr_next;
      freed_reg <= freed_next;
      starve_reg <= starve_next;
    end
  end

  // Payload registers
  // Every request in the compare stage writes its payload into the free entry,
  // because the lookup outcome arrives too late for the wide write enables. The
  // entry stays free unless alloc_valid takes it.
  always @(posedge clk) begin
    if (alloc_write && free_found) begin
      port_reg[free_index]   <= alloc_port;
      slot_reg[free_index]   <= alloc_slot;
      vpn_reg[free_index]    <= alloc_vpn;
      access_reg[free_index] <= alloc_access;
      priv_reg[free_index]   <= alloc_priv;
      virt_reg[free_index]   <= alloc_virt;
      ctx_reg[free_index]    <= alloc_ctx;
    end
    for (f = 0; f < MSHR_ENTRIES; f = f + 1) begin
      age_reg[f]   <= age_next[f];
      stale_reg[f] <= stale_next[f];
      cover_reg[f] <= cover_next[f];
    end

    // Replay a marked walk's primary without fill, so that its lookup misses and walks privately
    if (alloc_valid) begin
      nofill_reg[free_index] <= alloc_nofill;
    end else if (finish_valid && finish_marked) begin
      nofill_reg[finish_index] <= 1'b1;
    end
    if (queue_push) begin
      queue_reg[queue_tail_reg[MSHR_W-1:0]] <= push_index;
    end
  end

  assign search_merge = merge_found;
  assign search_merge_index = merge_index;
  assign free_any = alloc_open;

  assign m_replay_valid = replay_found && !rst;
  assign m_replay_index = replay_index;
  assign m_replay_port = port_reg[replay_index];
  assign m_replay_slot = slot_reg[replay_index];
  assign m_replay_vpn = vpn_reg[replay_index];
  assign m_replay_access = access_reg[replay_index];
  assign m_replay_priv = priv_reg[replay_index];
  assign m_replay_virt = virt_reg[replay_index];
  assign m_replay_ctx = ctx_reg[replay_index];
  assign m_replay_nofill = nofill_reg[replay_index];

  assign done_port = port_reg[done_index];
  assign done_slot = slot_reg[done_index];
  assign done_vpn = vpn_reg[done_index];
  assign done_access = access_reg[done_index];
  assign done_priv = priv_reg[done_index];
  assign done_virt = virt_reg[done_index];
  assign done_ctx = ctx_reg[done_index];
  assign done_nofill = nofill_reg[done_index];
  assign done_stale = stale_reg[done_index];
  assign done_cover = cover_reg[done_index];

  assign m_start_valid = !queue_empty && !rst;
  assign m_start_mshr = start_index;
  assign m_start_vpn = vpn_reg[start_index];
  assign m_start_access = access_reg[start_index];
  assign m_start_priv = priv_reg[start_index];
  assign m_start_virt = virt_reg[start_index];
  assign m_start_ctx = ctx_reg[start_index];

  // Start a stale miss without fill, which keeps it out of the walk caches
  // A fence entering in this cycle does not mark the walk that starts, so it counts here.
  assign m_start_nofill = nofill_reg[start_index] || stale_reg[start_index] ||
      enter_stale[start_index];

  assign freed = freed_reg && !rst;
  assign fence_starve = starve_reg && !rst;

endmodule
