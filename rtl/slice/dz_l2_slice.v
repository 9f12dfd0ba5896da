// L2 slice

`include "dz_defs.vh"

module dz_l2_slice #(
    parameter integer SLICE_ID = 0,
    parameter integer NUM_SLICES = 4,
    parameter integer NUM_CORES = 8,
    parameter integer STARVE_LIMIT = 8,
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer PARITY_EN = 1,
    parameter integer SET_BITS = 8,
    parameter integer SP_ENTRIES = 32,
    parameter integer MSHR_ENTRIES = 16,
    parameter integer S1WC_ENTRIES = 32,
    parameter integer GWC_ENTRIES = 32,
    parameter integer NTLB_ENTRIES = 64,
    parameter integer FILTER_ENTRIES = 4,
    parameter integer FENCE_HISTORY = 32
) (
    input wire clk,
    input wire rst,

    // Requests from the network
    input  wire                   s_req_valid,
    output wire                   s_req_ready,
    input  wire [   `DZ_PORT_W:0] s_req_entry,
    input  wire [ `DZ_PORT_W-1:0] s_req_port,
    input  wire [ `DZ_SLOT_W-1:0] s_req_slot,
    input  wire [  `DZ_VPN_W-1:0] s_req_vpn,
    input  wire [  `DZ_ACC_W-1:0] s_req_access,
    input  wire [ `DZ_PRIV_W-1:0] s_req_priv,
    input  wire                   s_req_virt,
    input  wire [ `DZ_SNAP_W-1:0] s_req_ctx,
    input  wire                   s_req_nofill,
    input  wire [`DZ_EPOCH_W-1:0] s_req_epoch,
    input  wire                   s_req_probe,

    // Entry dispositions to the network
    output wire                s_release_valid,
    output wire [`DZ_PORT_W:0] s_release_entry,
    output wire                s_retry_valid,
    output wire [`DZ_PORT_W:0] s_retry_entry,
    output wire                s_mshr_freed,

    // Return bus
    output wire                   m_ret_valid,
    output wire [ `DZ_PORT_W-1:0] m_ret_port,
    output wire [ `DZ_SLOT_W-1:0] m_ret_slot,
    output wire [`DZ_FAULT_W-1:0] m_ret_fault,
    output wire [  `DZ_PPN_W-1:0] m_ret_ppn,
    output wire [ `DZ_SIZE_W-1:0] m_ret_size,
    output wire [ `DZ_PBMT_W-1:0] m_ret_pbmt,
    output wire [  `DZ_GPA_W-1:0] m_ret_gpa,
    output wire                   m_ret_implicit,
    output wire                   m_ret_fill,
    output wire                   m_ret_global,
    output wire [ `DZ_PERM_W-1:0] m_ret_perm,
    output wire [`DZ_GPERM_W-1:0] m_ret_gperm,
    output wire [ `DZ_SIZE_W-1:0] m_ret_s1_size,
    output wire [`DZ_EPOCH_W-1:0] m_ret_epoch,
    output wire                   m_ret_probe,
    output wire                   m_ret_absent,

    // Phase-1 fence descriptor
    input  wire                         s_fence_valid,
    input  wire [ `DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input  wire [        `DZ_VPN_W-1:0] s_fence_vpn,
    input  wire                         s_fence_addr_all,
    input  wire [`DZ_FENCE_RANGE_W-1:0] s_fence_range,
    input  wire [       `DZ_ASID_W-1:0] s_fence_asid,
    input  wire                         s_fence_asid_all,
    input  wire [       `DZ_VMID_W-1:0] s_fence_vmid,
    input  wire                         s_fence_vmid_all,
    output wire                         s_fence_ack,
    output wire                         s_fence_settle,
    output wire                         fence_starve,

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
    output wire       event_walk,
    output wire       event_pte_read,
    output wire       event_ad_retry,
    output wire       event_sweep,
    output wire       event_parity,
    output wire [2:0] event_way_errors,
    output wire [7:0] event_parity_set,
    output wire [1:0] event_parity_way,
    output wire       sweep_active
);


  localparam integer WAYS = 4;
  localparam integer MSHR_W = (MSHR_ENTRIES > 1) ? $clog2(MSHR_ENTRIES) : 1;
  localparam integer SP_INDEX_W = (SP_ENTRIES > 1) ? $clog2(SP_ENTRIES) : 1;
  localparam integer SLICE_BITS = (NUM_SLICES == 4) ? 2 : (NUM_SLICES == 2) ? 1 : 0;
  localparam integer TAG_W = `DZ_VPN_W - SLICE_BITS - SET_BITS;
  localparam integer WORD_W = TAG_W + `DZ_ASID_W + `DZ_VMID_W + 3 + `DZ_DOMAIN_W + `DZ_PPN_W +
      `DZ_PBMT_W + `DZ_PERM_W + `DZ_GPERM_W + `DZ_SIZE_W + 2;
  localparam integer RAM_W = (WORD_W > 128) ? WORD_W : 128;
  localparam integer AGE_W = $clog2(FENCE_HISTORY + 1);

  // Pipeline and miss handler links
  wire replay_valid;
  wire replay_ready;
  wire [MSHR_W-1:0] replay_index;
  wire [`DZ_PORT_W-1:0] replay_port;
  wire [`DZ_SLOT_W-1:0] replay_slot;
  wire [`DZ_VPN_W-1:0] replay_vpn;
  wire [`DZ_ACC_W-1:0] replay_access;
  wire [`DZ_PRIV_W-1:0] replay_priv;
  wire replay_virt;
  wire [`DZ_SNAP_W-1:0] replay_ctx;
  wire replay_nofill;
  wire [MSHR_W-1:0] done_index;
  wire [`DZ_PORT_W-1:0] done_port;
  wire [`DZ_SLOT_W-1:0] done_slot;
  wire [`DZ_VPN_W-1:0] done_vpn;
  wire [`DZ_ACC_W-1:0] done_access;
  wire [`DZ_PRIV_W-1:0] done_priv;
  wire done_virt;
  wire [`DZ_SNAP_W-1:0] done_ctx;
  wire done_nofill;
  wire done_stale;
  wire [FENCE_HISTORY-1:0] done_cover;
  wire [`DZ_VPN_W-1:0] search_vpn;
  wire search_virt;
  wire [`DZ_VMID_W-1:0] search_vmid;
  wire search_s1bare;
  wire [`DZ_DOMAIN_W-1:0] search_domain;
  wire search_self_valid;
  wire [MSHR_W-1:0] search_self;
  wire search_merge;
  wire [MSHR_W-1:0] search_merge_index;
  wire free_any;
  wire alloc_write;
  wire [`DZ_PORT_W:0] alloc_entry;
  wire alloc_miss;
  wire alloc_valid;
  wire alloc_waiter;
  wire [MSHR_W-1:0] alloc_link;
  wire [`DZ_PORT_W-1:0] alloc_port;
  wire [`DZ_SLOT_W-1:0] alloc_slot;
  wire [`DZ_VPN_W-1:0] alloc_vpn;
  wire [`DZ_ACC_W-1:0] alloc_access;
  wire [`DZ_PRIV_W-1:0] alloc_priv;
  wire alloc_virt;
  wire [`DZ_SNAP_W-1:0] alloc_ctx;
  wire alloc_nofill;
  wire [AGE_W-1:0] alloc_age;
  wire alloc_stale;
  wire [FENCE_HISTORY-1:0] alloc_cover;
  wire requeue_valid;
  wire [MSHR_W-1:0] requeue_index;
  wire requeue_waiter;
  wire [MSHR_W-1:0] requeue_link;
  wire release_valid;
  wire [MSHR_W-1:0] release_index;
  wire finish_valid;
  wire finish_marked;
  wire [MSHR_W-1:0] finish_index;

  // Walk completion and mark links
  wire done_valid;
  wire done_ready;
  wire [MSHR_W-1:0] done_mshr;
  wire done_marked;
  wire [`DZ_FAULT_W-1:0] done_fault;
  wire [`DZ_GPA_W-1:0] done_gpa;
  wire done_implicit;
  wire done_fill;
  wire [`DZ_PPN_W-1:0] done_ppn;
  wire [`DZ_SIZE_W-1:0] done_size;
  wire [`DZ_PBMT_W-1:0] done_pbmt;
  wire done_global;
  wire [`DZ_PERM_W-1:0] done_perm;
  wire [`DZ_GPERM_W-1:0] done_gperm;
  wire [`DZ_SIZE_W-1:0] done_s1_size;
  wire mark_valid;
  wire [`DZ_FENCE_TYPE_W-1:0] mark_type;
  wire [`DZ_ASID_W-1:0] mark_asid;
  wire mark_asid_all;
  wire [`DZ_VMID_W-1:0] mark_vmid;
  wire mark_vmid_all;
  wire mark_address;
  wire mark_addr_all;
  wire [`DZ_VPN_W-1:4] mark_first;
  wire [`DZ_VPN_W-1:4] mark_last;
  wire [31:0] mark_pages;

  // Sweep engine links
  wire sweep_valid;
  wire sweep_ready;
  wire [SET_BITS-1:0] sweep_set;
  wire install_valid;
  wire [`DZ_FENCE_TYPE_W-1:0] install_type;
  wire [`DZ_ASID_W-1:0] install_asid;
  wire install_asid_all;
  wire [`DZ_VMID_W-1:0] install_vmid;
  wire install_vmid_all;
  wire flush;
  wire filter_full;
  wire check_valid;
  wire check_sweep;
  wire [SET_BITS-1:0] check_set;
  wire [WAYS-1:0] check_way_valid;
  wire [WAYS-1:0] check_way_virt;
  wire [WAYS-1:0] check_way_global;
  wire [WAYS*`DZ_ASID_W-1:0] check_way_asid;
  wire [WAYS*`DZ_VMID_W-1:0] check_way_vmid;
  wire [WAYS-1:0] check_way_match;

  dz_l2_pipe #(
      .SLICE_ID  (SLICE_ID),
      .NUM_SLICES(NUM_SLICES),
      .NUM_CORES (NUM_CORES),
      .HYP_EN    (HYP_EN),
      .PARITY_EN (PARITY_EN),
      .SET_BITS  (SET_BITS),
      .SP_ENTRIES(SP_ENTRIES),
      .SP_INDEX_W(SP_INDEX_W),
      .MSHR_W    (MSHR_W),
      .TAG_W     (TAG_W),
      .RAM_W     (RAM_W),
      .HISTORY   (FENCE_HISTORY),
      .AGE_W     (AGE_W)
  ) u_pipe (
      .clk               (clk),
      .rst               (rst),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_entry       (s_req_entry),
      .s_req_port        (s_req_port),
      .s_req_slot        (s_req_slot),
      .s_req_vpn         (s_req_vpn),
      .s_req_access      (s_req_access),
      .s_req_priv        (s_req_priv),
      .s_req_virt        (s_req_virt),
      .s_req_ctx         (s_req_ctx),
      .s_req_nofill      (s_req_nofill),
      .s_req_epoch       (s_req_epoch),
      .s_req_probe       (s_req_probe),
      .s_release_valid   (s_release_valid),
      .s_release_entry   (s_release_entry),
      .s_retry_valid     (s_retry_valid),
      .s_retry_entry     (s_retry_entry),
      .m_ret_valid       (m_ret_valid),
      .m_ret_port        (m_ret_port),
      .m_ret_slot        (m_ret_slot),
      .m_ret_fault       (m_ret_fault),
      .m_ret_ppn         (m_ret_ppn),
      .m_ret_size        (m_ret_size),
      .m_ret_pbmt        (m_ret_pbmt),
      .m_ret_gpa         (m_ret_gpa),
      .m_ret_implicit    (m_ret_implicit),
      .m_ret_fill        (m_ret_fill),
      .m_ret_global      (m_ret_global),
      .m_ret_perm        (m_ret_perm),
      .m_ret_gperm       (m_ret_gperm),
      .m_ret_s1_size     (m_ret_s1_size),
      .m_ret_epoch       (m_ret_epoch),
      .m_ret_probe       (m_ret_probe),
      .m_ret_absent      (m_ret_absent),
      .s_fence_valid     (s_fence_valid),
      .s_fence_type      (s_fence_type),
      .s_fence_vpn       (s_fence_vpn),
      .s_fence_addr_all  (s_fence_addr_all),
      .s_fence_range     (s_fence_range),
      .s_fence_asid      (s_fence_asid),
      .s_fence_asid_all  (s_fence_asid_all),
      .s_fence_vmid      (s_fence_vmid),
      .s_fence_vmid_all  (s_fence_vmid_all),
      .s_fence_ack       (s_fence_ack),
      .m_mark_valid      (mark_valid),
      .m_mark_type       (mark_type),
      .m_mark_asid       (mark_asid),
      .m_mark_asid_all   (mark_asid_all),
      .m_mark_vmid       (mark_vmid),
      .m_mark_vmid_all   (mark_vmid_all),
      .m_mark_address    (mark_address),
      .m_mark_addr_all   (mark_addr_all),
      .m_mark_first      (mark_first),
      .m_mark_last       (mark_last),
      .m_mark_pages      (mark_pages),
      .s_done_valid      (done_valid),
      .s_done_ready      (done_ready),
      .s_done_mshr       (done_mshr),
      .s_done_marked     (done_marked),
      .s_done_fault      (done_fault),
      .s_done_gpa        (done_gpa),
      .s_done_implicit   (done_implicit),
      .s_done_fill       (done_fill),
      .s_done_ppn        (done_ppn),
      .s_done_size       (done_size),
      .s_done_pbmt       (done_pbmt),
      .s_done_global     (done_global),
      .s_done_perm       (done_perm),
      .s_done_gperm      (done_gperm),
      .s_done_s1_size    (done_s1_size),
      .s_replay_valid    (replay_valid),
      .s_replay_ready    (replay_ready),
      .s_replay_index    (replay_index),
      .s_replay_port     (replay_port),
      .s_replay_slot     (replay_slot),
      .s_replay_vpn      (replay_vpn),
      .s_replay_access   (replay_access),
      .s_replay_priv     (replay_priv),
      .s_replay_virt     (replay_virt),
      .s_replay_ctx      (replay_ctx),
      .s_replay_nofill   (replay_nofill),
      .done_index        (done_index),
      .done_port         (done_port),
      .done_slot         (done_slot),
      .done_vpn          (done_vpn),
      .done_access       (done_access),
      .done_priv         (done_priv),
      .done_virt         (done_virt),
      .done_ctx          (done_ctx),
      .done_nofill       (done_nofill),
      .done_stale        (done_stale),
      .done_cover        (done_cover),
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
      .alloc_entry       (alloc_entry),
      .alloc_miss        (alloc_miss),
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
      .alloc_age         (alloc_age),
      .alloc_stale       (alloc_stale),
      .alloc_cover       (alloc_cover),
      .requeue_valid     (requeue_valid),
      .requeue_index     (requeue_index),
      .requeue_waiter    (requeue_waiter),
      .requeue_link      (requeue_link),
      .release_valid     (release_valid),
      .release_index     (release_index),
      .finish_valid      (finish_valid),
      .finish_marked     (finish_marked),
      .finish_index      (finish_index),
      .s_sweep_valid     (sweep_valid),
      .s_sweep_ready     (sweep_ready),
      .s_sweep_set       (sweep_set),
      .m_install_valid   (install_valid),
      .m_install_type    (install_type),
      .m_install_asid    (install_asid),
      .m_install_asid_all(install_asid_all),
      .m_install_vmid    (install_vmid),
      .m_install_vmid_all(install_vmid_all),
      .m_flush           (flush),
      .filter_full       (filter_full),
      .check_valid       (check_valid),
      .check_sweep       (check_sweep),
      .check_set         (check_set),
      .check_way_valid   (check_way_valid),
      .check_way_virt    (check_way_virt),
      .check_way_global  (check_way_global),
      .check_way_asid    (check_way_asid),
      .check_way_vmid    (check_way_vmid),
      .check_way_match   (check_way_match),
      .event_parity      (event_parity),
      .event_way_errors  (event_way_errors),
      .event_parity_set  (event_parity_set),
      .event_parity_way  (event_parity_way)
  );

  dz_l2_miss #(
      .HYP_EN      (HYP_EN),
      .SVADU_EN    (SVADU_EN),
      .SVNAPOT_EN  (SVNAPOT_EN),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .MSHR_W      (MSHR_W),
      .NUM_CORES   (NUM_CORES),
      .STARVE_LIMIT(STARVE_LIMIT),
      .S1WC_ENTRIES(S1WC_ENTRIES),
      .GWC_ENTRIES (GWC_ENTRIES),
      .NTLB_ENTRIES(NTLB_ENTRIES),
      .HISTORY     (FENCE_HISTORY),
      .AGE_W       (AGE_W)
  ) u_miss (
      .clk               (clk),
      .rst               (rst),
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
      .alloc_entry       (alloc_entry),
      .alloc_miss        (alloc_miss),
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
      .alloc_age         (alloc_age),
      .alloc_stale       (alloc_stale),
      .alloc_cover       (alloc_cover),
      .requeue_valid     (requeue_valid),
      .requeue_index     (requeue_index),
      .requeue_waiter    (requeue_waiter),
      .requeue_link      (requeue_link),
      .release_valid     (release_valid),
      .release_index     (release_index),
      .finish_valid      (finish_valid),
      .finish_marked     (finish_marked),
      .finish_index      (finish_index),
      .m_replay_valid    (replay_valid),
      .m_replay_ready    (replay_ready),
      .m_replay_index    (replay_index),
      .m_replay_port     (replay_port),
      .m_replay_slot     (replay_slot),
      .m_replay_vpn      (replay_vpn),
      .m_replay_access   (replay_access),
      .m_replay_priv     (replay_priv),
      .m_replay_virt     (replay_virt),
      .m_replay_ctx      (replay_ctx),
      .m_replay_nofill   (replay_nofill),
      .done_index        (done_index),
      .done_port         (done_port),
      .done_slot         (done_slot),
      .done_vpn          (done_vpn),
      .done_access       (done_access),
      .done_priv         (done_priv),
      .done_virt         (done_virt),
      .done_ctx          (done_ctx),
      .done_nofill       (done_nofill),
      .done_stale        (done_stale),
      .done_cover        (done_cover),
      .m_done_valid      (done_valid),
      .m_done_ready      (done_ready),
      .m_done_mshr       (done_mshr),
      .m_done_marked     (done_marked),
      .m_done_fault      (done_fault),
      .m_done_gpa        (done_gpa),
      .m_done_implicit   (done_implicit),
      .m_done_fill       (done_fill),
      .m_done_ppn        (done_ppn),
      .m_done_size       (done_size),
      .m_done_pbmt       (done_pbmt),
      .m_done_global     (done_global),
      .m_done_perm       (done_perm),
      .m_done_gperm      (done_gperm),
      .m_done_s1_size    (done_s1_size),
      .s_mark_valid      (mark_valid),
      .s_mark_type       (mark_type),
      .s_mark_asid       (mark_asid),
      .s_mark_asid_all   (mark_asid_all),
      .s_mark_vmid       (mark_vmid),
      .s_mark_vmid_all   (mark_vmid_all),
      .s_mark_address    (mark_address),
      .s_mark_addr_all   (mark_addr_all),
      .s_mark_first      (mark_first),
      .s_mark_last       (mark_last),
      .s_mark_pages      (mark_pages),
      .s_mark_settle     (s_fence_settle),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awatop      (m_axi_awatop),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .freed             (s_mshr_freed),
      .fence_starve      (fence_starve),
      .event_walk        (event_walk),
      .event_pte_read    (event_pte_read),
      .event_ad_retry    (event_ad_retry)
  );

  dz_sweep #(
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .FILTER_ENTRIES(FILTER_ENTRIES)
  ) u_sweep (
      .clk               (clk),
      .rst               (rst),
      .s_install_valid   (install_valid),
      .s_install_type    (install_type),
      .s_install_asid    (install_asid),
      .s_install_asid_all(install_asid_all),
      .s_install_vmid    (install_vmid),
      .s_install_vmid_all(install_vmid_all),
      .s_flush           (flush),
      .filter_full       (filter_full),
      .m_sweep_valid     (sweep_valid),
      .m_sweep_ready     (sweep_ready),
      .m_sweep_set       (sweep_set),
      .check_valid       (check_valid),
      .check_sweep       (check_sweep),
      .check_set         (check_set),
      .check_way_valid   (check_way_valid),
      .check_way_virt    (check_way_virt),
      .check_way_global  (check_way_global),
      .check_way_asid    (check_way_asid),
      .check_way_vmid    (check_way_vmid),
      .check_way_match   (check_way_match),
      .sweep_active      (sweep_active),
      .event_sweep       (event_sweep)
  );

endmodule
