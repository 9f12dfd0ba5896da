// Shootdown sequencer checker

`include "dz_defs.vh"

module dz_shootdown_chk #(
    parameter integer NUM_CORES = 8,
    parameter integer NUM_SLICE_HUBS = 4,
    parameter integer NUM_L1_HUBS = 16
) (
    input wire clk,
    input wire rst,

    input wire [                 NUM_CORES-1:0] s_fence_valid,
    input wire [                 NUM_CORES-1:0] s_fence_ready,
    input wire [NUM_CORES*`DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input wire [                 NUM_CORES-1:0] s_fence_done,

    input wire                         m_slice_valid,
    input wire [ `DZ_FENCE_TYPE_W-1:0] m_slice_type,
    input wire [        `DZ_VPN_W-1:0] m_slice_vpn,
    input wire                         m_slice_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] m_slice_range,
    input wire [       `DZ_ASID_W-1:0] m_slice_asid,
    input wire                         m_slice_asid_all,
    input wire [       `DZ_VMID_W-1:0] m_slice_vmid,
    input wire                         m_slice_vmid_all,
    input wire [   NUM_SLICE_HUBS-1:0] m_slice_ack,
    input wire [   NUM_SLICE_HUBS-1:0] m_slice_settle,
    input wire [   NUM_SLICE_HUBS-1:0] m_slice_starve,

    input wire                         m_l1_valid,
    input wire [ `DZ_FENCE_TYPE_W-1:0] m_l1_type,
    input wire [        `DZ_VPN_W-1:0] m_l1_vpn,
    input wire                         m_l1_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] m_l1_range,
    input wire [       `DZ_ASID_W-1:0] m_l1_asid,
    input wire                         m_l1_asid_all,
    input wire [       `DZ_VMID_W-1:0] m_l1_vmid,
    input wire                         m_l1_vmid_all,
    input wire [      NUM_L1_HUBS-1:0] m_l1_ack,
    input wire [      NUM_L1_HUBS-1:0] m_l1_starve,

    input wire m_drain_start,
    input wire m_drain_done,
    input wire busy,
    input wire event_fence
);

  // Count the stream in 32 bits, because the ordered compares below would fail once a count wraps
  localparam integer COUNT_W = 32;
  localparam integer DESC_W = `DZ_FENCE_TYPE_W + `DZ_VPN_W + 1 + `DZ_FENCE_RANGE_W +
      `DZ_ASID_W + 1 + `DZ_VMID_W + 1;

  // Port-level counts of the stream
  logic [  COUNT_W-1:0] slice_sent;
  logic [  COUNT_W-1:0] l1_sent;
  logic [  COUNT_W-1:0] drain_sent;
  logic [  COUNT_W-1:0] drain_done;
  logic [  COUNT_W-1:0] done_count;
  logic [  COUNT_W-1:0] accept_count;
  logic [  COUNT_W-1:0] event_count;
  logic [  COUNT_W-1:0] slice_acks     [NUM_SLICE_HUBS];
  logic [  COUNT_W-1:0] slice_settles  [NUM_SLICE_HUBS];
  logic [  COUNT_W-1:0] l1_acks        [   NUM_L1_HUBS];
  logic [NUM_CORES-1:0] pending;
  logic [   DESC_W-1:0] descriptors    [     NUM_CORES];

  wire  [   DESC_W-1:0] slice_desc;
  wire  [   DESC_W-1:0] l1_desc;
  wire  [NUM_CORES-1:0] accept;
  logic                 slices_acked;
  logic                 slices_settled;
  logic                 l1s_acked;
  logic                 acks_in_range;
  logic                 bad_type;

  assign slice_desc = {
    m_slice_type,
    m_slice_vpn,
    m_slice_addr_all,
    m_slice_range,
    m_slice_asid,
    m_slice_asid_all,
    m_slice_vmid,
    m_slice_vmid_all
  };
  assign l1_desc = {
    m_l1_type,
    m_l1_vpn,
    m_l1_addr_all,
    m_l1_range,
    m_l1_asid,
    m_l1_asid_all,
    m_l1_vmid,
    m_l1_vmid_all
  };
  assign accept = s_fence_valid & s_fence_ready;

  // Summaries over every destination
  always_comb begin
    bad_type = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (s_fence_valid[c] && s_fence_type[c*`DZ_FENCE_TYPE_W+:`DZ_FENCE_TYPE_W] == 2'd3)
        bad_type = 1'b1;
    end
    slices_acked   = 1'b1;
    slices_settled = 1'b1;
    acks_in_range  = 1'b1;
    for (int s = 0; s < NUM_SLICE_HUBS; s++) begin
      if (slice_acks[s] <= l1_sent) slices_acked = 1'b0;
      if (slice_settles[s] <= done_count) slices_settled = 1'b0;
      if (m_slice_ack[s] && slice_acks[s] >= slice_sent) acks_in_range = 1'b0;
      if (m_slice_settle[s] && slice_settles[s] >= slice_sent) acks_in_range = 1'b0;
    end
    l1s_acked = 1'b1;
    for (int p = 0; p < NUM_L1_HUBS; p++) begin
      if (l1_acks[p] <= drain_sent) l1s_acked = 1'b0;
      if (m_l1_ack[p] && l1_acks[p] >= l1_sent) acks_in_range = 1'b0;
    end
  end

  // Track the stream from the ports
  always_ff @(posedge clk) begin
    if (rst) begin
      slice_sent <= '0;
      l1_sent <= '0;
      drain_sent <= '0;
      drain_done <= '0;
      done_count <= '0;
      accept_count <= '0;
      event_count <= '0;
      pending <= '0;
      for (int s = 0; s < NUM_SLICE_HUBS; s++) begin
        slice_acks[s] <= '0;
        slice_settles[s] <= '0;
      end
      for (int p = 0; p < NUM_L1_HUBS; p++) l1_acks[p] <= '0;
    end else begin
      if (m_slice_valid) begin
        descriptors[32'(slice_sent)%NUM_CORES] <= slice_desc;
        slice_sent <= slice_sent + 1'b1;
      end
      if (m_l1_valid) l1_sent <= l1_sent + 1'b1;
      if (m_drain_start) drain_sent <= drain_sent + 1'b1;
      if (m_drain_done) drain_done <= drain_done + 1'b1;
      if (|s_fence_done) done_count <= done_count + 1'b1;
      accept_count <= accept_count + COUNT_W'($countones(accept));
      if (event_fence) event_count <= event_count + 1'b1;
      pending <= (pending | accept) & ~s_fence_done;
      for (int s = 0; s < NUM_SLICE_HUBS; s++) begin
        if (m_slice_ack[s]) slice_acks[s] <= slice_acks[s] + 1'b1;
        if (m_slice_settle[s]) slice_settles[s] <= slice_settles[s] + 1'b1;
      end
      for (int p = 0; p < NUM_L1_HUBS; p++) begin
        if (m_l1_ack[p]) l1_acks[p] <= l1_acks[p] + 1'b1;
      end
    end
  end

  // Reset holds every ready and valid low
  reset_quiet :
  assert property (@(posedge clk) rst |->
      s_fence_ready == '0 && !m_slice_valid && !m_l1_valid && !m_drain_start &&
      s_fence_done == '0 && !event_fence);

  // Fence channel
  one_fence_per_core :
  assert property (@(posedge clk) disable iff (rst) (pending & accept) == '0);
  done_only_when_pending :
  assert property (@(posedge clk) disable iff (rst) (s_fence_done & ~pending) == '0);
  one_done_per_cycle :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_fence_done));
  no_accept_while_starving :
  assert property (@(posedge clk) disable iff (rst) |m_l1_starve |-> accept == '0);
  no_accept_while_slice_starving :
  assert property (@(posedge clk) disable iff (rst) |m_slice_starve |-> accept == '0);
  ready_only_when_free :
  assert property (@(posedge clk) disable iff (rst) (pending & ~s_fence_done & s_fence_ready) == '0);
  busy_while_pending :
  assert property (@(posedge clk) disable iff (rst) (pending & ~s_fence_done) != '0 |-> busy);
  event_per_accept :
  assert property (@(posedge clk) disable iff (rst) |accept |=> event_fence);
  events_never_pass_accepts :
  assert property (@(posedge clk) disable iff (rst) event_fence |-> event_count < accept_count);
  known_fence_type :
  assert property (@(posedge clk) disable iff (rst) !bad_type);

  // Counted acknowledgements
  acks_never_pass_descriptors :
  assert property (@(posedge clk) disable iff (rst) acks_in_range);
  drain_done_never_passes_start :
  assert property (@(posedge clk) disable iff (rst) m_drain_done |-> drain_done < drain_sent);
  stream_within_held_fences :
  assert property (@(posedge clk) disable iff (rst) 32'(slice_sent - done_count) <= NUM_CORES);

  // Phases in order
  phase_two_after_every_slice :
  assert property (@(posedge clk) disable iff (rst) m_l1_valid |-> slices_acked);
  phase_two_in_stream_order :
  assert property (@(posedge clk) disable iff (rst)
      m_l1_valid |-> l1_desc == descriptors[32'(l1_sent)%NUM_CORES]);
  phase_two_never_passes_phase_one :
  assert property (@(posedge clk) disable iff (rst) m_l1_valid |-> l1_sent < slice_sent);
  drain_after_every_l1 :
  assert property (@(posedge clk) disable iff (rst) m_drain_start |-> l1s_acked);
  done_after_drain_and_settle :
  assert property (@(posedge clk) disable iff (rst)
      |s_fence_done |-> done_count < drain_done && slices_settled);

endmodule

bind dz_shootdown dz_shootdown_chk #(
    .NUM_CORES(NUM_CORES),
    .NUM_SLICE_HUBS(NUM_SLICE_HUBS),
    .NUM_L1_HUBS(NUM_L1_HUBS)
) checker_inst (
    .clk             (clk),
    .rst             (rst),
    .s_fence_valid   (s_fence_valid),
    .s_fence_ready   (s_fence_ready),
    .s_fence_type    (s_fence_type),
    .s_fence_done    (s_fence_done),
    .m_slice_valid   (m_slice_valid),
    .m_slice_type    (m_slice_type),
    .m_slice_vpn     (m_slice_vpn),
    .m_slice_addr_all(m_slice_addr_all),
    .m_slice_range   (m_slice_range),
    .m_slice_asid    (m_slice_asid),
    .m_slice_asid_all(m_slice_asid_all),
    .m_slice_vmid    (m_slice_vmid),
    .m_slice_vmid_all(m_slice_vmid_all),
    .m_slice_ack     (m_slice_ack),
    .m_slice_settle  (m_slice_settle),
    .m_slice_starve  (m_slice_starve),
    .m_l1_valid      (m_l1_valid),
    .m_l1_type       (m_l1_type),
    .m_l1_vpn        (m_l1_vpn),
    .m_l1_addr_all   (m_l1_addr_all),
    .m_l1_range      (m_l1_range),
    .m_l1_asid       (m_l1_asid),
    .m_l1_asid_all   (m_l1_asid_all),
    .m_l1_vmid       (m_l1_vmid),
    .m_l1_vmid_all   (m_l1_vmid_all),
    .m_l1_ack        (m_l1_ack),
    .m_l1_starve     (m_l1_starve),
    .m_drain_start   (m_drain_start),
    .m_drain_done    (m_drain_done),
    .busy            (busy),
    .event_fence     (event_fence)
);
