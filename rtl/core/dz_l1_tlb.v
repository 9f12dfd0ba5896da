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
    output wire                     m_rsp_valid,
    output wire [        TAG_W-1:0] m_rsp_tag,
    output wire [  `DZ_FAULT_W-1:0] m_rsp_fault,
    output wire [    `DZ_PPN_W-1:0] m_rsp_ppn,
    output wire [   `DZ_SIZE_W-1:0] m_rsp_size,
    output wire [   `DZ_PBMT_W-1:0] m_rsp_pbmt,
    output wire [`DZ_RSP_GPA_W-1:0] m_rsp_gpa,
    output wire                     m_rsp_implicit,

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
    output wire                   m_miss_probe,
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
    input wire [NUM_SLICES*`DZ_EPOCH_W-1:0] s_ret_epoch,
    input wire [            NUM_SLICES-1:0] s_ret_probe,
    input wire [            NUM_SLICES-1:0] s_ret_absent,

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

  localparam integer SNAP_G_W = `DZ_SNAP_G_MODE_HI - `DZ_SNAP_G_ROOT_LO + 1;

  // Supported translation modes
  function automatic mode_supported;
    input [`DZ_MODE_W-1:0] mode;
    begin
      mode_supported = (mode == `DZ_MODE_BARE) || (mode == `DZ_MODE_SV39) ||
          (mode == `DZ_MODE_SV48) || (mode == `DZ_MODE_SV57);
    end
  endfunction

  // Current context fields
  wire [   `DZ_MODE_W-1:0] satp_mode;
  wire [   `DZ_MODE_W-1:0] vsatp_mode;
  wire [   `DZ_MODE_W-1:0] hgatp_mode;
  wire [   `DZ_ASID_W-1:0] satp_asid;
  wire [   `DZ_ASID_W-1:0] vsatp_asid;
  wire [   `DZ_VMID_W-1:0] hgatp_vmid;
  wire [   `DZ_SNAP_W-1:0] snapshot_v0;
  wire [   `DZ_SNAP_W-1:0] snapshot_v1;
  wire                     satp_supported;
  wire                     vsatp_supported;
  wire                     hgatp_supported;

  // Request decode
  wire                     req_accept;
  wire [    `DZ_VPN_W-1:0] req_vpn;
  wire                     req_machine;
  wire [   `DZ_MODE_W-1:0] req_s1_mode;
  wire                     req_first_bad;
  wire                     req_second_bad;
  wire                     req_all_bare;
  wire                     req_noncanonical;
  wire                     req_gpa_bad;
  wire                     req_pa_bad;
  wire [   `DZ_SNAP_W-1:0] req_snapshot;
  reg                      local_answer;
  reg  [  `DZ_FAULT_W-1:0] local_fault;
  wire                     req_lookup;

  // Array lookup
  wire                     lookup_hit;
  wire [    `DZ_PPN_W-1:0] lookup_ppn;
  wire [   `DZ_SIZE_W-1:0] lookup_size;
  wire [   `DZ_PBMT_W-1:0] lookup_pbmt;

  // Match vector, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      ENTRIES-1:0] lookup_match;
  /* verilator lint_on UNUSEDSIGNAL */

  // Miss slots
  wire                     hold_full;
  wire                     any_returned;
  wire                     answer_valid;
  wire [        TAG_W-1:0] answer_tag;
  wire [  `DZ_FAULT_W-1:0] answer_fault;
  wire [    `DZ_PPN_W-1:0] answer_ppn;
  wire [   `DZ_SIZE_W-1:0] answer_size;
  wire [   `DZ_PBMT_W-1:0] answer_pbmt;
  wire [    `DZ_GPA_W-1:0] answer_gpa;
  wire                     answer_implicit;

  // Fill of the answered miss
  wire                     fill_valid;
  wire [    `DZ_VPN_W-1:0] fill_vpn;
  wire [   `DZ_SIZE_W-1:0] fill_size;
  wire                     fill_virt;
  wire [   `DZ_ASID_W-1:0] fill_asid;
  wire [   `DZ_VMID_W-1:0] fill_vmid;
  wire                     fill_s1bare;
  wire                     fill_global;
  wire [    `DZ_PPN_W-1:0] fill_ppn;
  wire [   `DZ_PBMT_W-1:0] fill_pbmt;
  wire [   `DZ_PERM_W-1:0] fill_perm;
  wire [  `DZ_GPERM_W-1:0] fill_gperm;
  wire [   `DZ_SIZE_W-1:0] fill_s1_size;

  // Fence blocks from the array
  wire [    `DZ_VPN_W-1:0] fence_first_base;
  wire                     fence_two_blocks;
  wire                     fence_every_page;

  // Response register
  reg                      rsp_valid_reg;
  reg                      rsp_valid_next;
  reg  [        TAG_W-1:0] rsp_tag_reg;
  reg  [  `DZ_FAULT_W-1:0] rsp_fault_reg;
  reg  [    `DZ_PPN_W-1:0] rsp_ppn_reg;
  reg  [   `DZ_SIZE_W-1:0] rsp_size_reg;
  reg  [   `DZ_PBMT_W-1:0] rsp_pbmt_reg;
  reg  [`DZ_RSP_GPA_W-1:0] rsp_gpa_reg;
  reg                      rsp_implicit_reg;

  // Status registers
  reg                      fence_ack_reg;
  reg                      event_lookup_reg;
  reg                      event_hit_reg;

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
      (s_req_va[`DZ_VA_W-1:47] != {(`DZ_VA_W - 47) {s_req_va[47]}})) ||
      ((req_s1_mode == `DZ_MODE_SV57) &&
      (s_req_va[`DZ_VA_W-1:56] != {(`DZ_VA_W - 56) {s_req_va[56]}}));
  assign req_gpa_bad = s_req_virt && (vsatp_mode == `DZ_MODE_BARE) &&
      (((hgatp_mode == `DZ_MODE_SV39) && (s_req_va[`DZ_VA_W-1:41] != {(`DZ_VA_W - 41) {1'b0}})) ||
      ((hgatp_mode == `DZ_MODE_SV48) && (s_req_va[`DZ_VA_W-1:50] != {(`DZ_VA_W - 50) {1'b0}})) ||
      ((hgatp_mode == `DZ_MODE_SV57) &&
      (s_req_va[`DZ_VA_W-1:`DZ_GPA_W] != {(`DZ_VA_W - `DZ_GPA_W) {1'b0}})));
  assign req_pa_bad = s_req_va[`DZ_VA_W-1:`DZ_PA_W] != {(`DZ_VA_W - `DZ_PA_W) {1'b0}};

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

  assign req_lookup   = req_accept && !local_answer;
  assign req_snapshot = s_req_virt ? snapshot_v1 : snapshot_v0;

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
      .lookup_asid_v0(satp_asid),
      .lookup_asid_v1(vsatp_asid),
      .lookup_vmid(hgatp_vmid),
      .lookup_s1bare_v1(vsatp_mode == `DZ_MODE_BARE),
      .lookup_need_x(s_req_access == `DZ_ACC_FETCH),
      .lookup_need_r(s_req_access == `DZ_ACC_LOAD),
      .lookup_need_wd((s_req_access == `DZ_ACC_STORE) || (s_req_access == `DZ_ACC_AMO)),
      .lookup_mxr(ctx[`DZ_CTX_MXR] || (s_req_virt && ctx[`DZ_CTX_VMXR])),
      .lookup_user(s_req_priv == `DZ_PRIV_U),
      .lookup_sum(s_req_virt ? ctx[`DZ_CTX_VSUM] : ctx[`DZ_CTX_SUM]),
      .lookup_s1_check(!(s_req_virt && (vsatp_mode == `DZ_MODE_BARE))),
      .lookup_g_check(s_req_virt && (hgatp_mode != `DZ_MODE_BARE)),
      .lookup_gmxr(ctx[`DZ_CTX_MXR]),
      .lookup_match(lookup_match),
      .lookup_hit(lookup_hit),
      .lookup_ppn(lookup_ppn),
      .lookup_size(lookup_size),
      .lookup_pbmt(lookup_pbmt),
      .fill_valid(fill_valid),
      .fill_vpn(fill_vpn),
      .fill_size(fill_size),
      .fill_virt(fill_virt),
      .fill_asid(fill_asid),
      .fill_vmid(fill_vmid),
      .fill_s1bare(fill_s1bare),
      .fill_global(fill_global),
      .fill_ppn(fill_ppn),
      .fill_pbmt(fill_pbmt),
      .fill_perm(fill_perm),
      .fill_gperm(fill_gperm),
      .fill_s1_size(fill_s1_size),
      .fence_valid(fence_valid),
      .fence_type(fence_type),
      .fence_vpn(fence_vpn),
      .fence_addr_all(fence_addr_all),
      .fence_range(fence_range),
      .fence_asid(fence_asid),
      .fence_asid_all(fence_asid_all),
      .fence_vmid(fence_vmid),
      .fence_vmid_all(fence_vmid_all),
      .fence_first_base(fence_first_base),
      .fence_two_blocks(fence_two_blocks),
      .fence_every_page(fence_every_page)
  );

  // Miss slots and holding register
  dz_l1_slots #(
      .TAG_W(TAG_W),
      .NUM_SLICES(NUM_SLICES),
      .SVNAPOT_EN(SVNAPOT_EN),
      .STARVE_LIMIT(STARVE_LIMIT)
  ) slots (
      .clk(clk),
      .rst(rst),
      .req_accept(req_accept),
      .req_lookup(req_lookup),
      .lookup_hit(lookup_hit),
      .req_va(s_req_va[`DZ_GPA_W-1:0]),
      .req_access(s_req_access),
      .req_priv(s_req_priv),
      .req_virt(s_req_virt),
      .req_tag(s_req_tag),
      .req_snapshot(req_snapshot),
      .current_atp_v0(snapshot_v0[`DZ_SNAP_ATP_W-1:0]),
      .current_atp_v1(snapshot_v1[`DZ_SNAP_ATP_W-1:0]),
      .hold_full(hold_full),
      .any_returned(any_returned),
      .answer_valid(answer_valid),
      .answer_tag(answer_tag),
      .answer_fault(answer_fault),
      .answer_ppn(answer_ppn),
      .answer_size(answer_size),
      .answer_pbmt(answer_pbmt),
      .answer_gpa(answer_gpa),
      .answer_implicit(answer_implicit),
      .fill_valid(fill_valid),
      .fill_vpn(fill_vpn),
      .fill_size(fill_size),
      .fill_virt(fill_virt),
      .fill_asid(fill_asid),
      .fill_vmid(fill_vmid),
      .fill_s1bare(fill_s1bare),
      .fill_global(fill_global),
      .fill_ppn(fill_ppn),
      .fill_pbmt(fill_pbmt),
      .fill_perm(fill_perm),
      .fill_gperm(fill_gperm),
      .fill_s1_size(fill_s1_size),
      .m_miss_valid(m_miss_valid),
      .m_miss_slice(m_miss_slice),
      .m_miss_slot(m_miss_slot),
      .m_miss_vpn(m_miss_vpn),
      .m_miss_access(m_miss_access),
      .m_miss_priv(m_miss_priv),
      .m_miss_virt(m_miss_virt),
      .m_miss_ctx(m_miss_ctx),
      .m_miss_nofill(m_miss_nofill),
      .m_miss_epoch(m_miss_epoch),
      .m_miss_probe(m_miss_probe),
      .m_miss_credit(m_miss_credit),
      .s_ret_valid(s_ret_valid),
      .s_ret_slot(s_ret_slot),
      .s_ret_fault(s_ret_fault),
      .s_ret_ppn(s_ret_ppn),
      .s_ret_size(s_ret_size),
      .s_ret_pbmt(s_ret_pbmt),
      .s_ret_gpa(s_ret_gpa),
      .s_ret_implicit(s_ret_implicit),
      .s_ret_fill(s_ret_fill),
      .s_ret_global(s_ret_global),
      .s_ret_perm(s_ret_perm),
      .s_ret_gperm(s_ret_gperm),
      .s_ret_s1_size(s_ret_s1_size),
      .s_ret_epoch(s_ret_epoch),
      .s_ret_probe(s_ret_probe),
      .s_ret_absent(s_ret_absent),
      .fence_valid(fence_valid),
      .fence_type(fence_type),
      .fence_first_base(fence_first_base),
      .fence_two_blocks(fence_two_blocks),
      .fence_every_page(fence_every_page),
      .fence_asid(fence_asid),
      .fence_asid_all(fence_asid_all),
      .fence_vmid(fence_vmid),
      .fence_vmid_all(fence_vmid_all),
      .fence_starve(fence_starve)
  );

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
  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
      fence_ack_reg <= 1'b0;
      event_lookup_reg <= 1'b0;
      event_hit_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rsp_valid_next;
      fence_ack_reg <= fence_valid;
      event_lookup_reg <= req_lookup;
      event_hit_reg <= req_lookup && lookup_hit;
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
        rsp_gpa_reg <= (local_fault == `DZ_FAULT_GUEST) ? s_req_va : {`DZ_RSP_GPA_W{1'b0}};
      end else begin
        rsp_fault_reg <= `DZ_FAULT_NONE;
        rsp_ppn_reg   <= lookup_ppn;
        rsp_size_reg  <= lookup_size;
        rsp_pbmt_reg  <= lookup_pbmt;
        rsp_gpa_reg   <= {`DZ_RSP_GPA_W{1'b0}};
      end
    end else if (answer_valid) begin
      rsp_tag_reg      <= answer_tag;
      rsp_fault_reg    <= answer_fault;
      rsp_ppn_reg      <= answer_ppn;
      rsp_size_reg     <= answer_size;
      rsp_pbmt_reg     <= answer_pbmt;
      rsp_gpa_reg      <= {{(`DZ_RSP_GPA_W - `DZ_GPA_W) {1'b0}}, answer_gpa};
      rsp_implicit_reg <= answer_implicit;
    end
  end

  // Outputs stay quiet in reset
  assign s_req_ready = !rst && !hold_full && !any_returned;
  assign m_rsp_valid = !rst && rsp_valid_reg;
  assign m_rsp_tag = rsp_tag_reg;
  assign m_rsp_fault = rsp_fault_reg;
  assign m_rsp_ppn = rsp_ppn_reg;
  assign m_rsp_size = rsp_size_reg;
  assign m_rsp_pbmt = rsp_pbmt_reg;
  assign m_rsp_gpa = rsp_gpa_reg;
  assign m_rsp_implicit = rsp_implicit_reg;

  assign fence_ack = !rst && fence_ack_reg;
  assign event_lookup = !rst && event_lookup_reg;
  assign event_hit = !rst && event_hit_reg;

endmodule
