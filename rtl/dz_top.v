// Desenzano-TLB top level

`include "dz_defs.vh"

module dz_top #(
    parameter integer NUM_CORES = 8,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer PARITY_EN = 1,
    parameter integer TAG_W = 6,
    parameter integer ITLB_ENTRIES = 32,
    parameter integer DTLB_ENTRIES = 48,
    parameter integer SET_BITS = 8,
    parameter integer SP_ENTRIES = 32,
    parameter integer MSHR_ENTRIES = 16,
    parameter integer S1WC_ENTRIES = 32,
    parameter integer GWC_ENTRIES = 32,
    parameter integer NTLB_ENTRIES = 64,
    parameter integer FILTER_ENTRIES = 4,
    parameter integer FENCE_HUB_CORES = 2,
    parameter integer FENCE_HUB_SLICES = 2
) (
    input wire clk,
    input wire rst,

    // I-side requests
    input  wire [           NUM_CORES-1:0] s_ireq_valid,
    output wire [           NUM_CORES-1:0] s_ireq_ready,
    input  wire [  NUM_CORES*`DZ_VA_W-1:0] s_ireq_va,
    input  wire [ NUM_CORES*`DZ_ACC_W-1:0] s_ireq_access,
    input  wire [NUM_CORES*`DZ_PRIV_W-1:0] s_ireq_priv,
    input  wire [           NUM_CORES-1:0] s_ireq_virt,
    input  wire [     NUM_CORES*TAG_W-1:0] s_ireq_tag,

    // I-side responses
    output wire [              NUM_CORES-1:0] m_irsp_valid,
    output wire [        NUM_CORES*TAG_W-1:0] m_irsp_tag,
    output wire [  NUM_CORES*`DZ_FAULT_W-1:0] m_irsp_fault,
    output wire [    NUM_CORES*`DZ_PPN_W-1:0] m_irsp_ppn,
    output wire [   NUM_CORES*`DZ_SIZE_W-1:0] m_irsp_size,
    output wire [   NUM_CORES*`DZ_PBMT_W-1:0] m_irsp_pbmt,
    output wire [NUM_CORES*`DZ_RSP_GPA_W-1:0] m_irsp_gpa,
    output wire [              NUM_CORES-1:0] m_irsp_implicit,

    // D-side requests
    input  wire [           NUM_CORES-1:0] s_dreq_valid,
    output wire [           NUM_CORES-1:0] s_dreq_ready,
    input  wire [  NUM_CORES*`DZ_VA_W-1:0] s_dreq_va,
    input  wire [ NUM_CORES*`DZ_ACC_W-1:0] s_dreq_access,
    input  wire [NUM_CORES*`DZ_PRIV_W-1:0] s_dreq_priv,
    input  wire [           NUM_CORES-1:0] s_dreq_virt,
    input  wire [     NUM_CORES*TAG_W-1:0] s_dreq_tag,

    // D-side responses
    output wire [              NUM_CORES-1:0] m_drsp_valid,
    output wire [        NUM_CORES*TAG_W-1:0] m_drsp_tag,
    output wire [  NUM_CORES*`DZ_FAULT_W-1:0] m_drsp_fault,
    output wire [    NUM_CORES*`DZ_PPN_W-1:0] m_drsp_ppn,
    output wire [   NUM_CORES*`DZ_SIZE_W-1:0] m_drsp_size,
    output wire [   NUM_CORES*`DZ_PBMT_W-1:0] m_drsp_pbmt,
    output wire [NUM_CORES*`DZ_RSP_GPA_W-1:0] m_drsp_gpa,
    output wire [              NUM_CORES-1:0] m_drsp_implicit,

    // Context channels
    input  wire [         NUM_CORES-1:0] s_ctx_valid,
    output wire [         NUM_CORES-1:0] s_ctx_ready,
    input  wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_satp,
    input  wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_vsatp,
    input  wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_hgatp,
    input  wire [         NUM_CORES-1:0] s_ctx_sum,
    input  wire [         NUM_CORES-1:0] s_ctx_mxr,
    input  wire [         NUM_CORES-1:0] s_ctx_vsum,
    input  wire [         NUM_CORES-1:0] s_ctx_vmxr,
    input  wire [         NUM_CORES-1:0] s_ctx_madue,
    input  wire [         NUM_CORES-1:0] s_ctx_mpbmte,
    input  wire [         NUM_CORES-1:0] s_ctx_hadue,
    input  wire [         NUM_CORES-1:0] s_ctx_hpbmte,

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

    // Drain handshake
    output wire [NUM_CORES-1:0] m_drain_req,
    input  wire [NUM_CORES-1:0] m_drain_ack,

    // AXI4 masters, one per slice
    output wire [                 NUM_SLICES-1:0] m_axi_awvalid,
    input  wire [                 NUM_SLICES-1:0] m_axi_awready,
    output wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_awid,
    output wire [        NUM_SLICES*`DZ_PA_W-1:0] m_axi_awaddr,
    output wire [               NUM_SLICES*8-1:0] m_axi_awlen,
    output wire [               NUM_SLICES*3-1:0] m_axi_awsize,
    output wire [               NUM_SLICES*2-1:0] m_axi_awburst,
    output wire [               NUM_SLICES*4-1:0] m_axi_awcache,
    output wire [               NUM_SLICES*3-1:0] m_axi_awprot,
    output wire [               NUM_SLICES*6-1:0] m_axi_awatop,
    output wire [                 NUM_SLICES-1:0] m_axi_wvalid,
    input  wire [                 NUM_SLICES-1:0] m_axi_wready,
    output wire [  NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [NUM_SLICES*`DZ_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire [                 NUM_SLICES-1:0] m_axi_wlast,
    input  wire [                 NUM_SLICES-1:0] m_axi_bvalid,
    output wire [                 NUM_SLICES-1:0] m_axi_bready,
    input  wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               NUM_SLICES*2-1:0] m_axi_bresp,
    output wire [                 NUM_SLICES-1:0] m_axi_arvalid,
    input  wire [                 NUM_SLICES-1:0] m_axi_arready,
    output wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_arid,
    output wire [        NUM_SLICES*`DZ_PA_W-1:0] m_axi_araddr,
    output wire [               NUM_SLICES*8-1:0] m_axi_arlen,
    output wire [               NUM_SLICES*3-1:0] m_axi_arsize,
    output wire [               NUM_SLICES*2-1:0] m_axi_arburst,
    output wire [               NUM_SLICES*4-1:0] m_axi_arcache,
    output wire [               NUM_SLICES*3-1:0] m_axi_arprot,
    input  wire [                 NUM_SLICES-1:0] m_axi_rvalid,
    output wire [                 NUM_SLICES-1:0] m_axi_rready,
    input  wire [    NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               NUM_SLICES*2-1:0] m_axi_rresp,
    input  wire [                 NUM_SLICES-1:0] m_axi_rlast,

    // APB4 configuration slave
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`DZ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`DZ_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [`DZ_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr
);

  localparam integer NUM_PORTS = 2 * NUM_CORES;
  localparam integer S = NUM_SLICES;
  localparam integer ENTRY_W = `DZ_PORT_W + 1;

  // Per-core context
  wire [        NUM_CORES*`DZ_CTX_W-1:0] core_ctx;

  // L1 misses to the network
  wire [                  NUM_PORTS-1:0] miss_valid;
  wire [      NUM_PORTS*`DZ_SLICE_W-1:0] miss_slice;
  wire [       NUM_PORTS*`DZ_SLOT_W-1:0] miss_slot;
  wire [        NUM_PORTS*`DZ_VPN_W-1:0] miss_vpn;
  wire [        NUM_PORTS*`DZ_ACC_W-1:0] miss_access;
  wire [       NUM_PORTS*`DZ_PRIV_W-1:0] miss_priv;
  wire [                  NUM_PORTS-1:0] miss_virt;
  wire [       NUM_PORTS*`DZ_SNAP_W-1:0] miss_ctx;
  wire [                  NUM_PORTS-1:0] miss_nofill;
  wire [      NUM_PORTS*`DZ_EPOCH_W-1:0] miss_epoch;
  wire [                  NUM_PORTS-1:0] miss_probe;
  wire [                NUM_PORTS*S-1:0] miss_credit;

  // Network to slices
  wire [                          S-1:0] req_valid;
  wire [                          S-1:0] req_ready;
  wire [                  S*ENTRY_W-1:0] req_entry;
  wire [               S*`DZ_PORT_W-1:0] req_port;
  wire [               S*`DZ_SLOT_W-1:0] req_slot;
  wire [                S*`DZ_VPN_W-1:0] req_vpn;
  wire [                S*`DZ_ACC_W-1:0] req_access;
  wire [               S*`DZ_PRIV_W-1:0] req_priv;
  wire [                          S-1:0] req_virt;
  wire [               S*`DZ_SNAP_W-1:0] req_ctx;
  wire [                          S-1:0] req_nofill;
  wire [              S*`DZ_EPOCH_W-1:0] req_epoch;
  wire [                          S-1:0] req_probe;
  wire [                          S-1:0] release_valid;
  wire [                  S*ENTRY_W-1:0] release_entry;
  wire [                          S-1:0] retry_valid;
  wire [                  S*ENTRY_W-1:0] retry_entry;
  wire [                          S-1:0] mshr_freed;

  // Return buses
  wire [                          S-1:0] ret_valid;
  wire [               S*`DZ_PORT_W-1:0] ret_port;
  wire [               S*`DZ_SLOT_W-1:0] ret_slot;
  wire [              S*`DZ_EPOCH_W-1:0] ret_epoch;
  wire [              S*`DZ_FAULT_W-1:0] ret_fault;
  wire [                S*`DZ_PPN_W-1:0] ret_ppn;
  wire [               S*`DZ_SIZE_W-1:0] ret_size;
  wire [               S*`DZ_PBMT_W-1:0] ret_pbmt;
  wire [                S*`DZ_GPA_W-1:0] ret_gpa;
  wire [                          S-1:0] ret_implicit;
  wire [                          S-1:0] ret_fill;
  wire [                          S-1:0] ret_global;
  wire [               S*`DZ_PERM_W-1:0] ret_perm;
  wire [              S*`DZ_GPERM_W-1:0] ret_gperm;
  wire [               S*`DZ_SIZE_W-1:0] ret_s1_size;
  wire [                          S-1:0] ret_probe;
  wire [                          S-1:0] ret_absent;
  wire [                NUM_PORTS*S-1:0] port_ret_valid;

  // Fence descriptors at the leaves of the broadcast tree
  wire [                          S-1:0] slice_fence_valid;
  wire [         S*`DZ_FENCE_TYPE_W-1:0] slice_fence_type;
  wire [                S*`DZ_VPN_W-1:0] slice_fence_vpn;
  wire [                          S-1:0] slice_fence_addr_all;
  wire [        S*`DZ_FENCE_RANGE_W-1:0] slice_fence_range;
  wire [               S*`DZ_ASID_W-1:0] slice_fence_asid;
  wire [                          S-1:0] slice_fence_asid_all;
  wire [               S*`DZ_VMID_W-1:0] slice_fence_vmid;
  wire [                          S-1:0] slice_fence_vmid_all;
  wire [                          S-1:0] slice_fence_ack;
  wire [                          S-1:0] slice_fence_settle;
  wire [                          S-1:0] slice_fence_starve;
  wire [                  NUM_PORTS-1:0] l1_fence_valid;
  wire [ NUM_PORTS*`DZ_FENCE_TYPE_W-1:0] l1_fence_type;
  wire [        NUM_PORTS*`DZ_VPN_W-1:0] l1_fence_vpn;
  wire [                  NUM_PORTS-1:0] l1_fence_addr_all;
  wire [NUM_PORTS*`DZ_FENCE_RANGE_W-1:0] l1_fence_range;
  wire [       NUM_PORTS*`DZ_ASID_W-1:0] l1_fence_asid;
  wire [                  NUM_PORTS-1:0] l1_fence_asid_all;
  wire [       NUM_PORTS*`DZ_VMID_W-1:0] l1_fence_vmid;
  wire [                  NUM_PORTS-1:0] l1_fence_vmid_all;
  wire [                  NUM_PORTS-1:0] l1_fence_ack;
  wire [                  NUM_PORTS-1:0] l1_fence_starve;
  wire                                   drain_start;
  wire                                   drain_done;
  wire                                   fence_busy;

  // Events
  wire [                  NUM_PORTS-1:0] event_lookup;
  wire [                  NUM_PORTS-1:0] event_hit;
  wire [                          S-1:0] event_walk;
  wire [                          S-1:0] event_pte_read;
  wire [                          S-1:0] event_ad_retry;
  wire [                          S-1:0] event_sweep;
  wire [                          S-1:0] event_parity;
  wire [                        S*3-1:0] event_way_errors;
  wire [                        S*8-1:0] event_parity_set;
  wire [                        S*2-1:0] event_parity_way;
  wire                                   event_fence;
  wire [                          S-1:0] sweep_active;

  // L1 TLBs, port 2c+side of core c, side 0 the ITLB and side 1 the DTLB
  genvar core;
  genvar side;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      wire [                1:0] side_req_valid;
      wire [                1:0] side_req_ready;
      wire [     2*`DZ_VA_W-1:0] side_req_va;
      wire [    2*`DZ_ACC_W-1:0] side_req_access;
      wire [   2*`DZ_PRIV_W-1:0] side_req_priv;
      wire [                1:0] side_req_virt;
      wire [        2*TAG_W-1:0] side_req_tag;
      wire [                1:0] side_rsp_valid;
      wire [        2*TAG_W-1:0] side_rsp_tag;
      wire [  2*`DZ_FAULT_W-1:0] side_rsp_fault;
      wire [    2*`DZ_PPN_W-1:0] side_rsp_ppn;
      wire [   2*`DZ_SIZE_W-1:0] side_rsp_size;
      wire [   2*`DZ_PBMT_W-1:0] side_rsp_pbmt;
      wire [2*`DZ_RSP_GPA_W-1:0] side_rsp_gpa;
      wire [                1:0] side_rsp_implicit;

      // Gather the I and D requests
      assign side_req_valid = {s_dreq_valid[core], s_ireq_valid[core]};
      assign side_req_va = {s_dreq_va[core*`DZ_VA_W+:`DZ_VA_W], s_ireq_va[core*`DZ_VA_W+:`DZ_VA_W]};
      assign side_req_access = {
        s_dreq_access[core*`DZ_ACC_W+:`DZ_ACC_W], s_ireq_access[core*`DZ_ACC_W+:`DZ_ACC_W]
      };
      assign side_req_priv = {
        s_dreq_priv[core*`DZ_PRIV_W+:`DZ_PRIV_W], s_ireq_priv[core*`DZ_PRIV_W+:`DZ_PRIV_W]
      };
      assign side_req_virt = {s_dreq_virt[core], s_ireq_virt[core]};
      assign side_req_tag = {s_dreq_tag[core*TAG_W+:TAG_W], s_ireq_tag[core*TAG_W+:TAG_W]};

      // Split the ready and response signals
      assign s_ireq_ready[core] = side_req_ready[0];
      assign s_dreq_ready[core] = side_req_ready[1];
      assign m_irsp_valid[core] = side_rsp_valid[0];
      assign m_drsp_valid[core] = side_rsp_valid[1];
      assign m_irsp_tag[core*TAG_W+:TAG_W] = side_rsp_tag[0+:TAG_W];
      assign m_drsp_tag[core*TAG_W+:TAG_W] = side_rsp_tag[TAG_W+:TAG_W];
      assign m_irsp_fault[core*`DZ_FAULT_W+:`DZ_FAULT_W] = side_rsp_fault[0+:`DZ_FAULT_W];
      assign m_drsp_fault[core*`DZ_FAULT_W+:`DZ_FAULT_W] = side_rsp_fault[`DZ_FAULT_W+:`DZ_FAULT_W];
      assign m_irsp_ppn[core*`DZ_PPN_W+:`DZ_PPN_W] = side_rsp_ppn[0+:`DZ_PPN_W];
      assign m_drsp_ppn[core*`DZ_PPN_W+:`DZ_PPN_W] = side_rsp_ppn[`DZ_PPN_W+:`DZ_PPN_W];
      assign m_irsp_size[core*`DZ_SIZE_W+:`DZ_SIZE_W] = side_rsp_size[0+:`DZ_SIZE_W];
      assign m_drsp_size[core*`DZ_SIZE_W+:`DZ_SIZE_W] = side_rsp_size[`DZ_SIZE_W+:`DZ_SIZE_W];
      assign m_irsp_pbmt[core*`DZ_PBMT_W+:`DZ_PBMT_W] = side_rsp_pbmt[0+:`DZ_PBMT_W];
      assign m_drsp_pbmt[core*`DZ_PBMT_W+:`DZ_PBMT_W] = side_rsp_pbmt[`DZ_PBMT_W+:`DZ_PBMT_W];
      assign m_irsp_gpa[core*`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W] = side_rsp_gpa[0+:`DZ_RSP_GPA_W];
      assign m_drsp_gpa[core*`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W] =
          side_rsp_gpa[`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W];
      assign m_irsp_implicit[core] = side_rsp_implicit[0];
      assign m_drsp_implicit[core] = side_rsp_implicit[1];

      for (side = 0; side < 2; side = side + 1) begin : g_side
        localparam integer PORT = 2 * core + side;

        dz_l1_tlb #(
            .ENTRIES((side == 0) ? ITLB_ENTRIES : DTLB_ENTRIES),
            .TAG_W(TAG_W),
            .NUM_SLICES(NUM_SLICES),
            .HYP_EN(HYP_EN),
            .SVNAPOT_EN(SVNAPOT_EN)
        ) u_tlb (
            .clk(clk),
            .rst(rst),
            .s_req_valid(side_req_valid[side]),
            .s_req_ready(side_req_ready[side]),
            .s_req_va(side_req_va[side*`DZ_VA_W+:`DZ_VA_W]),
            .s_req_access(side_req_access[side*`DZ_ACC_W+:`DZ_ACC_W]),
            .s_req_priv(side_req_priv[side*`DZ_PRIV_W+:`DZ_PRIV_W]),
            .s_req_virt(side_req_virt[side]),
            .s_req_tag(side_req_tag[side*TAG_W+:TAG_W]),
            .m_rsp_valid(side_rsp_valid[side]),
            .m_rsp_tag(side_rsp_tag[side*TAG_W+:TAG_W]),
            .m_rsp_fault(side_rsp_fault[side*`DZ_FAULT_W+:`DZ_FAULT_W]),
            .m_rsp_ppn(side_rsp_ppn[side*`DZ_PPN_W+:`DZ_PPN_W]),
            .m_rsp_size(side_rsp_size[side*`DZ_SIZE_W+:`DZ_SIZE_W]),
            .m_rsp_pbmt(side_rsp_pbmt[side*`DZ_PBMT_W+:`DZ_PBMT_W]),
            .m_rsp_gpa(side_rsp_gpa[side*`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W]),
            .m_rsp_implicit(side_rsp_implicit[side]),
            .ctx(core_ctx[core*`DZ_CTX_W+:`DZ_CTX_W]),
            .m_miss_valid(miss_valid[PORT]),
            .m_miss_slice(miss_slice[PORT*`DZ_SLICE_W+:`DZ_SLICE_W]),
            .m_miss_slot(miss_slot[PORT*`DZ_SLOT_W+:`DZ_SLOT_W]),
            .m_miss_vpn(miss_vpn[PORT*`DZ_VPN_W+:`DZ_VPN_W]),
            .m_miss_access(miss_access[PORT*`DZ_ACC_W+:`DZ_ACC_W]),
            .m_miss_priv(miss_priv[PORT*`DZ_PRIV_W+:`DZ_PRIV_W]),
            .m_miss_virt(miss_virt[PORT]),
            .m_miss_ctx(miss_ctx[PORT*`DZ_SNAP_W+:`DZ_SNAP_W]),
            .m_miss_nofill(miss_nofill[PORT]),
            .m_miss_epoch(miss_epoch[PORT*`DZ_EPOCH_W+:`DZ_EPOCH_W]),
            .m_miss_probe(miss_probe[PORT]),
            .m_miss_credit(miss_credit[PORT*S+:S]),
            .s_ret_valid(port_ret_valid[PORT*S+:S]),
            .s_ret_slot(ret_slot),
            .s_ret_fault(ret_fault),
            .s_ret_ppn(ret_ppn),
            .s_ret_size(ret_size),
            .s_ret_pbmt(ret_pbmt),
            .s_ret_gpa(ret_gpa),
            .s_ret_implicit(ret_implicit),
            .s_ret_fill(ret_fill),
            .s_ret_global(ret_global),
            .s_ret_perm(ret_perm),
            .s_ret_gperm(ret_gperm),
            .s_ret_s1_size(ret_s1_size),
            .s_ret_epoch(ret_epoch),
            .s_ret_probe(ret_probe),
            .s_ret_absent(ret_absent),
            .fence_valid(l1_fence_valid[PORT]),
            .fence_type(l1_fence_type[PORT*`DZ_FENCE_TYPE_W+:`DZ_FENCE_TYPE_W]),
            .fence_vpn(l1_fence_vpn[PORT*`DZ_VPN_W+:`DZ_VPN_W]),
            .fence_addr_all(l1_fence_addr_all[PORT]),
            .fence_range(l1_fence_range[PORT*`DZ_FENCE_RANGE_W+:`DZ_FENCE_RANGE_W]),
            .fence_asid(l1_fence_asid[PORT*`DZ_ASID_W+:`DZ_ASID_W]),
            .fence_asid_all(l1_fence_asid_all[PORT]),
            .fence_vmid(l1_fence_vmid[PORT*`DZ_VMID_W+:`DZ_VMID_W]),
            .fence_vmid_all(l1_fence_vmid_all[PORT]),
            .fence_ack(l1_fence_ack[PORT]),
            .fence_starve(l1_fence_starve[PORT]),
            .event_lookup(event_lookup[PORT]),
            .event_hit(event_hit[PORT])
        );
      end
    end
  endgenerate

  // Request network
  dz_req_net #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLICES(NUM_SLICES)
  ) u_req_net (
      .clk(clk),
      .rst(rst),
      .s_miss_valid(miss_valid),
      .s_miss_slice(miss_slice),
      .s_miss_slot(miss_slot),
      .s_miss_vpn(miss_vpn),
      .s_miss_access(miss_access),
      .s_miss_priv(miss_priv),
      .s_miss_virt(miss_virt),
      .s_miss_ctx(miss_ctx),
      .s_miss_nofill(miss_nofill),
      .s_miss_epoch(miss_epoch),
      .s_miss_probe(miss_probe),
      .s_miss_credit(miss_credit),
      .m_req_valid(req_valid),
      .m_req_ready(req_ready),
      .m_req_entry(req_entry),
      .m_req_port(req_port),
      .m_req_slot(req_slot),
      .m_req_vpn(req_vpn),
      .m_req_access(req_access),
      .m_req_priv(req_priv),
      .m_req_virt(req_virt),
      .m_req_ctx(req_ctx),
      .m_req_nofill(req_nofill),
      .m_req_epoch(req_epoch),
      .m_req_probe(req_probe),
      .s_release_valid(release_valid),
      .s_release_entry(release_entry),
      .s_retry_valid(retry_valid),
      .s_retry_entry(retry_entry),
      .s_mshr_freed(mshr_freed),
      .s_ret_valid(ret_valid),
      .s_ret_port(ret_port),
      .m_ret_valid(port_ret_valid)
  );

  // L2 slices
  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      dz_l2_slice #(
          .SLICE_ID(slice),
          .NUM_SLICES(NUM_SLICES),
          .NUM_CORES(NUM_CORES),
          .HYP_EN(HYP_EN),
          .SVADU_EN(SVADU_EN),
          .SVNAPOT_EN(SVNAPOT_EN),
          .PARITY_EN(PARITY_EN),
          .SET_BITS(SET_BITS),
          .SP_ENTRIES(SP_ENTRIES),
          .MSHR_ENTRIES(MSHR_ENTRIES),
          .S1WC_ENTRIES(S1WC_ENTRIES),
          .GWC_ENTRIES(GWC_ENTRIES),
          .NTLB_ENTRIES(NTLB_ENTRIES),
          .FILTER_ENTRIES(FILTER_ENTRIES)
      ) u_slice (
          .clk(clk),
          .rst(rst),
          .s_req_valid(req_valid[slice]),
          .s_req_ready(req_ready[slice]),
          .s_req_entry(req_entry[slice*ENTRY_W+:ENTRY_W]),
          .s_req_port(req_port[slice*`DZ_PORT_W+:`DZ_PORT_W]),
          .s_req_slot(req_slot[slice*`DZ_SLOT_W+:`DZ_SLOT_W]),
          .s_req_vpn(req_vpn[slice*`DZ_VPN_W+:`DZ_VPN_W]),
          .s_req_access(req_access[slice*`DZ_ACC_W+:`DZ_ACC_W]),
          .s_req_priv(req_priv[slice*`DZ_PRIV_W+:`DZ_PRIV_W]),
          .s_req_virt(req_virt[slice]),
          .s_req_ctx(req_ctx[slice*`DZ_SNAP_W+:`DZ_SNAP_W]),
          .s_req_nofill(req_nofill[slice]),
          .s_req_epoch(req_epoch[slice*`DZ_EPOCH_W+:`DZ_EPOCH_W]),
          .s_req_probe(req_probe[slice]),
          .s_release_valid(release_valid[slice]),
          .s_release_entry(release_entry[slice*ENTRY_W+:ENTRY_W]),
          .s_retry_valid(retry_valid[slice]),
          .s_retry_entry(retry_entry[slice*ENTRY_W+:ENTRY_W]),
          .s_mshr_freed(mshr_freed[slice]),
          .m_ret_valid(ret_valid[slice]),
          .m_ret_port(ret_port[slice*`DZ_PORT_W+:`DZ_PORT_W]),
          .m_ret_slot(ret_slot[slice*`DZ_SLOT_W+:`DZ_SLOT_W]),
          .m_ret_fault(ret_fault[slice*`DZ_FAULT_W+:`DZ_FAULT_W]),
          .m_ret_ppn(ret_ppn[slice*`DZ_PPN_W+:`DZ_PPN_W]),
          .m_ret_size(ret_size[slice*`DZ_SIZE_W+:`DZ_SIZE_W]),
          .m_ret_pbmt(ret_pbmt[slice*`DZ_PBMT_W+:`DZ_PBMT_W]),
          .m_ret_gpa(ret_gpa[slice*`DZ_GPA_W+:`DZ_GPA_W]),
          .m_ret_implicit(ret_implicit[slice]),
          .m_ret_fill(ret_fill[slice]),
          .m_ret_global(ret_global[slice]),
          .m_ret_perm(ret_perm[slice*`DZ_PERM_W+:`DZ_PERM_W]),
          .m_ret_gperm(ret_gperm[slice*`DZ_GPERM_W+:`DZ_GPERM_W]),
          .m_ret_s1_size(ret_s1_size[slice*`DZ_SIZE_W+:`DZ_SIZE_W]),
          .m_ret_epoch(ret_epoch[slice*`DZ_EPOCH_W+:`DZ_EPOCH_W]),
          .m_ret_probe(ret_probe[slice]),
          .m_ret_absent(ret_absent[slice]),
          .s_fence_valid(slice_fence_valid[slice]),
          .s_fence_type(slice_fence_type[slice*`DZ_FENCE_TYPE_W+:`DZ_FENCE_TYPE_W]),
          .s_fence_vpn(slice_fence_vpn[slice*`DZ_VPN_W+:`DZ_VPN_W]),
          .s_fence_addr_all(slice_fence_addr_all[slice]),
          .s_fence_range(slice_fence_range[slice*`DZ_FENCE_RANGE_W+:`DZ_FENCE_RANGE_W]),
          .s_fence_asid(slice_fence_asid[slice*`DZ_ASID_W+:`DZ_ASID_W]),
          .s_fence_asid_all(slice_fence_asid_all[slice]),
          .s_fence_vmid(slice_fence_vmid[slice*`DZ_VMID_W+:`DZ_VMID_W]),
          .s_fence_vmid_all(slice_fence_vmid_all[slice]),
          .s_fence_ack(slice_fence_ack[slice]),
          .s_fence_settle(slice_fence_settle[slice]),
          .fence_starve(slice_fence_starve[slice]),
          .m_axi_awvalid(m_axi_awvalid[slice]),
          .m_axi_awready(m_axi_awready[slice]),
          .m_axi_awid(m_axi_awid[slice*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
          .m_axi_awaddr(m_axi_awaddr[slice*`DZ_PA_W+:`DZ_PA_W]),
          .m_axi_awlen(m_axi_awlen[slice*8+:8]),
          .m_axi_awsize(m_axi_awsize[slice*3+:3]),
          .m_axi_awburst(m_axi_awburst[slice*2+:2]),
          .m_axi_awcache(m_axi_awcache[slice*4+:4]),
          .m_axi_awprot(m_axi_awprot[slice*3+:3]),
          .m_axi_awatop(m_axi_awatop[slice*6+:6]),
          .m_axi_wvalid(m_axi_wvalid[slice]),
          .m_axi_wready(m_axi_wready[slice]),
          .m_axi_wdata(m_axi_wdata[slice*`DZ_AXI_DATA_W+:`DZ_AXI_DATA_W]),
          .m_axi_wstrb(m_axi_wstrb[slice*`DZ_AXI_DATA_W/8+:`DZ_AXI_DATA_W/8]),
          .m_axi_wlast(m_axi_wlast[slice]),
          .m_axi_bvalid(m_axi_bvalid[slice]),
          .m_axi_bready(m_axi_bready[slice]),
          .m_axi_bid(m_axi_bid[slice*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
          .m_axi_bresp(m_axi_bresp[slice*2+:2]),
          .m_axi_arvalid(m_axi_arvalid[slice]),
          .m_axi_arready(m_axi_arready[slice]),
          .m_axi_arid(m_axi_arid[slice*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
          .m_axi_araddr(m_axi_araddr[slice*`DZ_PA_W+:`DZ_PA_W]),
          .m_axi_arlen(m_axi_arlen[slice*8+:8]),
          .m_axi_arsize(m_axi_arsize[slice*3+:3]),
          .m_axi_arburst(m_axi_arburst[slice*2+:2]),
          .m_axi_arcache(m_axi_arcache[slice*4+:4]),
          .m_axi_arprot(m_axi_arprot[slice*3+:3]),
          .m_axi_rvalid(m_axi_rvalid[slice]),
          .m_axi_rready(m_axi_rready[slice]),
          .m_axi_rid(m_axi_rid[slice*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]),
          .m_axi_rdata(m_axi_rdata[slice*`DZ_AXI_DATA_W+:`DZ_AXI_DATA_W]),
          .m_axi_rresp(m_axi_rresp[slice*2+:2]),
          .m_axi_rlast(m_axi_rlast[slice]),
          .event_walk(event_walk[slice]),
          .event_pte_read(event_pte_read[slice]),
          .event_ad_retry(event_ad_retry[slice]),
          .event_sweep(event_sweep[slice]),
          .event_parity(event_parity[slice]),
          .event_way_errors(event_way_errors[slice*3+:3]),
          .event_parity_set(event_parity_set[slice*8+:8]),
          .event_parity_way(event_parity_way[slice*2+:2]),
          .sweep_active(sweep_active[slice])
      );
    end
  endgenerate

  // Shootdown sequencer and broadcast tree
  dz_fence_tree #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN    (HYP_EN),
      .HUB_CORES (FENCE_HUB_CORES),
      .HUB_SLICES(FENCE_HUB_SLICES)
  ) u_fence_tree (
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
      .m_slice_valid(slice_fence_valid),
      .m_slice_type(slice_fence_type),
      .m_slice_vpn(slice_fence_vpn),
      .m_slice_addr_all(slice_fence_addr_all),
      .m_slice_range(slice_fence_range),
      .m_slice_asid(slice_fence_asid),
      .m_slice_asid_all(slice_fence_asid_all),
      .m_slice_vmid(slice_fence_vmid),
      .m_slice_vmid_all(slice_fence_vmid_all),
      .m_slice_ack(slice_fence_ack),
      .m_slice_settle(slice_fence_settle),
      .m_slice_starve(slice_fence_starve),
      .m_l1_valid(l1_fence_valid),
      .m_l1_type(l1_fence_type),
      .m_l1_vpn(l1_fence_vpn),
      .m_l1_addr_all(l1_fence_addr_all),
      .m_l1_range(l1_fence_range),
      .m_l1_asid(l1_fence_asid),
      .m_l1_asid_all(l1_fence_asid_all),
      .m_l1_vmid(l1_fence_vmid),
      .m_l1_vmid_all(l1_fence_vmid_all),
      .m_l1_ack(l1_fence_ack),
      .m_l1_starve(l1_fence_starve),
      .m_drain_start(drain_start),
      .m_drain_done(drain_done),
      .busy(fence_busy),
      .event_fence(event_fence)
  );

  // Context and control
  dz_ctrl #(
      .NUM_CORES(NUM_CORES),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN(HYP_EN),
      .SVADU_EN(SVADU_EN),
      .SVNAPOT_EN(SVNAPOT_EN),
      .PARITY_EN(PARITY_EN),
      .ITLB_ENTRIES(ITLB_ENTRIES),
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .SP_ENTRIES(SP_ENTRIES),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .SET_BITS(SET_BITS)
  ) u_ctrl (
      .clk(clk),
      .rst(rst),
      .s_ctx_valid(s_ctx_valid),
      .s_ctx_ready(s_ctx_ready),
      .s_ctx_satp(s_ctx_satp),
      .s_ctx_vsatp(s_ctx_vsatp),
      .s_ctx_hgatp(s_ctx_hgatp),
      .s_ctx_sum(s_ctx_sum),
      .s_ctx_mxr(s_ctx_mxr),
      .s_ctx_vsum(s_ctx_vsum),
      .s_ctx_vmxr(s_ctx_vmxr),
      .s_ctx_madue(s_ctx_madue),
      .s_ctx_mpbmte(s_ctx_mpbmte),
      .s_ctx_hadue(s_ctx_hadue),
      .s_ctx_hpbmte(s_ctx_hpbmte),
      .ctx(core_ctx),
      .drain_start(drain_start),
      .drain_done(drain_done),
      .m_drain_req(m_drain_req),
      .m_drain_ack(m_drain_ack),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .event_lookup(event_lookup),
      .event_hit(event_hit),
      .event_walk(event_walk),
      .event_pte_read(event_pte_read),
      .event_ad_retry(event_ad_retry),
      .event_sweep(event_sweep),
      .event_fence(event_fence),
      .event_parity(event_parity),
      .event_way_errors(event_way_errors),
      .event_parity_set(event_parity_set),
      .event_parity_way(event_parity_way),
      .fence_busy(fence_busy),
      .sweep_active(sweep_active)
  );

endmodule
