// L1 TLB

`include "dz_defs.vh"

module dz_l1_tlb #(
    parameter integer ENTRIES = 48,
    parameter integer TAG_W = 6,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer STARVE_LIMIT = 8
) (
    input wire clk,
    input wire rst,

    // Core request
    input  wire                  s_req_valid,
    output wire                  s_req_ready,
    input  wire [  `DZ_VA_W-1:0] s_req_va,
    input  wire [ `DZ_ACC_W-1:0] s_req_access,
    input  wire [`DZ_PRIV_W-1:0] s_req_priv,
    input  wire                  s_req_virt,
    input  wire [     TAG_W-1:0] s_req_tag,

    // Core response
    output wire                   m_rsp_valid,
    output wire [      TAG_W-1:0] m_rsp_tag,
    output wire [`DZ_FAULT_W-1:0] m_rsp_fault,
    output wire [  `DZ_PPN_W-1:0] m_rsp_ppn,
    output wire [ `DZ_SIZE_W-1:0] m_rsp_size,
    output wire [ `DZ_PBMT_W-1:0] m_rsp_pbmt,
    output wire [  `DZ_GPA_W-1:0] m_rsp_gpa,
    output wire                   m_rsp_implicit,

    // Current context of this core
    input wire [`DZ_CTX_W-1:0] ctx,

    // Miss to the request network
    output wire                   m_miss_valid,
    output wire [`DZ_SLICE_W-1:0] m_miss_slice,
    output wire [ `DZ_SLOT_W-1:0] m_miss_slot,
    output wire [  `DZ_VPN_W-1:0] m_miss_vpn,
    output wire [  `DZ_ACC_W-1:0] m_miss_access,
    output wire [ `DZ_PRIV_W-1:0] m_miss_priv,
    output wire                   m_miss_virt,
    output wire [ `DZ_SNAP_W-1:0] m_miss_ctx,
    output wire                   m_miss_nofill,
    output wire [`DZ_EPOCH_W-1:0] m_miss_epoch,
    input  wire [ NUM_SLICES-1:0] m_miss_credit,

    // Return buses, one per slice, valid already decoded for this port
    input wire [            NUM_SLICES-1:0] s_ret_valid,
    input wire [ NUM_SLICES*`DZ_SLOT_W-1:0] s_ret_slot,
    input wire [NUM_SLICES*`DZ_FAULT_W-1:0] s_ret_fault,
    input wire [  NUM_SLICES*`DZ_PPN_W-1:0] s_ret_ppn,
    input wire [ NUM_SLICES*`DZ_SIZE_W-1:0] s_ret_size,
    input wire [ NUM_SLICES*`DZ_PBMT_W-1:0] s_ret_pbmt,
    input wire [  NUM_SLICES*`DZ_GPA_W-1:0] s_ret_gpa,
    input wire [            NUM_SLICES-1:0] s_ret_implicit,
    input wire [            NUM_SLICES-1:0] s_ret_fill,
    input wire [            NUM_SLICES-1:0] s_ret_global,
    input wire [ NUM_SLICES*`DZ_PERM_W-1:0] s_ret_perm,
    input wire [NUM_SLICES*`DZ_GPERM_W-1:0] s_ret_gperm,
    input wire [ NUM_SLICES*`DZ_SIZE_W-1:0] s_ret_s1_size,

    // Phase-2 fence descriptor
    input  wire                         fence_valid,
    input  wire [ `DZ_FENCE_TYPE_W-1:0] fence_type,
    input  wire [        `DZ_VPN_W-1:0] fence_vpn,
    input  wire                         fence_addr_all,
    input  wire [`DZ_FENCE_RANGE_W-1:0] fence_range,
    input  wire [       `DZ_ASID_W-1:0] fence_asid,
    input  wire                         fence_asid_all,
    input  wire [       `DZ_VMID_W-1:0] fence_vmid,
    input  wire                         fence_vmid_all,
    output wire                         fence_ack,
    output wire                         fence_starve,

    // Events
    output wire event_lookup,
    output wire event_hit
);

  localparam integer NUM_SLOTS = 1 << `DZ_SLOT_W;
  localparam integer COUNT_W = $clog2(STARVE_LIMIT + 1);
  localparam integer VA_KEEP_W = `DZ_GPA_W;
  localparam integer SLICE_CODES = 1 << `DZ_SLICE_W;
  localparam integer SNAP_G_W = `DZ_SNAP_G_MODE_HI - `DZ_SNAP_G_ROOT_LO + 1;

  // Slot states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WAIT = 2'd1;
  localparam [1:0] SLOT_SENT = 2'd2;
  localparam [1:0] SLOT_RETURNED = 2'd3;

  // Miss request word: {va[49:0], access, priv, virt, tag, snapshot, slice}
  localparam integer REQ_SLICE_LO = 0;
  localparam integer REQ_SNAP_LO = REQ_SLICE_LO + `DZ_SLICE_W;
  localparam integer REQ_TAG_LO = REQ_SNAP_LO + `DZ_SNAP_W;
  localparam integer REQ_VIRT = REQ_TAG_LO + TAG_W;
  localparam integer REQ_PRIV_LO = REQ_VIRT + 1;
  localparam integer REQ_ACCESS_LO = REQ_PRIV_LO + `DZ_PRIV_W;
  localparam integer REQ_VA_LO = REQ_ACCESS_LO + `DZ_ACC_W;
  localparam integer REQ_W = REQ_VA_LO + VA_KEEP_W;

  // Returned word: {fault, ppn, size, pbmt, gpa, implicit, fill, global, perm, gperm, s1_size}
  localparam integer RET_S1_SIZE_LO = 0;
  localparam integer RET_GPERM_LO = RET_S1_SIZE_LO + `DZ_SIZE_W;
  localparam integer RET_PERM_LO = RET_GPERM_LO + `DZ_GPERM_W;
  localparam integer RET_GLOBAL = RET_PERM_LO + `DZ_PERM_W;
  localparam integer RET_FILL = RET_GLOBAL + 1;
  localparam integer RET_IMPLICIT = RET_FILL + 1;
  localparam integer RET_GPA_LO = RET_IMPLICIT + 1;
  localparam integer RET_PBMT_LO = RET_GPA_LO + `DZ_GPA_W;
  localparam integer RET_SIZE_LO = RET_PBMT_LO + `DZ_PBMT_W;
  localparam integer RET_PPN_LO = RET_SIZE_LO + `DZ_SIZE_W;
  localparam integer RET_FAULT_LO = RET_PPN_LO + `DZ_PPN_W;
  localparam integer RET_W = RET_FAULT_LO + `DZ_FAULT_W;

  // The shared helpers read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Supported translation modes
  function automatic mode_supported;
    input [`DZ_MODE_W-1:0] mode;
    begin
      mode_supported = (mode == `DZ_MODE_BARE) || (mode == `DZ_MODE_SV39) ||
          (mode == `DZ_MODE_SV48);
    end
  endfunction

  // Current context fields
  wire [ `DZ_MODE_W-1:0] satp_mode;
  wire [ `DZ_MODE_W-1:0] vsatp_mode;
  wire [ `DZ_MODE_W-1:0] hgatp_mode;
  wire [ `DZ_ASID_W-1:0] satp_asid;
  wire [ `DZ_ASID_W-1:0] vsatp_asid;
  wire [ `DZ_VMID_W-1:0] hgatp_vmid;
  wire [ `DZ_SNAP_W-1:0] snapshot_v0;
  wire [ `DZ_SNAP_W-1:0] snapshot_v1;
  wire                   satp_supported;
  wire                   vsatp_supported;
  wire                   hgatp_supported;

  // Request decode
  wire                   req_accept;
  wire [  `DZ_VPN_W-1:0] req_vpn;
  wire [`DZ_SLICE_W-1:0] req_slice;
  wire                   req_machine;
  wire [ `DZ_MODE_W-1:0] req_s1_mode;
  wire                   req_first_bad;
  wire                   req_second_bad;
  wire                   req_all_bare;
  wire                   req_noncanonical;
  wire                   req_gpa_bad;
  wire                   req_pa_bad;
  wire                   req_s1bare;
  wire [ `DZ_SNAP_W-1:0] req_snapshot;
  wire [      REQ_W-1:0] req_word;
  reg                    local_answer;
  reg  [`DZ_FAULT_W-1:0] local_fault;
  wire                   req_lookup;
  wire                   req_miss;

  // Array lookup
  wire                   lookup_hit;
  wire [  `DZ_PPN_W-1:0] lookup_ppn;
  wire [ `DZ_SIZE_W-1:0] lookup_size;
  wire [ `DZ_PBMT_W-1:0] lookup_pbmt;

  // Match vector, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ENTRIES-1:0] lookup_match;
  /* verilator lint_on UNUSEDSIGNAL */

  // Miss slots
  reg  [            1:0] slot_state_reg    [ 0:NUM_SLOTS-1];
  reg  [            1:0] slot_state_next   [ 0:NUM_SLOTS-1];
  reg  [    COUNT_W-1:0] slot_count_reg    [ 0:NUM_SLOTS-1];
  reg  [    COUNT_W-1:0] slot_count_next   [ 0:NUM_SLOTS-1];
  reg  [  NUM_SLOTS-1:0] slot_marked_reg;
  reg  [  NUM_SLOTS-1:0] slot_marked_next;
  reg  [  NUM_SLOTS-1:0] slot_nofill_reg;
  reg  [  NUM_SLOTS-1:0] slot_nofill_next;
  reg  [      REQ_W-1:0] slot_req_reg      [ 0:NUM_SLOTS-1];
  reg  [      RET_W-1:0] slot_ret_reg      [ 0:NUM_SLOTS-1];
  reg  [  NUM_SLOTS-1:0] slot_free;
  reg  [  NUM_SLOTS-1:0] slot_returned;
  reg  [  NUM_SLOTS-1:0] slot_stale;
  reg  [  NUM_SLOTS-1:0] slot_sendable;
  reg  [  NUM_SLOTS-1:0] slot_covered;

  // Holding register
  reg                    hold_valid_reg;
  reg                    hold_valid_next;
  reg  [      REQ_W-1:0] hold_req_reg;

  // Returns by slot
  reg  [      RET_W-1:0] ret_word          [0:NUM_SLICES-1];
  reg  [  NUM_SLOTS-1:0] ret_arrive;
  reg  [      RET_W-1:0] ret_slot_word     [ 0:NUM_SLOTS-1];

  // Slot selection
  reg                    alloc_valid;
  reg  [ `DZ_SLOT_W-1:0] alloc_slot;
  reg                    any_free;
  reg  [ `DZ_SLOT_W-1:0] free_slot;
  wire [      REQ_W-1:0] alloc_req;
  reg  [SLICE_CODES-1:0] credit_free;
  reg                    send_valid;
  reg  [ `DZ_SLOT_W-1:0] send_slot;
  reg  [ `DZ_SLOT_W-1:0] send_index;
  reg  [ `DZ_SLOT_W-1:0] send_pointer_reg;
  reg  [ `DZ_SLOT_W-1:0] send_pointer_next;
  reg                    answer_valid;
  reg  [ `DZ_SLOT_W-1:0] answer_slot;

  // Returned answer
  wire [      REQ_W-1:0] answer_req;
  wire [      RET_W-1:0] answer_ret;
  wire [`DZ_FAULT_W-1:0] answer_fault;
  wire                   answer_ok;
  wire [ `DZ_ASID_W-1:0] answer_asid;
  wire [ `DZ_VMID_W-1:0] answer_vmid;
  wire                   answer_s1bare;
  wire                   answer_virt;
  wire [  `DZ_GPA_W-1:0] answer_gpa;
  wire                   fill_valid;
  wire [ `DZ_SIZE_W-1:0] fill_size;

  // Response register
  reg                    rsp_valid_reg;
  reg                    rsp_valid_next;
  reg  [      TAG_W-1:0] rsp_tag_reg;
  reg  [`DZ_FAULT_W-1:0] rsp_fault_reg;
  reg  [  `DZ_PPN_W-1:0] rsp_ppn_reg;
  reg  [ `DZ_SIZE_W-1:0] rsp_size_reg;
  reg  [ `DZ_PBMT_W-1:0] rsp_pbmt_reg;
  reg  [  `DZ_GPA_W-1:0] rsp_gpa_reg;
  reg                    rsp_implicit_reg;

  // Miss register
  reg                    miss_valid_reg;
  reg  [`DZ_SLICE_W-1:0] miss_slice_reg;
  reg  [ `DZ_SLOT_W-1:0] miss_slot_reg;
  reg  [  `DZ_VPN_W-1:0] miss_vpn_reg;
  reg  [  `DZ_ACC_W-1:0] miss_access_reg;
  reg  [ `DZ_PRIV_W-1:0] miss_priv_reg;
  reg                    miss_virt_reg;
  reg  [ `DZ_SNAP_W-1:0] miss_ctx_reg;
  reg                    miss_nofill_reg;
  reg  [`DZ_EPOCH_W-1:0] miss_epoch_reg;

  // Phase-2 fences applied, counted modulo the epoch width
  reg  [`DZ_EPOCH_W-1:0] epoch_reg;
  wire [`DZ_EPOCH_W-1:0] epoch_next;

  // Status registers
  reg                    fence_ack_reg;
  reg                    starve_reg;
  reg                    starve_next;
  reg                    event_lookup_reg;
  reg                    event_hit_reg;

  // Split the current context
  assign satp_mode = ctx[`DZ_CTX_SATP_LO+`DZ_ATP_MODE_HI:`DZ_CTX_SATP_LO+`DZ_ATP_MODE_LO];
  assign vsatp_mode = ctx[`DZ_CTX_VSATP_LO+`DZ_ATP_MODE_HI:`DZ_CTX_VSATP_LO+`DZ_ATP_MODE_LO];
  assign hgatp_mode = ctx[`DZ_CTX_HGATP_LO+`DZ_ATP_MODE_HI:`DZ_CTX_HGATP_LO+`DZ_ATP_MODE_LO];
  assign satp_asid = ctx[`DZ_CTX_SATP_LO+`DZ_ATP_ASID_HI:`DZ_CTX_SATP_LO+`DZ_ATP_ASID_LO];
  assign vsatp_asid = ctx[`DZ_CTX_VSATP_LO+`DZ_ATP_ASID_HI:`DZ_CTX_VSATP_LO+`DZ_ATP_ASID_LO];
  assign hgatp_vmid = ctx[`DZ_CTX_HGATP_LO+`DZ_ATP_VMID_HI:`DZ_CTX_HGATP_LO+`DZ_ATP_VMID_LO];

  // Build the snapshot a miss carries at V=0
  assign snapshot_v0[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO] = ctx[`DZ_CTX_SATP_HI:`DZ_CTX_SATP_LO];
  assign snapshot_v0[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_ROOT_LO] = {SNAP_G_W{1'b0}};
  assign snapshot_v0[`DZ_SNAP_S1_SUM] = ctx[`DZ_CTX_SUM];
  assign snapshot_v0[`DZ_SNAP_S1_MXR] = ctx[`DZ_CTX_MXR];
  assign snapshot_v0[`DZ_SNAP_G_MXR] = 1'b0;
  assign snapshot_v0[`DZ_SNAP_S1_ADUE] = ctx[`DZ_CTX_MADUE];
  assign snapshot_v0[`DZ_SNAP_S1_PBMTE] = ctx[`DZ_CTX_MPBMTE];
  assign snapshot_v0[`DZ_SNAP_G_ADUE] = 1'b0;
  assign snapshot_v0[`DZ_SNAP_G_PBMTE] = 1'b0;
  assign snapshot_v0[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO] = ctx[`DZ_CTX_DOMAIN_HI:`DZ_CTX_DOMAIN_LO];

  // Drop reserved hgatp bits and the two low root bits, zero for a 16 KiB-aligned root
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_hgatp = ^{
    ctx[`DZ_CTX_HGATP_LO+`DZ_ATP_ASID_HI:`DZ_CTX_HGATP_LO+`DZ_ATP_VMID_HI+1],
    ctx[`DZ_CTX_HGATP_LO+`DZ_ATP_PPN_LO+1:`DZ_CTX_HGATP_LO+`DZ_ATP_PPN_LO]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Build the snapshot a miss carries at V=1
  assign snapshot_v1[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO] = ctx[`DZ_CTX_VSATP_HI:`DZ_CTX_VSATP_LO];
  assign snapshot_v1[`DZ_SNAP_G_ROOT_HI:`DZ_SNAP_G_ROOT_LO] =
      ctx[`DZ_CTX_HGATP_LO+`DZ_ATP_PPN_HI:`DZ_CTX_HGATP_LO+`DZ_ATP_PPN_LO+2];
  assign snapshot_v1[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO] = hgatp_vmid;
  assign snapshot_v1[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO] = hgatp_mode;
  assign snapshot_v1[`DZ_SNAP_S1_SUM] = ctx[`DZ_CTX_VSUM];
  assign snapshot_v1[`DZ_SNAP_S1_MXR] = ctx[`DZ_CTX_VMXR] || ctx[`DZ_CTX_MXR];
  assign snapshot_v1[`DZ_SNAP_G_MXR] = ctx[`DZ_CTX_MXR];
  assign snapshot_v1[`DZ_SNAP_S1_ADUE] = ctx[`DZ_CTX_HADUE];
  assign snapshot_v1[`DZ_SNAP_S1_PBMTE] = ctx[`DZ_CTX_HPBMTE];
  assign snapshot_v1[`DZ_SNAP_G_ADUE] = ctx[`DZ_CTX_MADUE];
  assign snapshot_v1[`DZ_SNAP_G_PBMTE] = ctx[`DZ_CTX_MPBMTE];
  assign snapshot_v1[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO] = ctx[`DZ_CTX_DOMAIN_HI:`DZ_CTX_DOMAIN_LO];

  // Classify the request
  assign req_accept = s_req_valid && s_req_ready;
  assign req_vpn = s_req_va[`DZ_GPA_W-1:`DZ_OFFSET_W];
  assign req_slice = dz_slice_of(req_vpn, NUM_SLICES);
  assign req_machine = s_req_priv == `DZ_PRIV_M;
  assign req_s1_mode = s_req_virt ? vsatp_mode : satp_mode;
  assign satp_supported = mode_supported(satp_mode);
  assign vsatp_supported = mode_supported(vsatp_mode);
  assign hgatp_supported = mode_supported(hgatp_mode);
  assign req_first_bad = s_req_virt ?
      ((vsatp_mode == `DZ_MODE_BARE) ? !hgatp_supported : !vsatp_supported) : !satp_supported;
  assign req_second_bad = s_req_virt && (vsatp_mode != `DZ_MODE_BARE) && !hgatp_supported;
  assign req_all_bare = (req_s1_mode == `DZ_MODE_BARE) &&
      (!s_req_virt || (hgatp_mode == `DZ_MODE_BARE));
  assign req_noncanonical = ((req_s1_mode == `DZ_MODE_SV39) &&
      (s_req_va[`DZ_VA_W-1:38] != {(`DZ_VA_W - 38) {s_req_va[38]}})) ||
      ((req_s1_mode == `DZ_MODE_SV48) &&
      (s_req_va[`DZ_VA_W-1:47] != {(`DZ_VA_W - 47) {s_req_va[47]}}));
  assign req_gpa_bad = s_req_virt && (vsatp_mode == `DZ_MODE_BARE) &&
      (((hgatp_mode == `DZ_MODE_SV39) && (s_req_va[`DZ_VA_W-1:41] != {(`DZ_VA_W - 41) {1'b0}})) ||
      ((hgatp_mode == `DZ_MODE_SV48) &&
      (s_req_va[`DZ_VA_W-1:`DZ_GPA_W] != {(`DZ_VA_W - `DZ_GPA_W) {1'b0}})));
  assign req_pa_bad = s_req_va[`DZ_VA_W-1:`DZ_PA_W] != {(`DZ_VA_W - `DZ_PA_W) {1'b0}};
  assign req_s1bare = s_req_virt && (vsatp_mode == `DZ_MODE_BARE);

  // Answer locally when nothing translates or the address is out of range
  always @* begin
    local_answer = 1'b1;
    local_fault  = `DZ_FAULT_NONE;
    if (s_req_virt && (HYP_EN == 0)) begin
      local_fault = `DZ_FAULT_ACCESS;
    end else if (req_machine || req_all_bare) begin
      local_fault = req_pa_bad ? `DZ_FAULT_ACCESS : `DZ_FAULT_NONE;
    end else if (req_first_bad) begin
      local_fault = `DZ_FAULT_ACCESS;
    end else if (req_noncanonical) begin
      local_fault = `DZ_FAULT_PAGE;
    end else if (req_gpa_bad) begin
      local_fault = `DZ_FAULT_GUEST;
    end else if (req_second_bad) begin
      local_fault = `DZ_FAULT_ACCESS;
    end else begin
      local_answer = 1'b0;
    end
  end

  assign req_lookup = req_accept && !local_answer;
  assign req_miss = req_lookup && !lookup_hit;
  assign req_snapshot = s_req_virt ? snapshot_v1 : snapshot_v0;
  assign req_word = {
    s_req_va[VA_KEEP_W-1:0],
    s_req_access,
    s_req_priv,
    s_req_virt,
    s_req_tag,
    req_snapshot,
    req_slice
  };

  // Entry array
  dz_l1_array #(
      .ENTRIES(ENTRIES),
      .SVNAPOT_EN(SVNAPOT_EN)
  ) array (
      .clk(clk),
      .rst(rst),
      .lookup_valid(req_lookup),
      .lookup_vpn(req_vpn),
      .lookup_virt(s_req_virt),
      .lookup_asid(s_req_virt ? vsatp_asid : satp_asid),
      .lookup_vmid(hgatp_vmid),
      .lookup_s1bare(req_s1bare),
      .lookup_need_x(s_req_access == `DZ_ACC_FETCH),
      .lookup_need_r(s_req_access == `DZ_ACC_LOAD),
      .lookup_need_wd((s_req_access == `DZ_ACC_STORE) || (s_req_access == `DZ_ACC_AMO)),
      .lookup_mxr(ctx[`DZ_CTX_MXR] || (s_req_virt && ctx[`DZ_CTX_VMXR])),
      .lookup_user(s_req_priv == `DZ_PRIV_U),
      .lookup_sum(s_req_virt ? ctx[`DZ_CTX_VSUM] : ctx[`DZ_CTX_SUM]),
      .lookup_s1_check(!req_s1bare),
      .lookup_g_check(s_req_virt && (hgatp_mode != `DZ_MODE_BARE)),
      .lookup_gmxr(ctx[`DZ_CTX_MXR]),
      .lookup_match(lookup_match),
      .lookup_hit(lookup_hit),
      .lookup_ppn(lookup_ppn),
      .lookup_size(lookup_size),
      .lookup_pbmt(lookup_pbmt),
      .fill_valid(fill_valid),
      .fill_vpn(answer_req[REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W]),
      .fill_size(fill_size),
      .fill_virt(answer_virt),
      .fill_asid(answer_asid),
      .fill_vmid(answer_vmid),
      .fill_s1bare(answer_s1bare),
      .fill_global(answer_ret[RET_GLOBAL]),
      .fill_ppn(answer_ret[RET_PPN_LO+:`DZ_PPN_W]),
      .fill_pbmt(answer_ret[RET_PBMT_LO+:`DZ_PBMT_W]),
      .fill_perm(answer_ret[RET_PERM_LO+:`DZ_PERM_W]),
      .fill_gperm(answer_ret[RET_GPERM_LO+:`DZ_GPERM_W]),
      .fill_s1_size(answer_ret[RET_S1_SIZE_LO+:`DZ_SIZE_W]),
      .fence_valid(fence_valid),
      .fence_type(fence_type),
      .fence_vpn(fence_vpn),
      .fence_addr_all(fence_addr_all),
      .fence_range(fence_range),
      .fence_asid(fence_asid),
      .fence_asid_all(fence_asid_all),
      .fence_vmid(fence_vmid),
      .fence_vmid_all(fence_vmid_all)
  );

  // Pack each return bus
  always @* begin : pack_returns
    integer s;
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      ret_word[s] = {
        s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W],
        s_ret_ppn[s*`DZ_PPN_W+:`DZ_PPN_W],
        s_ret_size[s*`DZ_SIZE_W+:`DZ_SIZE_W],
        s_ret_pbmt[s*`DZ_PBMT_W+:`DZ_PBMT_W],
        s_ret_gpa[s*`DZ_GPA_W+:`DZ_GPA_W],
        s_ret_implicit[s],
        s_ret_fill[s],
        s_ret_global[s],
        s_ret_perm[s*`DZ_PERM_W+:`DZ_PERM_W],
        s_ret_gperm[s*`DZ_GPERM_W+:`DZ_GPERM_W],
        s_ret_s1_size[s*`DZ_SIZE_W+:`DZ_SIZE_W]
      };
    end
  end

  // Steer returns to their slots
  always @* begin : steer_returns
    integer k;
    integer s;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      ret_arrive[k] = 1'b0;
      ret_slot_word[k] = {RET_W{1'b0}};
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (s_ret_valid[s] && (s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W] == k[`DZ_SLOT_W-1:0])) begin
          ret_arrive[k] = 1'b1;
          ret_slot_word[k] = ret_slot_word[k] | ret_word[s];
        end
      end
    end
  end

  // Summarize slot states
  always @* begin : summarize_slots
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_free[k] = slot_state_reg[k] == SLOT_FREE;
      slot_returned[k] = slot_state_reg[k] == SLOT_RETURNED;
      slot_stale[k] = slot_req_reg[k][REQ_SNAP_LO+:`DZ_SNAP_ATP_W] !=
          (slot_req_reg[k][REQ_VIRT] ? snapshot_v1[`DZ_SNAP_ATP_W-1:0] : snapshot_v0[`DZ_SNAP_ATP_W-1:0]);
    end
  end

  // Find the slots whose address space the fence covers
  // Addresses are not compared, so a slot of a covered address space is always restarted.
  always @* begin : cover_slots
    integer k;
    reg slot_virt;
    reg [`DZ_ASID_W-1:0] slot_asid;
    reg [`DZ_VMID_W-1:0] slot_vmid;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_virt = slot_req_reg[k][REQ_VIRT];
      slot_asid = slot_req_reg[k][REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
      slot_vmid = slot_req_reg[k][REQ_SNAP_LO+`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W];
      case (fence_type)
        `DZ_FENCE_SFENCE:
        slot_covered[k] = !slot_virt && (fence_asid_all || fence_asid == slot_asid);
        `DZ_FENCE_HVVMA: slot_covered[k] = slot_virt && fence_vmid == slot_vmid;
        `DZ_FENCE_HGVMA: slot_covered[k] = slot_virt && (fence_vmid_all || fence_vmid == slot_vmid);
        default: slot_covered[k] = 1'b1;
      endcase
      slot_covered[k] = slot_covered[k] && fence_valid;
    end
  end

  // Find a free slot
  always @* begin : find_free_slot
    integer k;
    any_free  = 1'b0;
    free_slot = {`DZ_SLOT_W{1'b0}};
    for (k = NUM_SLOTS - 1; k >= 0; k = k - 1) begin
      if (slot_free[k]) begin
        any_free  = 1'b1;
        free_slot = k[`DZ_SLOT_W-1:0];
      end
    end
  end

  // Allocate a slot to the held miss or a new one
  always @* begin
    alloc_valid = any_free && (hold_valid_reg || req_miss);
    alloc_slot = free_slot;
    hold_valid_next = hold_valid_reg;
    if (hold_valid_reg && any_free) begin
      hold_valid_next = 1'b0;
    end else if (req_miss && !any_free) begin
      hold_valid_next = 1'b1;
    end
  end

  assign alloc_req = hold_valid_reg ? hold_req_reg : req_word;

  // Skip a slice sent to last cycle, because its credit does not count that miss yet
  always @* begin : check_credits
    integer s;
    credit_free = {SLICE_CODES{1'b0}};
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      credit_free[s] = m_miss_credit[s] &&
          !(miss_valid_reg && (miss_slice_reg == s[`DZ_SLICE_W-1:0]));
    end
  end

  // Pick a slot to send, round robin
  always @* begin : pick_send
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_sendable[k] = (slot_state_reg[k] == SLOT_WAIT) &&
          credit_free[slot_req_reg[k][REQ_SLICE_LO+:`DZ_SLICE_W]];
    end
    send_valid = 1'b0;
    send_slot  = {`DZ_SLOT_W{1'b0}};
    send_index = {`DZ_SLOT_W{1'b0}};
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      send_index = send_pointer_reg + k[`DZ_SLOT_W-1:0];
      if (!send_valid && slot_sendable[send_index]) begin
        send_valid = 1'b1;
        send_slot  = send_index;
      end
    end
    send_pointer_next = send_valid ? (send_slot + 1'b1) : send_pointer_reg;
  end

  // Pick a returned slot to answer; a fence this cycle discards every return instead
  always @* begin : pick_answer
    integer k;
    answer_valid = 1'b0;
    answer_slot  = {`DZ_SLOT_W{1'b0}};
    for (k = NUM_SLOTS - 1; k >= 0; k = k - 1) begin
      if (slot_returned[k]) begin
        answer_valid = !fence_valid;
        answer_slot  = k[`DZ_SLOT_W-1:0];
      end
    end
  end

  // Unpack the answered slot
  assign answer_req = slot_req_reg[answer_slot];
  assign answer_ret = slot_ret_reg[answer_slot];
  assign answer_virt = answer_req[REQ_VIRT];
  assign answer_asid = answer_req[REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
  assign answer_vmid = answer_req[REQ_SNAP_LO+`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W];
  assign answer_s1bare = answer_virt &&
      (answer_req[REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_BARE);
  assign answer_fault = answer_ret[RET_FAULT_LO+:`DZ_FAULT_W];
  assign answer_ok = answer_fault == `DZ_FAULT_NONE;
  assign answer_gpa = answer_ret[RET_IMPLICIT] ? answer_ret[RET_GPA_LO+:`DZ_GPA_W] : {
    answer_ret[RET_GPA_LO+`DZ_OFFSET_W+:`DZ_GPA_W-`DZ_OFFSET_W],
    answer_req[REQ_VA_LO+:`DZ_OFFSET_W]
  };

  // Fill only a clean, fresh translation
  assign fill_valid = answer_valid && answer_ok && answer_ret[RET_FILL] &&
      !slot_nofill_reg[answer_slot];

  // Store a 64 KiB page as 4 KiB on a build without Svnapot
  assign fill_size = ((SVNAPOT_EN == 0) &&
      (answer_ret[RET_SIZE_LO+:`DZ_SIZE_W] == `DZ_SIZE_64K)) ?
      `DZ_SIZE_4K : answer_ret[RET_SIZE_LO+:`DZ_SIZE_W];

  // Advance every slot
  // A covering fence marks a sent slot so that its answer is dropped on return, and sends a
  // returned slot back to wait, because either answer may predate the fence.
  always @* begin : advance_slots
    integer k;
    slot_marked_next = slot_marked_reg;
    slot_nofill_next = slot_nofill_reg;
    starve_next = 1'b0;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_state_next[k] = slot_state_reg[k];
      slot_count_next[k] = slot_count_reg[k];
      case (slot_state_reg[k])
        SLOT_FREE: begin
          if (alloc_valid && (alloc_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k]  = SLOT_WAIT;
            slot_count_next[k]  = {COUNT_W{1'b0}};
            slot_marked_next[k] = 1'b0;
          end
        end
        SLOT_WAIT: begin
          if (send_valid && (send_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k]  = SLOT_SENT;
            slot_nofill_next[k] = slot_stale[k];
          end
        end
        SLOT_SENT: begin
          if (ret_arrive[k]) begin
            slot_state_next[k]  = (slot_marked_reg[k] || slot_covered[k]) ? SLOT_WAIT : SLOT_RETURNED;
            slot_marked_next[k] = 1'b0;
          end else if (slot_covered[k]) begin
            slot_marked_next[k] = 1'b1;
          end
          if (slot_covered[k] && (slot_count_reg[k] != STARVE_LIMIT[COUNT_W-1:0])) begin
            slot_count_next[k] = slot_count_reg[k] + 1'b1;
          end
        end
        default: begin
          if (slot_covered[k]) begin
            slot_state_next[k] = SLOT_WAIT;
            if (slot_count_reg[k] != STARVE_LIMIT[COUNT_W-1:0]) begin
              slot_count_next[k] = slot_count_reg[k] + 1'b1;
            end
          end else if (answer_valid && (answer_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k] = SLOT_FREE;
            slot_count_next[k] = {COUNT_W{1'b0}};
          end
        end
      endcase
      if (slot_count_next[k] == STARVE_LIMIT[COUNT_W-1:0]) begin
        starve_next = 1'b1;
      end
    end
  end

  // Count applied fences
  // A miss sent in the cycle of a fence already finds every slice past that fence's phase 1,
  // so it carries the count that includes it.
  assign epoch_next = epoch_reg + {{(`DZ_EPOCH_W - 1) {1'b0}}, fence_valid};

  // Load the response register
  always @* begin
    rsp_valid_next = 1'b0;
    if (req_accept && (local_answer || lookup_hit)) begin
      rsp_valid_next = 1'b1;
    end else if (answer_valid) begin
      rsp_valid_next = 1'b1;
    end
  end

  // Registers
  always @(posedge clk) begin : update_registers
    integer k;
    if (rst) begin
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        slot_state_reg[k] <= SLOT_FREE;
        slot_count_reg[k] <= {COUNT_W{1'b0}};
      end
      slot_marked_reg <= {NUM_SLOTS{1'b0}};
      slot_nofill_reg <= {NUM_SLOTS{1'b0}};
      hold_valid_reg <= 1'b0;
      send_pointer_reg <= {`DZ_SLOT_W{1'b0}};
      rsp_valid_reg <= 1'b0;
      miss_valid_reg <= 1'b0;
      fence_ack_reg <= 1'b0;
      epoch_reg <= {`DZ_EPOCH_W{1'b0}};
      starve_reg <= 1'b0;
      event_lookup_reg <= 1'b0;
      event_hit_reg <= 1'b0;
    end else begin
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        slot_state_reg[k] <= slot_state_next[k];
        slot_count_reg[k] <= slot_count_next[k];
      end
      slot_marked_reg <= slot_marked_next;
      slot_nofill_reg <= slot_nofill_next;
      hold_valid_reg <= hold_valid_next;
      send_pointer_reg <= send_pointer_next;
      rsp_valid_reg <= rsp_valid_next;
      miss_valid_reg <= send_valid;
      fence_ack_reg <= fence_valid;
      epoch_reg <= epoch_next;
      starve_reg <= starve_next;
      event_lookup_reg <= req_lookup;
      event_hit_reg <= req_lookup && lookup_hit;
    end

    // Slot and holding register contents
    // Write them on every acceptance and let the valid bits decide, which keeps the lookup result
    // off these enables.
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      if (any_free && (free_slot == k[`DZ_SLOT_W-1:0]) && (hold_valid_reg || req_accept)) begin
        slot_req_reg[k] <= alloc_req;
      end
      if (ret_arrive[k]) begin
        slot_ret_reg[k] <= ret_slot_word[k];
      end
    end
    if (req_accept && !any_free) begin
      hold_req_reg <= req_word;
    end

    // Miss register contents
    if (send_valid) begin
      miss_slot_reg   <= send_slot;
      miss_slice_reg  <= slot_req_reg[send_slot][REQ_SLICE_LO+:`DZ_SLICE_W];
      miss_vpn_reg    <= slot_req_reg[send_slot][REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W];
      miss_access_reg <= slot_req_reg[send_slot][REQ_ACCESS_LO+:`DZ_ACC_W];
      miss_priv_reg   <= slot_req_reg[send_slot][REQ_PRIV_LO+:`DZ_PRIV_W];
      miss_virt_reg   <= slot_req_reg[send_slot][REQ_VIRT];
      miss_ctx_reg    <= slot_req_reg[send_slot][REQ_SNAP_LO+:`DZ_SNAP_W];
      miss_nofill_reg <= slot_stale[send_slot];
      miss_epoch_reg  <= epoch_next;
    end

    // Response register contents
    if (req_accept) begin
      rsp_tag_reg      <= s_req_tag;
      rsp_implicit_reg <= 1'b0;
      if (local_answer) begin
        rsp_fault_reg <= local_fault;
        rsp_ppn_reg <= (local_fault == `DZ_FAULT_NONE) ?
            s_req_va[`DZ_PA_W-1:`DZ_OFFSET_W] : {`DZ_PPN_W{1'b0}};
        rsp_size_reg <= `DZ_SIZE_4K;
        rsp_pbmt_reg <= `DZ_PBMT_PMA;
        rsp_gpa_reg <= (local_fault == `DZ_FAULT_GUEST) ?
            s_req_va[`DZ_GPA_W-1:0] : {`DZ_GPA_W{1'b0}};
      end else begin
        rsp_fault_reg <= `DZ_FAULT_NONE;
        rsp_ppn_reg   <= lookup_ppn;
        rsp_size_reg  <= lookup_size;
        rsp_pbmt_reg  <= lookup_pbmt;
        rsp_gpa_reg   <= {`DZ_GPA_W{1'b0}};
      end
    end else if (answer_valid) begin
      rsp_tag_reg      <= answer_req[REQ_TAG_LO+:TAG_W];
      rsp_fault_reg    <= answer_fault;
      rsp_ppn_reg      <= answer_ok ? answer_ret[RET_PPN_LO+:`DZ_PPN_W] : {`DZ_PPN_W{1'b0}};
      rsp_size_reg     <= answer_ok ? answer_ret[RET_SIZE_LO+:`DZ_SIZE_W] : `DZ_SIZE_4K;
      rsp_pbmt_reg     <= answer_ok ? answer_ret[RET_PBMT_LO+:`DZ_PBMT_W] : `DZ_PBMT_PMA;
      rsp_gpa_reg      <= (answer_fault == `DZ_FAULT_GUEST) ? answer_gpa : {`DZ_GPA_W{1'b0}};
      rsp_implicit_reg <= (answer_fault == `DZ_FAULT_GUEST) && answer_ret[RET_IMPLICIT];
    end
  end

  // Outputs stay quiet in reset
  assign s_req_ready = !rst && !hold_valid_reg && (slot_returned == {NUM_SLOTS{1'b0}});
  assign m_rsp_valid = !rst && rsp_valid_reg;
  assign m_rsp_tag = rsp_tag_reg;
  assign m_rsp_fault = rsp_fault_reg;
  assign m_rsp_ppn = rsp_ppn_reg;
  assign m_rsp_size = rsp_size_reg;
  assign m_rsp_pbmt = rsp_pbmt_reg;
  assign m_rsp_gpa = rsp_gpa_reg;
  assign m_rsp_implicit = rsp_implicit_reg;

  assign m_miss_valid = !rst && miss_valid_reg;
  assign m_miss_slice = miss_slice_reg;
  assign m_miss_slot = miss_slot_reg;
  assign m_miss_vpn = miss_vpn_reg;
  assign m_miss_access = miss_access_reg;
  assign m_miss_priv = miss_priv_reg;
  assign m_miss_virt = miss_virt_reg;
  assign m_miss_ctx = miss_ctx_reg;
  assign m_miss_nofill = miss_nofill_reg;
  assign m_miss_epoch = miss_epoch_reg;

  assign fence_ack = !rst && fence_ack_reg;
  assign fence_starve = !rst && starve_reg;
  assign event_lookup = !rst && event_lookup_reg;
  assign event_hit = !rst && event_hit_reg;

endmodule
