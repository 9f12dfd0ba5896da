// Shootdown sequencer

`include "dz_defs.vh"

module dz_shootdown #(
    parameter integer NUM_CORES = 8,
    // Acknowledgement inputs, one per hub of the broadcast tree
    parameter integer NUM_SLICE_HUBS = 2,
    parameter integer NUM_L1_HUBS = 4,
    // Hypervisor fences pass unchanged: without two-stage translation no V=1 entry exists to match
    /* verilator lint_off UNUSEDPARAM */
    parameter integer HYP_EN = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst,

    // Fence channels
    input  wire [                  NUM_CORES-1:0] s_fence_valid,
    output wire [                  NUM_CORES-1:0] s_fence_ready,
    input  wire [ NUM_CORES*`DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input  wire [         NUM_CORES*`DZ_VA_W-1:0] s_fence_addr,
    input  wire [                  NUM_CORES-1:0] s_fence_addr_all,
    input  wire [NUM_CORES*`DZ_FENCE_PAGES_W-1:0] s_fence_pages,
    input  wire [       NUM_CORES*`DZ_ASID_W-1:0] s_fence_asid,
    input  wire [                  NUM_CORES-1:0] s_fence_asid_all,
    input  wire [       NUM_CORES*`DZ_VMID_W-1:0] s_fence_vmid,
    input  wire [                  NUM_CORES-1:0] s_fence_vmid_all,
    output wire [                  NUM_CORES-1:0] s_fence_done,

    // Phase 1: slices
    output wire                         m_slice_valid,
    output wire [ `DZ_FENCE_TYPE_W-1:0] m_slice_type,
    output wire [        `DZ_VPN_W-1:0] m_slice_vpn,
    output wire                         m_slice_addr_all,
    output wire [`DZ_FENCE_RANGE_W-1:0] m_slice_range,
    output wire [       `DZ_ASID_W-1:0] m_slice_asid,
    output wire                         m_slice_asid_all,
    output wire [       `DZ_VMID_W-1:0] m_slice_vmid,
    output wire                         m_slice_vmid_all,
    input  wire [   NUM_SLICE_HUBS-1:0] m_slice_ack,
    input  wire [   NUM_SLICE_HUBS-1:0] m_slice_settle,
    input  wire [   NUM_SLICE_HUBS-1:0] m_slice_starve,

    // Phase 2: L1s
    output wire                         m_l1_valid,
    output wire [ `DZ_FENCE_TYPE_W-1:0] m_l1_type,
    output wire [        `DZ_VPN_W-1:0] m_l1_vpn,
    output wire                         m_l1_addr_all,
    output wire [`DZ_FENCE_RANGE_W-1:0] m_l1_range,
    output wire [       `DZ_ASID_W-1:0] m_l1_asid,
    output wire                         m_l1_asid_all,
    output wire [       `DZ_VMID_W-1:0] m_l1_vmid,
    output wire                         m_l1_vmid_all,
    input  wire [      NUM_L1_HUBS-1:0] m_l1_ack,
    input  wire [      NUM_L1_HUBS-1:0] m_l1_starve,

    // Phase 3: drain
    output wire m_drain_start,
    input  wire m_drain_done,

    // Status
    output wire busy,
    output wire event_fence
);

  // Stream indices: one stream entry per held fence at most
  localparam integer INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam integer DEPTH = 1 << INDEX_W;
  localparam integer PTR_W = INDEX_W + 1;
  localparam integer TYPE_W = `DZ_FENCE_TYPE_W;
  localparam integer VPN_W = `DZ_VPN_W;
  localparam integer RANGE_W = `DZ_FENCE_RANGE_W;
  localparam integer ASID_W = `DZ_ASID_W;
  localparam integer VMID_W = `DZ_VMID_W;
  localparam integer PAGES_W = `DZ_FENCE_PAGES_W;
  localparam integer VA_W = `DZ_VA_W;
  localparam [PAGES_W-1:0] RANGE_MAX = `DZ_FENCE_RANGE_MAX;
  localparam [INDEX_W:0] CORE_COUNT = NUM_CORES[INDEX_W:0];
  localparam integer EVENT_W = $clog2(NUM_CORES + 1) + 1;
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};

  // Held fences
  reg     [           NUM_CORES-1:0] held_reg;
  reg     [           NUM_CORES-1:0] held_next;
  reg     [           NUM_CORES-1:0] streamed_reg;
  reg     [           NUM_CORES-1:0] streamed_next;
  reg     [    NUM_CORES*TYPE_W-1:0] type_reg;
  reg     [     NUM_CORES*VPN_W-1:0] vpn_reg;
  reg     [           NUM_CORES-1:0] addr_all_reg;
  reg     [   NUM_CORES*RANGE_W-1:0] range_reg;
  reg     [    NUM_CORES*ASID_W-1:0] asid_reg;
  reg     [           NUM_CORES-1:0] asid_all_reg;
  reg     [    NUM_CORES*VMID_W-1:0] vmid_reg;
  reg     [           NUM_CORES-1:0] vmid_all_reg;

  // Stream and its in-order counters
  reg     [       DEPTH*INDEX_W-1:0] stream_core_reg;
  reg     [               PTR_W-1:0] head_reg;
  reg     [               PTR_W-1:0] head_next;
  reg     [               PTR_W-1:0] issue_reg;
  reg     [               PTR_W-1:0] issue_next;
  reg     [               PTR_W-1:0] l1_sent_reg;
  reg     [               PTR_W-1:0] l1_sent_next;
  reg     [               PTR_W-1:0] drain_sent_reg;
  reg     [               PTR_W-1:0] drain_sent_next;
  reg     [               PTR_W-1:0] drain_done_reg;
  reg     [               PTR_W-1:0] drain_done_next;
  reg     [NUM_SLICE_HUBS*PTR_W-1:0] slice_ack_reg;
  reg     [NUM_SLICE_HUBS*PTR_W-1:0] slice_ack_next;
  reg     [NUM_SLICE_HUBS*PTR_W-1:0] slice_settle_reg;
  reg     [NUM_SLICE_HUBS*PTR_W-1:0] slice_settle_next;
  reg     [   NUM_L1_HUBS*PTR_W-1:0] l1_ack_reg;
  reg     [   NUM_L1_HUBS*PTR_W-1:0] l1_ack_next;
  reg     [             INDEX_W-1:0] round_robin_reg;
  reg     [             INDEX_W-1:0] round_robin_next;

  // Output registers
  reg                                slice_valid_reg;
  reg     [              TYPE_W-1:0] slice_type_reg;
  reg     [               VPN_W-1:0] slice_vpn_reg;
  reg                                slice_addr_all_reg;
  reg     [             RANGE_W-1:0] slice_range_reg;
  reg     [              ASID_W-1:0] slice_asid_reg;
  reg                                slice_asid_all_reg;
  reg     [              VMID_W-1:0] slice_vmid_reg;
  reg                                slice_vmid_all_reg;
  reg                                l1_valid_reg;
  reg     [              TYPE_W-1:0] l1_type_reg;
  reg     [               VPN_W-1:0] l1_vpn_reg;
  reg                                l1_addr_all_reg;
  reg     [             RANGE_W-1:0] l1_range_reg;
  reg     [              ASID_W-1:0] l1_asid_reg;
  reg                                l1_asid_all_reg;
  reg     [              VMID_W-1:0] l1_vmid_reg;
  reg                                l1_vmid_all_reg;
  reg                                drain_start_reg;
  reg     [           NUM_CORES-1:0] done_reg;
  reg     [           NUM_CORES-1:0] done_next;
  reg                                event_reg;
  reg     [             EVENT_W-1:0] event_count_reg;
  reg     [             EVENT_W-1:0] event_count_next;

  wire    [           NUM_CORES-1:0] accept;
  wire                               starve;

  reg                                issue_fire;
  reg     [             INDEX_W-1:0] issue_core;
  reg                                l1_fire;
  reg                                drain_fire;
  reg                                done_fire;
  reg     [             INDEX_W-1:0] l1_core;
  reg     [             INDEX_W-1:0] head_core;
  reg     [             INDEX_W-1:0] candidate;
  integer                            core;
  integer                            event_core;
  integer                            step;
  integer                            ack_slice_hub;
  integer                            ack_hub;
  integer                            settle_hub;
  integer                            count_slice_hub;
  integer                            count_hub;

  // Accept a fence while none is held and no L1 or slice starves
  // A starvation flag reaches this point through one hub register, so the guard takes hold one
  // cycle later than at its source. The fences accepted in that cycle are among the at most NUM_CORES held.
  // Ready stays low in the cycle of the done pulse too, so the issuer's next fence is taken only
  // after its previous one has been answered.
  assign starve = (|m_l1_starve) || (|m_slice_starve);
  assign s_fence_ready = rst || starve ? {NUM_CORES{1'b0}} : ~held_reg & ~done_reg;
  assign accept = s_fence_valid & s_fence_ready;

  // Pick the next held fence round robin
  always @(*) begin
    issue_fire = 1'b0;
    issue_core = {INDEX_W{1'b0}};
    candidate  = {INDEX_W{1'b0}};
    for (step = 0; step < DEPTH; step = step + 1) begin
      candidate = round_robin_reg + step[INDEX_W-1:0];
      if (!issue_fire && {1'b0, candidate} < CORE_COUNT && held_reg[candidate] && !streamed_reg[candidate]) begin
        issue_fire = 1'b1;
        issue_core = candidate;
      end
    end
  end

  // Phase 2 once every slice has acknowledged
  always @(*) begin
    l1_fire = l1_sent_reg != issue_reg;
    for (ack_slice_hub = 0; ack_slice_hub < NUM_SLICE_HUBS; ack_slice_hub = ack_slice_hub + 1) begin
      if (slice_ack_reg[ack_slice_hub*PTR_W+:PTR_W] == l1_sent_reg) l1_fire = 1'b0;
    end
    l1_core = stream_core_reg[l1_sent_reg[INDEX_W-1:0]*INDEX_W+:INDEX_W];
  end

  // Drain once every L1 has acknowledged
  always @(*) begin
    drain_fire = drain_sent_reg != l1_sent_reg;
    for (ack_hub = 0; ack_hub < NUM_L1_HUBS; ack_hub = ack_hub + 1) begin
      if (l1_ack_reg[ack_hub*PTR_W+:PTR_W] == drain_sent_reg) drain_fire = 1'b0;
    end
  end

  // Done once drained and settled by every slice
  always @(*) begin
    done_fire = drain_done_reg != head_reg;
    for (settle_hub = 0; settle_hub < NUM_SLICE_HUBS; settle_hub = settle_hub + 1) begin
      if (slice_settle_reg[settle_hub*PTR_W+:PTR_W] == head_reg) done_fire = 1'b0;
    end
    head_core = stream_core_reg[head_reg[INDEX_W-1:0]*INDEX_W+:INDEX_W];
  end

  // Next state of the held fences and the stream
  always @(*) begin
    held_next = held_reg | accept;
    streamed_next = streamed_reg;
    round_robin_next = round_robin_reg;
    done_next = {NUM_CORES{1'b0}};
    if (issue_fire) begin
      streamed_next[issue_core] = 1'b1;
      round_robin_next = issue_core + {{(INDEX_W - 1) {1'b0}}, 1'b1};
    end
    if (done_fire) begin
      held_next[head_core] = 1'b0;
      streamed_next[head_core] = 1'b0;
      done_next[head_core] = 1'b1;
    end

    head_next = head_reg + {{(PTR_W - 1) {1'b0}}, done_fire};
    issue_next = issue_reg + {{(PTR_W - 1) {1'b0}}, issue_fire};
    l1_sent_next = l1_sent_reg + {{(PTR_W - 1) {1'b0}}, l1_fire};
    drain_sent_next = drain_sent_reg + {{(PTR_W - 1) {1'b0}}, drain_fire};
    drain_done_next = drain_done_reg + {{(PTR_W - 1) {1'b0}}, m_drain_done};
    for (
        count_slice_hub = 0; count_slice_hub < NUM_SLICE_HUBS; count_slice_hub = count_slice_hub + 1
    ) begin
      slice_ack_next[count_slice_hub*PTR_W+:PTR_W] = slice_ack_reg[count_slice_hub*PTR_W+:PTR_W] +
          (m_slice_ack[count_slice_hub] ? PTR_ONE : {PTR_W{1'b0}});
      slice_settle_next[count_slice_hub*PTR_W+:PTR_W] = slice_settle_reg[count_slice_hub*PTR_W+:PTR_W] +
          (m_slice_settle[count_slice_hub] ? PTR_ONE : {PTR_W{1'b0}});
    end
    for (count_hub = 0; count_hub < NUM_L1_HUBS; count_hub = count_hub + 1) begin
      l1_ack_next[count_hub*PTR_W+:PTR_W] = l1_ack_reg[count_hub*PTR_W+:PTR_W] +
          (m_l1_ack[count_hub] ? PTR_ONE : {PTR_W{1'b0}});
    end
  end

  // Count accepted fences, one event pulse each
  always @(*) begin
    event_count_next = event_count_reg - {{(EVENT_W - 1) {1'b0}}, event_reg};
    for (event_core = 0; event_core < NUM_CORES; event_core = event_core + 1) begin
      event_count_next = event_count_next + {{(EVENT_W - 1) {1'b0}}, accept[event_core]};
    end
  end

  // Control state
  always @(posedge clk) begin
    if (rst) begin
      held_reg <= {NUM_CORES{1'b0}};
      streamed_reg <= {NUM_CORES{1'b0}};
      round_robin_reg <= {INDEX_W{1'b0}};
      head_reg <= {PTR_W{1'b0}};
      issue_reg <= {PTR_W{1'b0}};
      l1_sent_reg <= {PTR_W{1'b0}};
      drain_sent_reg <= {PTR_W{1'b0}};
      drain_done_reg <= {PTR_W{1'b0}};
      slice_ack_reg <= {(NUM_SLICE_HUBS * PTR_W) {1'b0}};
      slice_settle_reg <= {(NUM_SLICE_HUBS * PTR_W) {1'b0}};
      l1_ack_reg <= {(NUM_L1_HUBS * PTR_W) {1'b0}};
      slice_valid_reg <= 1'b0;
      l1_valid_reg <= 1'b0;
      drain_start_reg <= 1'b0;
      done_reg <= {NUM_CORES{1'b0}};
      event_reg <= 1'b0;
      event_count_reg <= {EVENT_W{1'b0}};
    end else begin
      held_reg <= held_next;
      streamed_reg <= streamed_next;
      round_robin_reg <= round_robin_next;
      head_reg <= head_next;
      issue_reg <= issue_next;
      l1_sent_reg <= l1_sent_next;
      drain_sent_reg <= drain_sent_next;
      drain_done_reg <= drain_done_next;
      slice_ack_reg <= slice_ack_next;
      slice_settle_reg <= slice_settle_next;
      l1_ack_reg <= l1_ack_next;
      slice_valid_reg <= issue_fire;
      l1_valid_reg <= l1_fire;
      drain_start_reg <= drain_fire;
      done_reg <= done_next;
      event_reg <= event_count_next != {EVENT_W{1'b0}};
      event_count_reg <= event_count_next;
    end
  end

  // Normalize an accepted fence
  always @(posedge clk) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (accept[core]) begin
        type_reg[core*TYPE_W+:TYPE_W] <= s_fence_type[core*TYPE_W+:TYPE_W];
        vpn_reg[core*VPN_W+:VPN_W] <= s_fence_addr[core*VA_W+`DZ_OFFSET_W+:VPN_W];
        asid_reg[core*ASID_W+:ASID_W] <= s_fence_asid[core*ASID_W+:ASID_W];
        vmid_reg[core*VMID_W+:VMID_W] <= s_fence_vmid[core*VMID_W+:VMID_W];

        // Count 0 means one page, more than the maximum means every page
        if (s_fence_addr_all[core] || s_fence_pages[core*PAGES_W+:PAGES_W] > RANGE_MAX) begin
          addr_all_reg[core] <= 1'b1;
          range_reg[core*RANGE_W+:RANGE_W] <= RANGE_MAX[RANGE_W-1:0];
        end else if (s_fence_pages[core*PAGES_W+:PAGES_W] == {PAGES_W{1'b0}}) begin
          addr_all_reg[core] <= 1'b0;
          range_reg[core*RANGE_W+:RANGE_W] <= {{(RANGE_W - 1) {1'b0}}, 1'b1};
        end else begin
          addr_all_reg[core] <= 1'b0;
          range_reg[core*RANGE_W+:RANGE_W] <= s_fence_pages[core*PAGES_W+:RANGE_W];
        end

        // Drop the fields the type ignores
        asid_all_reg[core] <= s_fence_asid_all[core] ||
            s_fence_type[core*TYPE_W+:TYPE_W] == `DZ_FENCE_HGVMA;
        vmid_all_reg[core] <= s_fence_vmid_all[core] &&
            s_fence_type[core*TYPE_W+:TYPE_W] != `DZ_FENCE_HVVMA;
      end
    end
  end

  // Stream entry and descriptor registers
  always @(posedge clk) begin
    if (issue_fire) begin
      stream_core_reg[issue_reg[INDEX_W-1:0]*INDEX_W+:INDEX_W] <= issue_core;
      slice_type_reg <= type_reg[issue_core*TYPE_W+:TYPE_W];
      slice_vpn_reg <= vpn_reg[issue_core*VPN_W+:VPN_W];
      slice_addr_all_reg <= addr_all_reg[issue_core];
      slice_range_reg <= range_reg[issue_core*RANGE_W+:RANGE_W];
      slice_asid_reg <= asid_reg[issue_core*ASID_W+:ASID_W];
      slice_asid_all_reg <= asid_all_reg[issue_core];
      slice_vmid_reg <= vmid_reg[issue_core*VMID_W+:VMID_W];
      slice_vmid_all_reg <= vmid_all_reg[issue_core];
    end
    if (l1_fire) begin
      l1_type_reg <= type_reg[l1_core*TYPE_W+:TYPE_W];
      l1_vpn_reg <= vpn_reg[l1_core*VPN_W+:VPN_W];
      l1_addr_all_reg <= addr_all_reg[l1_core];
      l1_range_reg <= range_reg[l1_core*RANGE_W+:RANGE_W];
      l1_asid_reg <= asid_reg[l1_core*ASID_W+:ASID_W];
      l1_asid_all_reg <= asid_all_reg[l1_core];
      l1_vmid_reg <= vmid_reg[l1_core*VMID_W+:VMID_W];
      l1_vmid_all_reg <= vmid_all_reg[l1_core];
    end
  end

  // Outputs, held low in reset
  assign m_slice_valid = slice_valid_reg && !rst;
  assign m_slice_type = slice_type_reg;
  assign m_slice_vpn = slice_vpn_reg;
  assign m_slice_addr_all = slice_addr_all_reg;
  assign m_slice_range = slice_range_reg;
  assign m_slice_asid = slice_asid_reg;
  assign m_slice_asid_all = slice_asid_all_reg;
  assign m_slice_vmid = slice_vmid_reg;
  assign m_slice_vmid_all = slice_vmid_all_reg;

  assign m_l1_valid = l1_valid_reg && !rst;
  assign m_l1_type = l1_type_reg;
  assign m_l1_vpn = l1_vpn_reg;
  assign m_l1_addr_all = l1_addr_all_reg;
  assign m_l1_range = l1_range_reg;
  assign m_l1_asid = l1_asid_reg;
  assign m_l1_asid_all = l1_asid_all_reg;
  assign m_l1_vmid = l1_vmid_reg;
  assign m_l1_vmid_all = l1_vmid_all_reg;

  assign m_drain_start = drain_start_reg && !rst;
  assign s_fence_done = rst ? {NUM_CORES{1'b0}} : done_reg;
  assign busy = |held_reg;
  assign event_fence = event_reg && !rst;

endmodule
