// Shootdown sequencer and broadcast tree

`include "dz_defs.vh"

module dz_fence_tree #(
    parameter integer NUM_CORES = 8,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer HUB_CORES = 2,
    parameter integer HUB_SLICES = 2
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

    // Phase 1, one descriptor bus per slice
    output wire [                  NUM_SLICES-1:0] m_slice_valid,
    output wire [ NUM_SLICES*`DZ_FENCE_TYPE_W-1:0] m_slice_type,
    output wire [        NUM_SLICES*`DZ_VPN_W-1:0] m_slice_vpn,
    output wire [                  NUM_SLICES-1:0] m_slice_addr_all,
    output wire [NUM_SLICES*`DZ_FENCE_RANGE_W-1:0] m_slice_range,
    output wire [       NUM_SLICES*`DZ_ASID_W-1:0] m_slice_asid,
    output wire [                  NUM_SLICES-1:0] m_slice_asid_all,
    output wire [       NUM_SLICES*`DZ_VMID_W-1:0] m_slice_vmid,
    output wire [                  NUM_SLICES-1:0] m_slice_vmid_all,
    input  wire [                  NUM_SLICES-1:0] m_slice_ack,
    input  wire [                  NUM_SLICES-1:0] m_slice_settle,
    input  wire [                  NUM_SLICES-1:0] m_slice_starve,

    // Phase 2, one descriptor bus per L1, port 2c+side of core c
    output wire [                  2*NUM_CORES-1:0] m_l1_valid,
    output wire [ 2*NUM_CORES*`DZ_FENCE_TYPE_W-1:0] m_l1_type,
    output wire [        2*NUM_CORES*`DZ_VPN_W-1:0] m_l1_vpn,
    output wire [                  2*NUM_CORES-1:0] m_l1_addr_all,
    output wire [2*NUM_CORES*`DZ_FENCE_RANGE_W-1:0] m_l1_range,
    output wire [       2*NUM_CORES*`DZ_ASID_W-1:0] m_l1_asid,
    output wire [                  2*NUM_CORES-1:0] m_l1_asid_all,
    output wire [       2*NUM_CORES*`DZ_VMID_W-1:0] m_l1_vmid,
    output wire [                  2*NUM_CORES-1:0] m_l1_vmid_all,
    input  wire [                  2*NUM_CORES-1:0] m_l1_ack,
    input  wire [                  2*NUM_CORES-1:0] m_l1_starve,

    // Phase 3: drain
    output wire m_drain_start,
    input  wire m_drain_done,

    // Status
    output wire busy,
    output wire event_fence
);

  // Tree shape
  localparam integer NUM_PORTS = 2 * NUM_CORES;
  localparam integer CORES_PER_HUB = (HUB_CORES < NUM_CORES) ? HUB_CORES : NUM_CORES;
  localparam integer PORTS_PER_HUB = 2 * CORES_PER_HUB;
  localparam integer NUM_L1_HUBS = NUM_CORES / CORES_PER_HUB;
  localparam integer SLICES_PER_HUB = (HUB_SLICES < NUM_SLICES) ? HUB_SLICES : NUM_SLICES;
  localparam integer NUM_SLICE_HUBS = NUM_SLICES / SLICES_PER_HUB;

  // Hub counters hold at most one acknowledgement per fence in the stream
  localparam integer INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam integer COUNT_W = INDEX_W + 1;

  // Descriptor layout
  localparam integer TYPE_W = `DZ_FENCE_TYPE_W;
  localparam integer VPN_W = `DZ_VPN_W;
  localparam integer RANGE_W = `DZ_FENCE_RANGE_W;
  localparam integer ASID_W = `DZ_ASID_W;
  localparam integer VMID_W = `DZ_VMID_W;
  localparam integer VMID_ALL_BIT = 0;
  localparam integer VMID_LO = VMID_ALL_BIT + 1;
  localparam integer ASID_ALL_BIT = VMID_LO + VMID_W;
  localparam integer ASID_LO = ASID_ALL_BIT + 1;
  localparam integer RANGE_LO = ASID_LO + ASID_W;
  localparam integer ADDR_ALL_BIT = RANGE_LO + RANGE_W;
  localparam integer VPN_LO = ADDR_ALL_BIT + 1;
  localparam integer TYPE_LO = VPN_LO + VPN_W;
  localparam integer DESC_W = TYPE_LO + TYPE_W;

  // Sequencer outputs
  wire                             root_slice_valid;
  wire [               TYPE_W-1:0] root_slice_type;
  wire [                VPN_W-1:0] root_slice_vpn;
  wire                             root_slice_addr_all;
  wire [              RANGE_W-1:0] root_slice_range;
  wire [               ASID_W-1:0] root_slice_asid;
  wire                             root_slice_asid_all;
  wire [               VMID_W-1:0] root_slice_vmid;
  wire                             root_slice_vmid_all;
  wire                             root_l1_valid;
  wire [               TYPE_W-1:0] root_l1_type;
  wire [                VPN_W-1:0] root_l1_vpn;
  wire                             root_l1_addr_all;
  wire [              RANGE_W-1:0] root_l1_range;
  wire [               ASID_W-1:0] root_l1_asid;
  wire                             root_l1_asid_all;
  wire [               VMID_W-1:0] root_l1_vmid;
  wire                             root_l1_vmid_all;
  wire [               DESC_W-1:0] root_slice_desc;
  wire [               DESC_W-1:0] root_l1_desc;

  // Hub outputs
  wire [       NUM_SLICE_HUBS-1:0] slice_hub_valid;
  wire [NUM_SLICE_HUBS*DESC_W-1:0] slice_hub_desc;
  wire [       NUM_SLICE_HUBS-1:0] slice_hub_ack;
  wire [       NUM_SLICE_HUBS-1:0] slice_hub_settle;
  wire [          NUM_L1_HUBS-1:0] l1_hub_valid;
  wire [   NUM_L1_HUBS*DESC_W-1:0] l1_hub_desc;
  wire [          NUM_L1_HUBS-1:0] l1_hub_ack;
  wire [          NUM_L1_HUBS-1:0] l1_hub_starve;
  wire [       NUM_SLICE_HUBS-1:0] slice_hub_starve;

  // Sequencer
  dz_shootdown #(
      .NUM_CORES     (NUM_CORES),
      .NUM_SLICE_HUBS(NUM_SLICE_HUBS),
      .NUM_L1_HUBS   (NUM_L1_HUBS),
      .HYP_EN        (HYP_EN)
  ) u_sequencer (
      .clk(clk),
      .rst(rst),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .s_fence_type(s_fence_type),
      .s_fence_addr(s_fence_addr),
      .s_fence_addr_all(s_fence_addr_all),
      .s_fence_pages(s_fence_pages),
      .s_fence_asid(s_fence_asid),
      .s_fence_asid_all(s_fence_asid_all),
      .s_fence_vmid(s_fence_vmid),
      .s_fence_vmid_all(s_fence_vmid_all),
      .s_fence_done(s_fence_done),
      .m_slice_valid(root_slice_valid),
      .m_slice_type(root_slice_type),
      .m_slice_vpn(root_slice_vpn),
      .m_slice_addr_all(root_slice_addr_all),
      .m_slice_range(root_slice_range),
      .m_slice_asid(root_slice_asid),
      .m_slice_asid_all(root_slice_asid_all),
      .m_slice_vmid(root_slice_vmid),
      .m_slice_vmid_all(root_slice_vmid_all),
      .m_slice_ack(slice_hub_ack),
      .m_slice_settle(slice_hub_settle),
      .m_slice_starve(slice_hub_starve),
      .m_l1_valid(root_l1_valid),
      .m_l1_type(root_l1_type),
      .m_l1_vpn(root_l1_vpn),
      .m_l1_addr_all(root_l1_addr_all),
      .m_l1_range(root_l1_range),
      .m_l1_asid(root_l1_asid),
      .m_l1_asid_all(root_l1_asid_all),
      .m_l1_vmid(root_l1_vmid),
      .m_l1_vmid_all(root_l1_vmid_all),
      .m_l1_ack(l1_hub_ack),
      .m_l1_starve(l1_hub_starve),
      .m_drain_start(m_drain_start),
      .m_drain_done(m_drain_done),
      .busy(busy),
      .event_fence(event_fence)
  );

  // Pack the descriptors
  assign root_slice_desc = {
    root_slice_type,
    root_slice_vpn,
    root_slice_addr_all,
    root_slice_range,
    root_slice_asid,
    root_slice_asid_all,
    root_slice_vmid,
    root_slice_vmid_all
  };
  assign root_l1_desc = {
    root_l1_type,
    root_l1_vpn,
    root_l1_addr_all,
    root_l1_range,
    root_l1_asid,
    root_l1_asid_all,
    root_l1_vmid,
    root_l1_vmid_all
  };

  // Slice hubs, acknowledge and settle lanes and starvation flags
  genvar hub;
  genvar slice;
  genvar port;
  generate
    for (hub = 0; hub < NUM_SLICE_HUBS; hub = hub + 1) begin : g_slice_hub
      dz_fence_hub #(
          .NUM_CHILDREN(SLICES_PER_HUB),
          .NUM_LANES(2),
          .DESC_W(DESC_W),
          .COUNT_W(COUNT_W)
      ) u_hub (
          .clk(clk),
          .rst(rst),
          .s_desc_valid(root_slice_valid),
          .s_desc(root_slice_desc),
          .s_ack({slice_hub_settle[hub], slice_hub_ack[hub]}),
          .s_starve(slice_hub_starve[hub]),
          .m_desc_valid(slice_hub_valid[hub]),
          .m_desc(slice_hub_desc[hub*DESC_W+:DESC_W]),
          .m_ack({
            m_slice_settle[hub*SLICES_PER_HUB+:SLICES_PER_HUB],
            m_slice_ack[hub*SLICES_PER_HUB+:SLICES_PER_HUB]
          }),
          .m_starve(m_slice_starve[hub*SLICES_PER_HUB+:SLICES_PER_HUB])
      );
    end

    // L1 hubs, one acknowledge lane
    for (hub = 0; hub < NUM_L1_HUBS; hub = hub + 1) begin : g_l1_hub
      dz_fence_hub #(
          .NUM_CHILDREN(PORTS_PER_HUB),
          .NUM_LANES(1),
          .DESC_W(DESC_W),
          .COUNT_W(COUNT_W)
      ) u_hub (
          .clk(clk),
          .rst(rst),
          .s_desc_valid(root_l1_valid),
          .s_desc(root_l1_desc),
          .s_ack(l1_hub_ack[hub]),
          .s_starve(l1_hub_starve[hub]),
          .m_desc_valid(l1_hub_valid[hub]),
          .m_desc(l1_hub_desc[hub*DESC_W+:DESC_W]),
          .m_ack(m_l1_ack[hub*PORTS_PER_HUB+:PORTS_PER_HUB]),
          .m_starve(m_l1_starve[hub*PORTS_PER_HUB+:PORTS_PER_HUB])
      );
    end

    // Unpack each slice's descriptor from its hub
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice_leaf
      localparam integer SOURCE = (slice / SLICES_PER_HUB) * DESC_W;
      assign m_slice_valid[slice] = slice_hub_valid[slice/SLICES_PER_HUB];
      assign m_slice_type[slice*TYPE_W+:TYPE_W] = slice_hub_desc[SOURCE+TYPE_LO+:TYPE_W];
      assign m_slice_vpn[slice*VPN_W+:VPN_W] = slice_hub_desc[SOURCE+VPN_LO+:VPN_W];
      assign m_slice_addr_all[slice] = slice_hub_desc[SOURCE+ADDR_ALL_BIT];
      assign m_slice_range[slice*RANGE_W+:RANGE_W] = slice_hub_desc[SOURCE+RANGE_LO+:RANGE_W];
      assign m_slice_asid[slice*ASID_W+:ASID_W] = slice_hub_desc[SOURCE+ASID_LO+:ASID_W];
      assign m_slice_asid_all[slice] = slice_hub_desc[SOURCE+ASID_ALL_BIT];
      assign m_slice_vmid[slice*VMID_W+:VMID_W] = slice_hub_desc[SOURCE+VMID_LO+:VMID_W];
      assign m_slice_vmid_all[slice] = slice_hub_desc[SOURCE+VMID_ALL_BIT];
    end

    // Unpack each L1's descriptor from its hub
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_l1_leaf
      localparam integer SOURCE = (port / PORTS_PER_HUB) * DESC_W;
      assign m_l1_valid[port] = l1_hub_valid[port/PORTS_PER_HUB];
      assign m_l1_type[port*TYPE_W+:TYPE_W] = l1_hub_desc[SOURCE+TYPE_LO+:TYPE_W];
      assign m_l1_vpn[port*VPN_W+:VPN_W] = l1_hub_desc[SOURCE+VPN_LO+:VPN_W];
      assign m_l1_addr_all[port] = l1_hub_desc[SOURCE+ADDR_ALL_BIT];
      assign m_l1_range[port*RANGE_W+:RANGE_W] = l1_hub_desc[SOURCE+RANGE_LO+:RANGE_W];
      assign m_l1_asid[port*ASID_W+:ASID_W] = l1_hub_desc[SOURCE+ASID_LO+:ASID_W];
      assign m_l1_asid_all[port] = l1_hub_desc[SOURCE+ASID_ALL_BIT];
      assign m_l1_vmid[port*VMID_W+:VMID_W] = l1_hub_desc[SOURCE+VMID_LO+:VMID_W];
      assign m_l1_vmid_all[port] = l1_hub_desc[SOURCE+VMID_ALL_BIT];
    end
  endgenerate

endmodule
