// L2 miss path

`include "dz_defs.vh"

module dz_l2_miss #(
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer MSHR_ENTRIES = 16,
    parameter integer MSHR_W = 4,
    parameter integer NUM_CORES = 8,
    parameter integer STARVE_LIMIT = 8,
    parameter integer S1WC_ENTRIES = 32,
    parameter integer GWC_ENTRIES = 32,
    parameter integer NTLB_ENTRIES = 64
) (
    input wire clk,
    input wire rst,

    // Phase-1 fence operations entered so far
    input wire [`DZ_EPOCH_W-1:0] epoch,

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

    // New entry from a request that missed
    input wire                   alloc_write,
    input wire                   alloc_valid,
    input wire                   alloc_waiter,
    input wire [     MSHR_W-1:0] alloc_link,
    input wire [ `DZ_PORT_W-1:0] alloc_port,
    input wire [ `DZ_SLOT_W-1:0] alloc_slot,
    input wire [  `DZ_VPN_W-1:0] alloc_vpn,
    input wire [  `DZ_ACC_W-1:0] alloc_access,
    input wire [ `DZ_PRIV_W-1:0] alloc_priv,
    input wire                   alloc_virt,
    input wire [ `DZ_SNAP_W-1:0] alloc_ctx,
    input wire                   alloc_nofill,
    input wire [`DZ_EPOCH_W-1:0] alloc_epoch,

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
    input  wire [     MSHR_W-1:0] done_index,
    output wire [ `DZ_PORT_W-1:0] done_port,
    output wire [ `DZ_SLOT_W-1:0] done_slot,
    output wire [  `DZ_VPN_W-1:0] done_vpn,
    output wire [  `DZ_ACC_W-1:0] done_access,
    output wire [ `DZ_PRIV_W-1:0] done_priv,
    output wire                   done_virt,
    output wire [ `DZ_SNAP_W-1:0] done_ctx,
    output wire                   done_nofill,
    output wire [`DZ_EPOCH_W-1:0] done_epoch,

    // Walk completion into the slice pipeline
    output wire                   m_done_valid,
    input  wire                   m_done_ready,
    output wire [     MSHR_W-1:0] m_done_mshr,
    output wire                   m_done_marked,
    output wire [`DZ_FAULT_W-1:0] m_done_fault,
    output wire [  `DZ_GPA_W-1:0] m_done_gpa,
    output wire                   m_done_implicit,
    output wire                   m_done_fill,
    output wire [  `DZ_PPN_W-1:0] m_done_ppn,
    output wire [ `DZ_SIZE_W-1:0] m_done_size,
    output wire [ `DZ_PBMT_W-1:0] m_done_pbmt,
    output wire                   m_done_global,
    output wire [ `DZ_PERM_W-1:0] m_done_perm,
    output wire [`DZ_GPERM_W-1:0] m_done_gperm,
    output wire [ `DZ_SIZE_W-1:0] m_done_s1_size,

    // Fence marks, one per phase-1 descriptor, in the cycle it enters the pipeline
    input  wire                        s_mark_valid,
    input  wire [`DZ_FENCE_TYPE_W-1:0] s_mark_type,
    input  wire [      `DZ_ASID_W-1:0] s_mark_asid,
    input  wire                        s_mark_asid_all,
    input  wire [      `DZ_VMID_W-1:0] s_mark_vmid,
    input  wire                        s_mark_vmid_all,
    input  wire                        s_mark_address,
    input  wire [       `DZ_VPN_W-1:4] s_mark_first,
    input  wire [       `DZ_VPN_W-1:4] s_mark_last,
    output wire                        s_mark_settle,

    // AXI4 master with AtomicCompare
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [    `DZ_AXI_ID_W-1:0] m_axi_awid,
    output wire [        `DZ_PA_W-1:0] m_axi_awaddr,
    output wire [                 7:0] m_axi_awlen,
    output wire [                 2:0] m_axi_awsize,
    output wire [                 1:0] m_axi_awburst,
    output wire [                 3:0] m_axi_awcache,
    output wire [                 2:0] m_axi_awprot,
    output wire [                 5:0] m_axi_awatop,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    output wire [  `DZ_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`DZ_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    input  wire [    `DZ_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [    `DZ_AXI_ID_W-1:0] m_axi_arid,
    output wire [        `DZ_PA_W-1:0] m_axi_araddr,
    output wire [                 7:0] m_axi_arlen,
    output wire [                 2:0] m_axi_arsize,
    output wire [                 1:0] m_axi_arburst,
    output wire [                 3:0] m_axi_arcache,
    output wire [                 2:0] m_axi_arprot,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    input  wire [    `DZ_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `DZ_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                 1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,

    // Events and status
    output wire freed,
    output wire fence_starve,
    output wire event_walk,
    output wire event_pte_read,
    output wire event_ad_retry
);

  // Walker links
  wire start_valid;
  wire start_ready;
  wire [MSHR_W-1:0] start_mshr;
  wire [`DZ_VPN_W-1:0] start_vpn;
  wire [`DZ_ACC_W-1:0] start_access;
  wire [`DZ_PRIV_W-1:0] start_priv;
  wire start_virt;
  wire [`DZ_SNAP_W-1:0] start_ctx;
  wire start_nofill;

  // Memory port links
  wire rd_valid;
  wire rd_ready;
  wire [`DZ_AXI_ID_W-1:0] rd_id;
  wire [`DZ_PA_W-1:0] rd_addr;
  wire rdrsp_valid;
  wire [`DZ_AXI_ID_W-1:0] rdrsp_id;
  wire [`DZ_XLEN-1:0] rdrsp_data;
  wire rdrsp_err;
  wire amo_valid;
  wire amo_ready;
  wire [`DZ_AXI_ID_W-1:0] amo_id;
  wire [`DZ_PA_W-1:0] amo_addr;
  wire [`DZ_XLEN-1:0] amo_compare;
  wire [`DZ_XLEN-1:0] amo_swap;
  wire amorsp_valid;
  wire [`DZ_AXI_ID_W-1:0] amorsp_id;
  wire [`DZ_XLEN-1:0] amorsp_data;
  wire amorsp_err;

  dz_mshr #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .MSHR_W      (MSHR_W),
      .NUM_CORES   (NUM_CORES),
      .STARVE_LIMIT(STARVE_LIMIT)
  ) u_mshr (
      .clk               (clk),
      .rst               (rst),
      .epoch             (epoch),
      .search_vpn        (search_vpn),
      .search_virt       (search_virt),
      .search_vmid       (search_vmid),
      .search_s1bare     (search_s1bare),
      .search_domain     (search_domain),
      .search_self_valid (search_self_valid),
      .search_self       (search_self),
      .search_merge      (search_merge),
      .search_merge_index(search_merge_index),
      .free_any          (free_any),
      .alloc_write       (alloc_write),
      .alloc_valid       (alloc_valid),
      .alloc_waiter      (alloc_waiter),
      .alloc_link        (alloc_link),
      .alloc_port        (alloc_port),
      .alloc_slot        (alloc_slot),
      .alloc_vpn         (alloc_vpn),
      .alloc_access      (alloc_access),
      .alloc_priv        (alloc_priv),
      .alloc_virt        (alloc_virt),
      .alloc_ctx         (alloc_ctx),
      .alloc_nofill      (alloc_nofill),
      .alloc_epoch       (alloc_epoch),
      .requeue_valid     (requeue_valid),
      .requeue_index     (requeue_index),
      .requeue_waiter    (requeue_waiter),
      .requeue_link      (requeue_link),
      .release_valid     (release_valid),
      .release_index     (release_index),
      .finish_valid      (finish_valid),
      .finish_marked     (finish_marked),
      .finish_index      (finish_index),
      .m_replay_valid    (m_replay_valid),
      .m_replay_ready    (m_replay_ready),
      .m_replay_index    (m_replay_index),
      .m_replay_port     (m_replay_port),
      .m_replay_slot     (m_replay_slot),
      .m_replay_vpn      (m_replay_vpn),
      .m_replay_access   (m_replay_access),
      .m_replay_priv     (m_replay_priv),
      .m_replay_virt     (m_replay_virt),
      .m_replay_ctx      (m_replay_ctx),
      .m_replay_nofill   (m_replay_nofill),
      .done_index        (done_index),
      .done_port         (done_port),
      .done_slot         (done_slot),
      .done_vpn          (done_vpn),
      .done_access       (done_access),
      .done_priv         (done_priv),
      .done_virt         (done_virt),
      .done_ctx          (done_ctx),
      .done_nofill       (done_nofill),
      .done_epoch        (done_epoch),
      .m_start_valid     (start_valid),
      .m_start_ready     (start_ready),
      .m_start_mshr      (start_mshr),
      .m_start_vpn       (start_vpn),
      .m_start_access    (start_access),
      .m_start_priv      (start_priv),
      .m_start_virt      (start_virt),
      .m_start_ctx       (start_ctx),
      .m_start_nofill    (start_nofill),
      .freed             (freed),
      .fence_starve      (fence_starve)
  );

  dz_walker #(
      .HYP_EN      (HYP_EN),
      .SVADU_EN    (SVADU_EN),
      .SVNAPOT_EN  (SVNAPOT_EN),
      .MSHR_W      (MSHR_W),
      .S1WC_ENTRIES(S1WC_ENTRIES),
      .GWC_ENTRIES (GWC_ENTRIES),
      .NTLB_ENTRIES(NTLB_ENTRIES)
  ) u_walker (
      .clk            (clk),
      .rst            (rst),
      .s_start_valid  (start_valid),
      .s_start_ready  (start_ready),
      .s_start_mshr   (start_mshr),
      .s_start_vpn    (start_vpn),
      .s_start_access (start_access),
      .s_start_priv   (start_priv),
      .s_start_virt   (start_virt),
      .s_start_ctx    (start_ctx),
      .s_start_nofill (start_nofill),
      .m_done_valid   (m_done_valid),
      .m_done_ready   (m_done_ready),
      .m_done_mshr    (m_done_mshr),
      .m_done_marked  (m_done_marked),
      .m_done_fault   (m_done_fault),
      .m_done_gpa     (m_done_gpa),
      .m_done_implicit(m_done_implicit),
      .m_done_fill    (m_done_fill),
      .m_done_ppn     (m_done_ppn),
      .m_done_size    (m_done_size),
      .m_done_pbmt    (m_done_pbmt),
      .m_done_global  (m_done_global),
      .m_done_perm    (m_done_perm),
      .m_done_gperm   (m_done_gperm),
      .m_done_s1_size (m_done_s1_size),
      .s_mark_valid   (s_mark_valid),
      .s_mark_type    (s_mark_type),
      .s_mark_asid    (s_mark_asid),
      .s_mark_asid_all(s_mark_asid_all),
      .s_mark_vmid    (s_mark_vmid),
      .s_mark_vmid_all(s_mark_vmid_all),
      .s_mark_address (s_mark_address),
      .s_mark_first   (s_mark_first),
      .s_mark_last    (s_mark_last),
      .s_mark_settle  (s_mark_settle),
      .m_rd_valid     (rd_valid),
      .m_rd_ready     (rd_ready),
      .m_rd_id        (rd_id),
      .m_rd_addr      (rd_addr),
      .s_rdrsp_valid  (rdrsp_valid),
      .s_rdrsp_id     (rdrsp_id),
      .s_rdrsp_data   (rdrsp_data),
      .s_rdrsp_err    (rdrsp_err),
      .m_amo_valid    (amo_valid),
      .m_amo_ready    (amo_ready),
      .m_amo_id       (amo_id),
      .m_amo_addr     (amo_addr),
      .m_amo_compare  (amo_compare),
      .m_amo_swap     (amo_swap),
      .s_amorsp_valid (amorsp_valid),
      .s_amorsp_id    (amorsp_id),
      .s_amorsp_data  (amorsp_data),
      .s_amorsp_err   (amorsp_err),
      .event_walk     (event_walk),
      .event_pte_read (event_pte_read),
      .event_ad_retry (event_ad_retry)
  );

  dz_mem_port u_mem_port (
      .clk           (clk),
      .rst           (rst),
      .s_rd_valid    (rd_valid),
      .s_rd_ready    (rd_ready),
      .s_rd_id       (rd_id),
      .s_rd_addr     (rd_addr),
      .m_rdrsp_valid (rdrsp_valid),
      .m_rdrsp_id    (rdrsp_id),
      .m_rdrsp_data  (rdrsp_data),
      .m_rdrsp_err   (rdrsp_err),
      .s_amo_valid   (amo_valid),
      .s_amo_ready   (amo_ready),
      .s_amo_id      (amo_id),
      .s_amo_addr    (amo_addr),
      .s_amo_compare (amo_compare),
      .s_amo_swap    (amo_swap),
      .m_amorsp_valid(amorsp_valid),
      .m_amorsp_id   (amorsp_id),
      .m_amorsp_data (amorsp_data),
      .m_amorsp_err  (amorsp_err),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awatop  (m_axi_awatop),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast)
  );

endmodule
