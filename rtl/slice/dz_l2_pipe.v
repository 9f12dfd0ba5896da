// L2 slice pipeline

`include "dz_defs.vh"

module dz_l2_pipe #(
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

    // Walk completions
    input  wire                   s_done_valid,
    output wire                   s_done_ready,
    input  wire [     MSHR_W-1:0] s_done_mshr,
    input  wire                   s_done_marked,
    input  wire [`DZ_FAULT_W-1:0] s_done_fault,
    input  wire [  `DZ_GPA_W-1:0] s_done_gpa,
    input  wire                   s_done_implicit,
    input  wire                   s_done_fill,
    input  wire [  `DZ_PPN_W-1:0] s_done_ppn,
    input  wire [ `DZ_SIZE_W-1:0] s_done_size,
    input  wire [ `DZ_PBMT_W-1:0] s_done_pbmt,
    input  wire                   s_done_global,
    input  wire [ `DZ_PERM_W-1:0] s_done_perm,
    input  wire [`DZ_GPERM_W-1:0] s_done_gperm,
    input  wire [ `DZ_SIZE_W-1:0] s_done_s1_size,

    // Miss handler: replays
    input  wire                  s_replay_valid,
    output wire                  s_replay_ready,
    input  wire [    MSHR_W-1:0] s_replay_index,
    input  wire [`DZ_PORT_W-1:0] s_replay_port,
    input  wire [`DZ_SLOT_W-1:0] s_replay_slot,
    input  wire [ `DZ_VPN_W-1:0] s_replay_vpn,
    input  wire [ `DZ_ACC_W-1:0] s_replay_access,
    input  wire [`DZ_PRIV_W-1:0] s_replay_priv,
    input  wire                  s_replay_virt,
    input  wire [`DZ_SNAP_W-1:0] s_replay_ctx,
    input  wire                  s_replay_nofill,

    // Miss handler: entry of a walk completion
    output wire [    MSHR_W-1:0] done_index,
    input  wire [`DZ_PORT_W-1:0] done_port,
    input  wire [`DZ_SLOT_W-1:0] done_slot,
    input  wire [ `DZ_VPN_W-1:0] done_vpn,
    input  wire [ `DZ_ACC_W-1:0] done_access,
    input  wire [`DZ_PRIV_W-1:0] done_priv,
    input  wire                  done_virt,
    input  wire [`DZ_SNAP_W-1:0] done_ctx,
    input  wire                  done_nofill,
    input  wire                  done_stale,
    input  wire [   HISTORY-1:0] done_cover,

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
    input  wire                        s_sweep_valid,
    output wire                        s_sweep_ready,
    input  wire [        SET_BITS-1:0] s_sweep_set,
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

    // Events
    output wire       event_parity,
    output wire [2:0] event_way_errors,
    output wire [7:0] event_parity_set,
    output wire [1:0] event_parity_way
);

  localparam integer WAYS = 4;

  // Macro links
  wire [WAYS-1:0] ram_en;
  wire [WAYS-1:0] ram_we;
  wire [SET_BITS-1:0] ram_addr;
  wire [RAM_W-1:0] ram_wdata;
  wire [WAYS*RAM_W-1:0] ram_rdata;

  // Stage-1 links
  wire step_valid;
  wire step_read;
  wire [SET_BITS-1:0] step_set;
  wire [`DZ_VPN_W-1:0] step_vpn;
  wire [`DZ_EPOCH_W-1:0] epoch;
  wire sram_read;
  wire [SET_BITS-1:0] s1_set;
  wire write_valid;

  // Stage-2 operation
  wire p2_valid;
  wire [`DZ_L2_OP_W-1:0] p2_op;
  wire [SET_BITS-1:0] p2_set;
  wire p2_sram;
  wire [`DZ_VPN_W-1:0] p2_vpn;
  wire [`DZ_PORT_W:0] p2_entry;
  wire [`DZ_PORT_W-1:0] p2_port;
  wire [`DZ_SLOT_W-1:0] p2_slot;
  wire [`DZ_ACC_W-1:0] p2_access;
  wire [`DZ_PRIV_W-1:0] p2_priv;
  wire p2_virt;
  wire [`DZ_SNAP_W-1:0] p2_ctx;
  wire p2_nofill;
  wire p2_probe;
  wire [`DZ_EPOCH_W-1:0] p2_epoch;
  wire [`DZ_EPOCH_W-1:0] p2_stamp;
  wire [MSHR_W-1:0] p2_mshr;
  wire p2_marked;
  wire [`DZ_FAULT_W-1:0] p2_fault;
  wire [`DZ_GPA_W-1:0] p2_gpa;
  wire p2_implicit;
  wire p2_fill;
  wire [`DZ_PPN_W-1:0] p2_ppn;
  wire [`DZ_SIZE_W-1:0] p2_size;
  wire [`DZ_PBMT_W-1:0] p2_pbmt;
  wire p2_global;
  wire [`DZ_PERM_W-1:0] p2_perm;
  wire [`DZ_GPERM_W-1:0] p2_gperm;
  wire [`DZ_SIZE_W-1:0] p2_s1_size;
  wire [HISTORY-1:0] p2_cover;

  // Arbitrate and select stage 1
  dz_l2_issue #(
      .NUM_SLICES(NUM_SLICES),
      .SET_BITS  (SET_BITS),
      .MSHR_W    (MSHR_W),
      .HISTORY   (HISTORY)
  ) u_issue (
      .clk            (clk),
      .rst            (rst),
      .step_valid     (step_valid),
      .step_read      (step_read),
      .step_set       (step_set),
      .step_vpn       (step_vpn),
      .step_mark      (m_mark_valid),
      .write_cycle    (write_valid),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_entry    (s_req_entry),
      .s_req_port     (s_req_port),
      .s_req_slot     (s_req_slot),
      .s_req_vpn      (s_req_vpn),
      .s_req_access   (s_req_access),
      .s_req_priv     (s_req_priv),
      .s_req_virt     (s_req_virt),
      .s_req_ctx      (s_req_ctx),
      .s_req_nofill   (s_req_nofill),
      .s_req_epoch    (s_req_epoch),
      .s_req_probe    (s_req_probe),
      .s_done_valid   (s_done_valid),
      .s_done_ready   (s_done_ready),
      .s_done_mshr    (s_done_mshr),
      .s_done_marked  (s_done_marked),
      .s_done_fault   (s_done_fault),
      .s_done_gpa     (s_done_gpa),
      .s_done_implicit(s_done_implicit),
      .s_done_fill    (s_done_fill),
      .s_done_ppn     (s_done_ppn),
      .s_done_size    (s_done_size),
      .s_done_pbmt    (s_done_pbmt),
      .s_done_global  (s_done_global),
      .s_done_perm    (s_done_perm),
      .s_done_gperm   (s_done_gperm),
      .s_done_s1_size (s_done_s1_size),
      .s_replay_valid (s_replay_valid),
      .s_replay_ready (s_replay_ready),
      .s_replay_index (s_replay_index),
      .s_replay_port  (s_replay_port),
      .s_replay_slot  (s_replay_slot),
      .s_replay_vpn   (s_replay_vpn),
      .s_replay_access(s_replay_access),
      .s_replay_priv  (s_replay_priv),
      .s_replay_virt  (s_replay_virt),
      .s_replay_ctx   (s_replay_ctx),
      .s_replay_nofill(s_replay_nofill),
      .done_index     (done_index),
      .done_port      (done_port),
      .done_slot      (done_slot),
      .done_vpn       (done_vpn),
      .done_access    (done_access),
      .done_priv      (done_priv),
      .done_virt      (done_virt),
      .done_ctx       (done_ctx),
      .done_nofill    (done_nofill),
      .done_stale     (done_stale),
      .done_cover     (done_cover),
      .s_sweep_valid  (s_sweep_valid),
      .s_sweep_ready  (s_sweep_ready),
      .s_sweep_set    (s_sweep_set),
      .sram_read      (sram_read),
      .s1_set         (s1_set),
      .epoch          (epoch),
      .p2_valid_reg   (p2_valid),
      .p2_op_reg      (p2_op),
      .p2_set_reg     (p2_set),
      .p2_sram_reg    (p2_sram),
      .p2_vpn_reg     (p2_vpn),
      .p2_entry_reg   (p2_entry),
      .p2_port_reg    (p2_port),
      .p2_slot_reg    (p2_slot),
      .p2_access_reg  (p2_access),
      .p2_priv_reg    (p2_priv),
      .p2_virt_reg    (p2_virt),
      .p2_ctx_reg     (p2_ctx),
      .p2_nofill_reg  (p2_nofill),
      .p2_epoch_reg   (p2_epoch),
      .p2_probe_reg   (p2_probe),
      .p2_stamp_reg   (p2_stamp),
      .p2_mshr_reg    (p2_mshr),
      .p2_marked_reg  (p2_marked),
      .p2_fault_reg   (p2_fault),
      .p2_gpa_reg     (p2_gpa),
      .p2_implicit_reg(p2_implicit),
      .p2_fill_reg    (p2_fill),
      .p2_ppn_reg     (p2_ppn),
      .p2_size_reg    (p2_size),
      .p2_pbmt_reg    (p2_pbmt),
      .p2_global_reg  (p2_global),
      .p2_perm_reg    (p2_perm),
      .p2_gperm_reg   (p2_gperm),
      .p2_s1_size_reg (p2_s1_size),
      .p2_cover_reg   (p2_cover)
  );

  // Compare in stage 2 and register the response
  dz_l2_compare #(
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
      .HISTORY   (HISTORY),
      .AGE_W     (AGE_W)
  ) u_compare (
      .clk(clk),
      .rst(rst),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_entry(s_req_entry),
      .s_release_valid(s_release_valid),
      .s_release_entry(s_release_entry),
      .s_retry_valid(s_retry_valid),
      .s_retry_entry(s_retry_entry),
      .m_ret_valid(m_ret_valid),
      .m_ret_port(m_ret_port),
      .m_ret_slot(m_ret_slot),
      .m_ret_fault(m_ret_fault),
      .m_ret_ppn(m_ret_ppn),
      .m_ret_size(m_ret_size),
      .m_ret_pbmt(m_ret_pbmt),
      .m_ret_gpa(m_ret_gpa),
      .m_ret_implicit(m_ret_implicit),
      .m_ret_fill(m_ret_fill),
      .m_ret_global(m_ret_global),
      .m_ret_perm(m_ret_perm),
      .m_ret_gperm(m_ret_gperm),
      .m_ret_s1_size(m_ret_s1_size),
      .m_ret_epoch(m_ret_epoch),
      .m_ret_probe(m_ret_probe),
      .m_ret_absent(m_ret_absent),
      .s_fence_valid(s_fence_valid),
      .s_fence_type(s_fence_type),
      .s_fence_vpn(s_fence_vpn),
      .s_fence_addr_all(s_fence_addr_all),
      .s_fence_range(s_fence_range),
      .s_fence_asid(s_fence_asid),
      .s_fence_asid_all(s_fence_asid_all),
      .s_fence_vmid(s_fence_vmid),
      .s_fence_vmid_all(s_fence_vmid_all),
      .s_fence_ack(s_fence_ack),
      .m_mark_valid(m_mark_valid),
      .m_mark_type(m_mark_type),
      .m_mark_asid(m_mark_asid),
      .m_mark_asid_all(m_mark_asid_all),
      .m_mark_vmid(m_mark_vmid),
      .m_mark_vmid_all(m_mark_vmid_all),
      .m_mark_address(m_mark_address),
      .m_mark_addr_all(m_mark_addr_all),
      .m_mark_first(m_mark_first),
      .m_mark_last(m_mark_last),
      .m_mark_pages(m_mark_pages),
      .step_valid(step_valid),
      .step_read(step_read),
      .step_set(step_set),
      .step_vpn(step_vpn),
      .sram_read(sram_read),
      .s1_set(s1_set),
      .write_valid(write_valid),
      .epoch(epoch),
      .p2_valid(p2_valid),
      .p2_op(p2_op),
      .p2_set(p2_set),
      .p2_sram(p2_sram),
      .p2_vpn(p2_vpn),
      .p2_entry(p2_entry),
      .p2_port(p2_port),
      .p2_slot(p2_slot),
      .p2_access(p2_access),
      .p2_priv(p2_priv),
      .p2_virt(p2_virt),
      .p2_ctx(p2_ctx),
      .p2_nofill(p2_nofill),
      .p2_epoch(p2_epoch),
      .p2_probe(p2_probe),
      .p2_stamp(p2_stamp),
      .p2_mshr(p2_mshr),
      .p2_marked(p2_marked),
      .p2_fault(p2_fault),
      .p2_gpa(p2_gpa),
      .p2_implicit(p2_implicit),
      .p2_fill(p2_fill),
      .p2_ppn(p2_ppn),
      .p2_size(p2_size),
      .p2_pbmt(p2_pbmt),
      .p2_global(p2_global),
      .p2_perm(p2_perm),
      .p2_gperm(p2_gperm),
      .p2_s1_size(p2_s1_size),
      .p2_cover(p2_cover),
      .search_vpn(search_vpn),
      .search_virt(search_virt),
      .search_vmid(search_vmid),
      .search_s1bare(search_s1bare),
      .search_domain(search_domain),
      .search_self_valid(search_self_valid),
      .search_self(search_self),
      .search_merge(search_merge),
      .search_merge_index(search_merge_index),
      .free_any(free_any),
      .alloc_write(alloc_write),
      .alloc_entry(alloc_entry),
      .alloc_miss(alloc_miss),
      .alloc_valid(alloc_valid),
      .alloc_waiter(alloc_waiter),
      .alloc_link(alloc_link),
      .alloc_port(alloc_port),
      .alloc_slot(alloc_slot),
      .alloc_vpn(alloc_vpn),
      .alloc_access(alloc_access),
      .alloc_priv(alloc_priv),
      .alloc_virt(alloc_virt),
      .alloc_ctx(alloc_ctx),
      .alloc_nofill(alloc_nofill),
      .alloc_age(alloc_age),
      .alloc_stale(alloc_stale),
      .alloc_cover(alloc_cover),
      .requeue_valid(requeue_valid),
      .requeue_index(requeue_index),
      .requeue_waiter(requeue_waiter),
      .requeue_link(requeue_link),
      .release_valid(release_valid),
      .release_index(release_index),
      .finish_valid(finish_valid),
      .finish_marked(finish_marked),
      .finish_index(finish_index),
      .m_install_valid(m_install_valid),
      .m_install_type(m_install_type),
      .m_install_asid(m_install_asid),
      .m_install_asid_all(m_install_asid_all),
      .m_install_vmid(m_install_vmid),
      .m_install_vmid_all(m_install_vmid_all),
      .m_flush(m_flush),
      .filter_full(filter_full),
      .check_valid(check_valid),
      .check_sweep(check_sweep),
      .check_set(check_set),
      .check_way_valid(check_way_valid),
      .check_way_virt(check_way_virt),
      .check_way_global(check_way_global),
      .check_way_asid(check_way_asid),
      .check_way_vmid(check_way_vmid),
      .check_way_match(check_way_match),
      .ram_en(ram_en),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata),
      .event_parity(event_parity),
      .event_way_errors(event_way_errors),
      .event_parity_set(event_parity_set),
      .event_parity_way(event_parity_way)
  );

  // Set-array macros
  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : gen_way_ram
      dz_ram_sp #(
          .DEPTH (1 << SET_BITS),
          .ADDR_W(SET_BITS),
          .WIDTH (RAM_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[g]),
          .we   (ram_we[g]),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[g*RAM_W+:RAM_W])
      );
    end
  endgenerate

endmodule
