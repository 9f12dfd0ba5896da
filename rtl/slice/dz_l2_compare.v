// L2 slice compare and response stages

`include "dz_defs.vh"

module dz_l2_compare #(
    parameter integer SLICE_ID = 0,
    parameter integer NUM_SLICES = 4,
    parameter integer NUM_CORES = 8,
    parameter integer HYP_EN = 1,
    parameter integer PARITY_EN = 1,
    parameter integer SET_BITS = 8,
    parameter integer SP_ENTRIES = 32,
    parameter integer SP_INDEX_W = 5,
    parameter integer MSHR_W = 4,
    parameter integer TAG_W = 37,
    parameter integer RAM_W = 133,
    parameter integer HISTORY = 32,
    parameter integer AGE_W = 6
) (
    input wire clk,
    input wire rst,

    // Request handshake, recorded by the fence history
    input wire                s_req_valid,
    input wire                s_req_ready,
    input wire [`DZ_PORT_W:0] s_req_entry,

    // Entry dispositions
    output wire                s_release_valid,
    output wire [`DZ_PORT_W:0] s_release_entry,
    output wire                s_retry_valid,
    output wire [`DZ_PORT_W:0] s_retry_entry,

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

    // Fence marks to the walker
    output wire                        m_mark_valid,
    output wire [`DZ_FENCE_TYPE_W-1:0] m_mark_type,
    output wire [      `DZ_ASID_W-1:0] m_mark_asid,
    output wire                        m_mark_asid_all,
    output wire [      `DZ_VMID_W-1:0] m_mark_vmid,
    output wire                        m_mark_vmid_all,
    output wire                        m_mark_address,
    output wire                        m_mark_addr_all,
    output wire [       `DZ_VPN_W-1:4] m_mark_first,
    output wire [       `DZ_VPN_W-1:4] m_mark_last,
    output wire [                31:0] m_mark_pages,

    // Stage-1 links
    output wire                   step_valid,
    output wire                   step_read,
    output wire [   SET_BITS-1:0] step_set,
    output wire [  `DZ_VPN_W-1:0] step_vpn,
    input  wire                   sram_read,
    input  wire [   SET_BITS-1:0] s1_set,
    output wire                   write_valid,
    input  wire [`DZ_EPOCH_W-1:0] epoch,

    // Stage-2 operation
    input wire                   p2_valid,
    input wire [`DZ_L2_OP_W-1:0] p2_op,
    input wire [   SET_BITS-1:0] p2_set,
    input wire                   p2_sram,
    input wire [  `DZ_VPN_W-1:0] p2_vpn,
    input wire [   `DZ_PORT_W:0] p2_entry,
    input wire [ `DZ_PORT_W-1:0] p2_port,
    input wire [ `DZ_SLOT_W-1:0] p2_slot,
    input wire [  `DZ_ACC_W-1:0] p2_access,
    input wire [ `DZ_PRIV_W-1:0] p2_priv,
    input wire                   p2_virt,
    input wire [ `DZ_SNAP_W-1:0] p2_ctx,
    input wire                   p2_nofill,
    input wire [`DZ_EPOCH_W-1:0] p2_epoch,
    input wire                   p2_probe,
    input wire [`DZ_EPOCH_W-1:0] p2_stamp,
    input wire [     MSHR_W-1:0] p2_mshr,
    input wire                   p2_marked,
    input wire [`DZ_FAULT_W-1:0] p2_fault,
    input wire [  `DZ_GPA_W-1:0] p2_gpa,
    input wire                   p2_implicit,
    input wire                   p2_fill,
    input wire [  `DZ_PPN_W-1:0] p2_ppn,
    input wire [ `DZ_SIZE_W-1:0] p2_size,
    input wire [ `DZ_PBMT_W-1:0] p2_pbmt,
    input wire                   p2_global,
    input wire [ `DZ_PERM_W-1:0] p2_perm,
    input wire [`DZ_GPERM_W-1:0] p2_gperm,
    input wire [ `DZ_SIZE_W-1:0] p2_s1_size,
    input wire [    HISTORY-1:0] p2_cover,

    // Miss handler: merge search
    output wire [   `DZ_VPN_W-1:0] search_vpn,
    output wire                    search_virt,
    output wire [  `DZ_VMID_W-1:0] search_vmid,
    output wire                    search_s1bare,
    output wire [`DZ_DOMAIN_W-1:0] search_domain,
    output wire                    search_self_valid,
    output wire [      MSHR_W-1:0] search_self,
    input  wire                    search_merge,
    input  wire [      MSHR_W-1:0] search_merge_index,
    input  wire                    free_any,

    // Miss handler: updates
    output wire                  alloc_write,
    output wire [  `DZ_PORT_W:0] alloc_entry,
    output wire                  alloc_miss,
    output wire                  alloc_valid,
    output wire                  alloc_waiter,
    output wire [    MSHR_W-1:0] alloc_link,
    output wire [`DZ_PORT_W-1:0] alloc_port,
    output wire [`DZ_SLOT_W-1:0] alloc_slot,
    output wire [ `DZ_VPN_W-1:0] alloc_vpn,
    output wire [ `DZ_ACC_W-1:0] alloc_access,
    output wire [`DZ_PRIV_W-1:0] alloc_priv,
    output wire                  alloc_virt,
    output wire [`DZ_SNAP_W-1:0] alloc_ctx,
    output wire                  alloc_nofill,
    output wire [     AGE_W-1:0] alloc_age,
    output wire                  alloc_stale,
    output wire [   HISTORY-1:0] alloc_cover,
    output wire                  requeue_valid,
    output wire [    MSHR_W-1:0] requeue_index,
    output wire                  requeue_waiter,
    output wire [    MSHR_W-1:0] requeue_link,
    output wire                  release_valid,
    output wire [    MSHR_W-1:0] release_index,
    output wire                  finish_valid,
    output wire                  finish_marked,
    output wire [    MSHR_W-1:0] finish_index,

    // Sweep engine
    output wire                        m_install_valid,
    output wire [`DZ_FENCE_TYPE_W-1:0] m_install_type,
    output wire [      `DZ_ASID_W-1:0] m_install_asid,
    output wire                        m_install_asid_all,
    output wire [      `DZ_VMID_W-1:0] m_install_vmid,
    output wire                        m_install_vmid_all,
    output wire                        m_flush,
    input  wire                        filter_full,
    output wire                        check_valid,
    output wire                        check_sweep,
    output wire [        SET_BITS-1:0] check_set,
    output wire [                 3:0] check_way_valid,
    output wire [                 3:0] check_way_virt,
    output wire [                 3:0] check_way_global,
    output wire [    4*`DZ_ASID_W-1:0] check_way_asid,
    output wire [    4*`DZ_VMID_W-1:0] check_way_vmid,
    input  wire [                 3:0] check_way_match,

    // Set-array macros, one per way
    output wire [         3:0] ram_en,
    output wire [         3:0] ram_we,
    output wire [SET_BITS-1:0] ram_addr,
    output wire [   RAM_W-1:0] ram_wdata,
    input  wire [ 4*RAM_W-1:0] ram_rdata,

    // Events
    output wire       event_parity,
    output wire [2:0] event_way_errors,
    output wire [7:0] event_parity_set,
    output wire [1:0] event_parity_way
);

  localparam integer WAYS = 4;
  localparam integer SLICE_BITS = (NUM_SLICES == 4) ? 2 : (NUM_SLICES == 2) ? 1 : 0;
  localparam integer TAG_LO = SLICE_BITS + SET_BITS;

  // Operations
  localparam integer OP_W = `DZ_L2_OP_W;
  localparam [OP_W-1:0] OP_FENCE = `DZ_L2_OP_FENCE;
  localparam [OP_W-1:0] OP_DONE = `DZ_L2_OP_DONE;
  localparam [OP_W-1:0] OP_REPLAY = `DZ_L2_OP_REPLAY;
  localparam [OP_W-1:0] OP_REQ = `DZ_L2_OP_REQ;
  localparam [OP_W-1:0] OP_SWEEP = `DZ_L2_OP_SWEEP;

  localparam [`DZ_MODE_W-1:0] MODE_BARE = `DZ_MODE_BARE;

  // Fence stage-2 decode
  wire fence_read;
  wire clear_range;
  wire [SET_BITS-1:0] range_first_set;
  wire [SET_BITS-1:0] range_last_set;
  wire clear_all;
  wire clear_splinter;
  wire [`DZ_FENCE_TYPE_W-1:0] fence_type;
  wire fence_addr_all;
  wire [`DZ_VPN_W-1:4] fence_block_first;
  wire [`DZ_VPN_W-1:4] fence_block_last;
  wire [`DZ_ASID_W-1:0] fence_asid;
  wire fence_asid_all;
  wire [`DZ_VMID_W-1:0] fence_vmid;
  wire fence_vmid_all;

  // Outcome of stage 2
  reg ret_valid_next;
  reg release_valid_next;
  reg retry_valid_next;
  reg ack_next;

  // Derive the address space of stage 2
  wire [`DZ_ASID_W-1:0] key_asid =
      p2_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO];
  wire [`DZ_VMID_W-1:0] key_vmid = p2_ctx[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO];
  wire key_s1bare = p2_virt &&
      (p2_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO] == MODE_BARE);
  wire [`DZ_DOMAIN_W-1:0] key_domain = p2_ctx[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO];
  wire [TAG_W-1:0] key_tag = p2_vpn[`DZ_VPN_W-1:TAG_LO];

  wire is_fence = p2_valid && p2_op == OP_FENCE;
  wire is_done = p2_valid && p2_op == OP_DONE;
  wire is_replay = p2_valid && p2_op == OP_REPLAY;
  wire is_req = p2_valid && p2_op == OP_REQ;
  wire is_sweep = p2_valid && p2_op == OP_SWEEP;
  wire is_lookup = is_replay || is_req;
  wire probe_answer = is_req && p2_probe;

  dz_l2_fence_op #(
      .SLICE_ID  (SLICE_ID),
      .NUM_SLICES(NUM_SLICES),
      .NUM_CORES (NUM_CORES),
      .HYP_EN    (HYP_EN),
      .SET_BITS  (SET_BITS)
  ) u_fence_op (
      .clk                 (clk),
      .rst                 (rst),
      .s_fence_valid       (s_fence_valid),
      .s_fence_type        (s_fence_type),
      .s_fence_vpn         (s_fence_vpn),
      .s_fence_addr_all    (s_fence_addr_all),
      .s_fence_range       (s_fence_range),
      .s_fence_asid        (s_fence_asid),
      .s_fence_asid_all    (s_fence_asid_all),
      .s_fence_vmid        (s_fence_vmid),
      .s_fence_vmid_all    (s_fence_vmid_all),
      .step_valid          (step_valid),
      .write_cycle         (write_valid),
      .step_read           (step_read),
      .step_set            (step_set),
      .step_vpn            (step_vpn),
      .m_mark_valid        (m_mark_valid),
      .m_mark_type         (m_mark_type),
      .m_mark_asid         (m_mark_asid),
      .m_mark_asid_all     (m_mark_asid_all),
      .m_mark_vmid         (m_mark_vmid),
      .m_mark_vmid_all     (m_mark_vmid_all),
      .m_mark_address      (m_mark_address),
      .m_mark_addr_all     (m_mark_addr_all),
      .m_mark_first        (m_mark_first),
      .m_mark_last         (m_mark_last),
      .m_mark_pages        (m_mark_pages),
      .is_fence            (is_fence),
      .filter_full         (filter_full),
      .fence_read          (fence_read),
      .clear_range         (clear_range),
      .range_first_set     (range_first_set),
      .range_last_set      (range_last_set),
      .valid_clear_all     (clear_all),
      .valid_clear_splinter(clear_splinter),
      .fence_type          (fence_type),
      .fence_addr_all      (fence_addr_all),
      .fence_block_first   (fence_block_first),
      .fence_block_last    (fence_block_last),
      .fence_asid          (fence_asid),
      .fence_asid_all      (fence_asid_all),
      .fence_vmid          (fence_vmid),
      .fence_vmid_all      (fence_vmid_all),
      .m_install_valid     (m_install_valid),
      .m_install_type      (m_install_type),
      .m_install_asid      (m_install_asid),
      .m_install_asid_all  (m_install_asid_all),
      .m_install_vmid      (m_install_vmid),
      .m_install_vmid_all  (m_install_vmid_all),
      .m_flush             (m_flush)
  );

  // Keep the fences that entered, and judge misses and completions against them
  // A completion is matched by its leaf page, the VS-stage leaf at V=1.
  wire [`DZ_SIZE_W-1:0] leaf_size = p2_virt ? p2_s1_size : p2_size;
  wire leaf_stale;
  dz_fence_history #(
      .NUM_CORES(NUM_CORES),
      .DEPTH    (HISTORY),
      .AGE_W    (AGE_W)
  ) u_history (
      .clk             (clk),
      .rst             (rst),
      .s_enter_valid   (m_mark_valid),
      .s_enter_type    (m_mark_type),
      .s_enter_asid    (m_mark_asid),
      .s_enter_asid_all(m_mark_asid_all),
      .s_enter_vmid    (m_mark_vmid),
      .s_enter_vmid_all(m_mark_vmid_all),
      .s_enter_addr_all(m_mark_addr_all),
      .s_enter_first   (m_mark_first),
      .s_enter_last    (m_mark_last),
      .s_req_valid     (s_req_valid),
      .s_req_take      (s_req_valid && s_req_ready),
      .s_req_entry     (s_req_entry),
      .s_release_valid (s_release_valid),
      .s_release_entry (s_release_entry),
      .count           (epoch),
      .miss_entry      (p2_entry),
      .miss_epoch      (p2_epoch),
      .miss_virt       (p2_virt),
      .miss_asid       (key_asid),
      .miss_vmid       (key_vmid),
      .miss_age        (alloc_age),
      .miss_stale      (alloc_stale),
      .miss_cover      (alloc_cover),
      .leaf_block      (p2_vpn[`DZ_VPN_W-1:4]),
      .leaf_size       (leaf_size),
      .leaf_global     (p2_global),
      .leaf_cover      (p2_cover),
      .leaf_stale      (leaf_stale)
  );

  // Look up the set and the superpage array
  wire fill_ok = is_done && p2_fill && !p2_marked && !p2_nofill && !leaf_stale;
  wire fill_set = fill_ok && p2_size == `DZ_SIZE_4K;
  wire fill_sp = fill_ok && p2_size != `DZ_SIZE_4K;
  wire [WAYS-1:0] way_valid;
  wire [WAYS-1:0] parity_error;
  wire look_hit;
  wire [`DZ_PPN_W-1:0] hit_ppn;
  wire [`DZ_SIZE_W-1:0] hit_size;
  wire [`DZ_PBMT_W-1:0] hit_pbmt;
  wire hit_global;
  wire [`DZ_PERM_W-1:0] hit_perm;
  wire [`DZ_GPERM_W-1:0] hit_gperm;
  wire [`DZ_SIZE_W-1:0] hit_s1_size;

  dz_l2_lookup #(
      .PARITY_EN     (PARITY_EN),
      .SET_BITS      (SET_BITS),
      .SP_ENTRIES    (SP_ENTRIES),
      .SP_INDEX_W    (SP_INDEX_W),
      .TAG_W         (TAG_W),
      .RAM_W         (RAM_W),
      .BLOCK_SET_BITS(4 - SLICE_BITS)
  ) u_lookup (
      .clk              (clk),
      .rst              (rst),
      .sram_read        (sram_read),
      .read_set         (s1_set),
      .ram_en           (ram_en),
      .ram_we           (ram_we),
      .ram_addr         (ram_addr),
      .ram_wdata        (ram_wdata),
      .ram_rdata        (ram_rdata),
      .set              (p2_set),
      .sram             (p2_valid && p2_sram),
      .key_tag          (key_tag),
      .key_vpn          (p2_vpn),
      .key_virt         (p2_virt),
      .key_asid         (key_asid),
      .key_vmid         (key_vmid),
      .key_s1bare       (key_s1bare),
      .key_domain       (key_domain),
      .key_global       (p2_global),
      .lookup           (is_lookup),
      .access           (p2_access),
      .priv             (p2_priv),
      .s1_sum           (p2_ctx[`DZ_SNAP_S1_SUM]),
      .s1_mxr           (p2_ctx[`DZ_SNAP_S1_MXR]),
      .g_mxr            (p2_ctx[`DZ_SNAP_G_MXR]),
      .check_way_match  (check_way_match),
      .clear_all        (clear_all),
      .clear_splinter   (clear_splinter),
      .clear_range      (clear_range),
      .range_first_set  (range_first_set),
      .range_last_set   (range_last_set),
      .sweep            (is_sweep),
      .fill_set         (fill_set),
      .fill_sp          (fill_sp),
      .fill_ppn         (p2_ppn),
      .fill_size        (p2_size),
      .fill_pbmt        (p2_pbmt),
      .fill_global      (p2_global),
      .fill_perm        (p2_perm),
      .fill_gperm       (p2_gperm),
      .fill_s1_size     (p2_s1_size),
      .write_valid      (write_valid),
      .fence_valid      (is_fence),
      .fence_read       (fence_read),
      .fence_type       (fence_type),
      .fence_addr_all   (fence_addr_all),
      .fence_block_first(fence_block_first),
      .fence_block_last (fence_block_last),
      .fence_asid       (fence_asid),
      .fence_asid_all   (fence_asid_all),
      .fence_vmid       (fence_vmid),
      .fence_vmid_all   (fence_vmid_all),
      .way_valid        (way_valid),
      .parity_error     (parity_error),
      .way_virt         (check_way_virt),
      .way_global       (check_way_global),
      .check_way_asid   (check_way_asid),
      .check_way_vmid   (check_way_vmid),
      .look_hit         (look_hit),
      .look_ppn         (hit_ppn),
      .look_size        (hit_size),
      .look_pbmt        (hit_pbmt),
      .look_global      (hit_global),
      .look_perm        (hit_perm),
      .look_gperm       (hit_gperm),
      .look_s1_size     (hit_s1_size)
  );

  // Check the sweep filter
  // The filter sees the valid bits read in stage 1. A way with a parity error
  // may match there, but its hit and its sweep clear are masked by way_live.
  assign check_valid = is_lookup || is_sweep;
  assign check_sweep = is_sweep;
  assign check_set = p2_set;
  assign check_way_valid = way_valid;

  wire lookup_hit = is_lookup && !p2_nofill && look_hit;
  wire merge = search_merge && !p2_nofill;
  wire req_miss = is_req && !lookup_hit;
  wire replay_miss = is_replay && !lookup_hit;

  // Update the miss handler
  assign search_vpn = p2_vpn;
  assign search_virt = p2_virt;
  assign search_vmid = key_vmid;
  assign search_s1bare = key_s1bare;
  assign search_domain = key_domain;
  assign search_self_valid = is_replay;
  assign search_self = p2_mshr;

  // Keep a probe out of the miss handler, so it takes no MSHR and never joins the refused list
  assign alloc_write = is_req && !p2_probe;
  assign alloc_entry = p2_entry;
  assign alloc_miss = req_miss;
  assign alloc_valid = req_miss && free_any && !p2_probe;
  assign alloc_waiter = merge;
  assign alloc_link = search_merge_index;
  assign alloc_port = p2_port;
  assign alloc_slot = p2_slot;
  assign alloc_vpn = p2_vpn;
  assign alloc_access = p2_access;
  assign alloc_priv = p2_priv;
  assign alloc_virt = p2_virt;
  assign alloc_ctx = p2_ctx;
  assign alloc_nofill = p2_nofill;
  assign requeue_valid = replay_miss;
  assign requeue_index = p2_mshr;
  assign requeue_waiter = merge;
  assign requeue_link = search_merge_index;
  assign release_valid = is_replay && lookup_hit;
  assign release_index = p2_mshr;
  assign finish_valid = is_done;
  assign finish_marked = p2_marked;
  assign finish_index = p2_mshr;

  // Outputs of stage 2
  // A marked completion answers nobody, its primary replays without fill instead. A probe is
  // answered and released whatever its lookup found, absent unless it hit.
  always @(*) begin
    ret_valid_next = lookup_hit || (is_done && !p2_marked) || probe_answer;
    release_valid_next = is_req && (lookup_hit || free_any || p2_probe);
    retry_valid_next = req_miss && !free_any && !p2_probe;
    ack_next = is_fence;
  end

  // Register the response
  dz_l2_respond #(
      .SET_BITS(SET_BITS)
  ) u_respond (
      .clk             (clk),
      .rst             (rst),
      .answer          (ret_valid_next),
      .probe           (probe_answer),
      .absent          (probe_answer && !lookup_hit),
      .release_entry   (release_valid_next),
      .retry_entry     (retry_valid_next),
      .fence_last      (ack_next),
      .parity_error    (parity_error),
      .set             (p2_set),
      .entry           (p2_entry),
      .port            (p2_port),
      .slot            (p2_slot),
      .answer_epoch    (p2_stamp),
      .from_done       (is_done),
      .done_fault      (p2_fault),
      .done_gpa        (p2_gpa),
      .done_implicit   (p2_implicit),
      .done_fill       (p2_fill && !p2_marked && !p2_nofill && !leaf_stale),
      .done_ppn        (p2_ppn),
      .done_size       (p2_size),
      .done_pbmt       (p2_pbmt),
      .done_global     (p2_global),
      .done_perm       (p2_perm),
      .done_gperm      (p2_gperm),
      .done_s1_size    (p2_s1_size),
      .hit_ppn         (hit_ppn),
      .hit_size        (hit_size),
      .hit_pbmt        (hit_pbmt),
      .hit_global      (hit_global),
      .hit_perm        (hit_perm),
      .hit_gperm       (hit_gperm),
      .hit_s1_size     (hit_s1_size),
      .s_release_valid (s_release_valid),
      .s_release_entry (s_release_entry),
      .s_retry_valid   (s_retry_valid),
      .s_retry_entry   (s_retry_entry),
      .m_ret_valid     (m_ret_valid),
      .m_ret_port      (m_ret_port),
      .m_ret_slot      (m_ret_slot),
      .m_ret_fault     (m_ret_fault),
      .m_ret_ppn       (m_ret_ppn),
      .m_ret_size      (m_ret_size),
      .m_ret_pbmt      (m_ret_pbmt),
      .m_ret_gpa       (m_ret_gpa),
      .m_ret_implicit  (m_ret_implicit),
      .m_ret_fill      (m_ret_fill),
      .m_ret_global    (m_ret_global),
      .m_ret_perm      (m_ret_perm),
      .m_ret_gperm     (m_ret_gperm),
      .m_ret_s1_size   (m_ret_s1_size),
      .m_ret_epoch     (m_ret_epoch),
      .m_ret_probe     (m_ret_probe),
      .m_ret_absent    (m_ret_absent),
      .s_fence_ack     (s_fence_ack),
      .event_parity    (event_parity),
      .event_way_errors(event_way_errors),
      .event_parity_set(event_parity_set),
      .event_parity_way(event_parity_way)
  );

endmodule
