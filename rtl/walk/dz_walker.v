// Walker engine

`include "dz_defs.vh"

module dz_walker #(
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer MSHR_W = 4,
    parameter integer S1WC_ENTRIES = 32,
    parameter integer GWC_ENTRIES = 32,
    parameter integer NTLB_ENTRIES = 64
) (
    input wire clk,
    input wire rst,

    // Walk start from the miss handler
    input  wire                  s_start_valid,
    output wire                  s_start_ready,
    input  wire [    MSHR_W-1:0] s_start_mshr,
    input  wire [ `DZ_VPN_W-1:0] s_start_vpn,
    input  wire [ `DZ_ACC_W-1:0] s_start_access,
    input  wire [`DZ_PRIV_W-1:0] s_start_priv,
    input  wire                  s_start_virt,
    input  wire [`DZ_SNAP_W-1:0] s_start_ctx,
    input  wire                  s_start_nofill,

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
    input  wire [                31:0] s_mark_pages,
    output wire                        s_mark_settle,

    // PTE reads
    output wire                    m_rd_valid,
    input  wire                    m_rd_ready,
    output wire [`DZ_AXI_ID_W-1:0] m_rd_id,
    output wire [    `DZ_PA_W-1:0] m_rd_addr,
    input  wire                    s_rdrsp_valid,
    input  wire [`DZ_AXI_ID_W-1:0] s_rdrsp_id,
    input  wire [    `DZ_XLEN-1:0] s_rdrsp_data,
    input  wire                    s_rdrsp_err,

    // A/D updates by AtomicCompare
    output wire                    m_amo_valid,
    input  wire                    m_amo_ready,
    output wire [`DZ_AXI_ID_W-1:0] m_amo_id,
    output wire [    `DZ_PA_W-1:0] m_amo_addr,
    output wire [    `DZ_XLEN-1:0] m_amo_compare,
    output wire [    `DZ_XLEN-1:0] m_amo_swap,
    input  wire                    s_amorsp_valid,
    input  wire [`DZ_AXI_ID_W-1:0] s_amorsp_id,
    input  wire [    `DZ_XLEN-1:0] s_amorsp_data,
    input  wire                    s_amorsp_err,

    // Events
    output wire event_walk,
    output wire event_pte_read,
    output wire event_ad_retry
);

  // One walk context per AXI ID
  localparam integer CONTEXTS = 4;

  // Fence ordinals wrap at 32. The sequencer holds one fence per core, so fewer than 16 are ever
  // unsettled and the top bit of a difference orders two ordinals.
  localparam integer ORDINAL_W = 5;
  localparam integer S1_TAG_W = 1 + `DZ_VMID_W + `DZ_ASID_W + `DZ_DOMAIN_W + 1;
  localparam integer G_TAG_W = `DZ_VMID_W + `DZ_DOMAIN_W + 1;
  localparam integer S1WC_DATA_W = `DZ_PPN_W + 1;

  integer k;

  // Arbitration and fence bookkeeping
  reg [1:0] step_pointer_reg;
  reg [1:0] step_pointer_next;
  reg read_lock_reg;
  reg [1:0] read_lock_index_reg;
  reg atomic_lock_reg;
  reg [1:0] atomic_lock_index_reg;
  reg done_lock_reg;
  reg [1:0] done_lock_index_reg;
  reg [ORDINAL_W-1:0] mark_count_reg;
  reg [ORDINAL_W-1:0] mark_count_next;
  reg [ORDINAL_W-1:0] settle_count_reg;
  reg [ORDINAL_W-1:0] settle_count_next;

  // Context file outputs
  wire [CONTEXTS-1:0] idle;
  wire [CONTEXTS-1:0] queued;
  wire [CONTEXTS-1:0] reading;
  wire [CONTEXTS-1:0] updating;
  wire [CONTEXTS-1:0] finished;
  wire [CONTEXTS-1:0] mark_hit;
  wire [CONTEXTS-1:0] marked;
  wire settle_blocked;
  wire atomic_lost;
  wire [`DZ_WALK_EVENT_W-1:0] pick_event;
  wire [`DZ_XLEN-1:0] pick_pte;
  wire pick_err;
  wire pick_gstage;
  wire [`DZ_VPN_W-1:0] pick_vpn;
  wire [`DZ_ACC_W-1:0] pick_access;
  wire [`DZ_PRIV_W-1:0] pick_priv;
  wire pick_virt;
  wire pick_nofill;
  wire [`DZ_SNAP_W-1:0] pick_snapshot;
  wire [`DZ_LEVEL_W-1:0] pick_s1_level;
  wire [`DZ_XLEN-1:0] pick_s1_pte;
  wire [`DZ_PA_W-1:0] pick_s1_addr;
  wire pick_s1_global;
  wire [`DZ_LEVEL_W-1:0] pick_g_level;
  wire [`DZ_GPA_W-1:0] pick_g_gpa;
  wire [`DZ_WALK_PURPOSE_W-1:0] pick_g_purpose;
  wire [`DZ_PA_W-1:0] pick_addr;
  wire held_fill;

  // Pick free context for a start
  reg [1:0] start_index;
  always @* begin
    start_index = 2'd0;
    for (k = CONTEXTS - 1; k >= 0; k = k - 1) begin
      if (idle[k]) start_index = k[1:0];
    end
  end

  assign s_start_ready = !rst && (|idle);
  wire start_fire = s_start_valid && s_start_ready;

  // Pick next step, round robin
  reg step_select;
  reg [1:0] step_index;
  reg [1:0] candidate;
  always @* begin
    step_select = 1'b0;
    step_index  = 2'd0;
    for (k = CONTEXTS - 1; k >= 0; k = k - 1) begin
      candidate = step_pointer_reg + k[1:0];
      if (queued[candidate]) begin
        step_select = 1'b1;
        step_index  = candidate;
      end
    end
  end

  // Step a returned PTE in its arrival cycle when no context is queued
  wire read_bypass = s_rdrsp_valid && !step_select;
  wire step_start = step_select || read_bypass;
  wire [1:0] step_pick = step_select ? step_index : s_rdrsp_id;

  // Hold a presented read, atomic or completion until accepted
  function automatic [1:0] lowest;
    input [CONTEXTS-1:0] flags;
    integer bit_index;
    begin
      lowest = 2'd0;
      for (bit_index = CONTEXTS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (flags[bit_index]) lowest = bit_index[1:0];
      end
    end
  endfunction

  wire [1:0] read_index = read_lock_reg ? read_lock_index_reg : lowest(reading);
  wire [1:0] atomic_index = atomic_lock_reg ? atomic_lock_index_reg : lowest(updating);
  wire [CONTEXTS-1:0] atomic_held = atomic_lock_reg ? (4'b0001 << atomic_lock_index_reg) : 4'b0000;
  wire [1:0] done_index = done_lock_reg ? done_lock_index_reg : lowest(finished);

  assign m_rd_valid = !rst && (|reading);
  assign m_rd_id = read_index;
  wire read_fire = m_rd_valid && m_rd_ready;

  assign m_amo_valid = !rst && (|updating);
  assign m_amo_id = atomic_index;
  wire atomic_fire = m_amo_valid && m_amo_ready;

  // Take a completion's mark from its register alone. The slice takes no completion in a fence
  // step's cycle, so none is taken in a mark cycle, and the fence inputs stay off these outputs.
  assign m_done_valid  = !rst && (|finished);
  assign m_done_marked = marked[done_index];
  assign m_done_fill   = held_fill && !m_done_marked;
  wire done_fire = m_done_valid && m_done_ready;

  // Settle fences in order once the atomics they cover have returned
  assign s_mark_settle = !rst && (mark_count_reg != settle_count_reg) && !settle_blocked;

  // Step stage
  wire                          step_valid;
  wire [                   1:0] step_ctx;
  wire [ `DZ_WALK_ACTION_W-1:0] step_action;
  wire                          step_gstage;
  wire [          `DZ_PA_W-1:0] step_addr;
  wire [          `DZ_XLEN-1:0] step_compare;
  wire [          `DZ_XLEN-1:0] step_swap;
  wire [         `DZ_GPA_W-1:0] step_gpa;
  wire [`DZ_WALK_PURPOSE_W-1:0] step_purpose;
  wire [       `DZ_LEVEL_W-1:0] step_s1_level;
  wire [          `DZ_XLEN-1:0] step_s1_pte;
  wire [          `DZ_PA_W-1:0] step_s1_addr;
  wire                          step_s1_global;
  wire [       `DZ_LEVEL_W-1:0] step_g_level;
  wire [       `DZ_FAULT_W-1:0] step_fault;
  wire [         `DZ_GPA_W-1:0] step_fault_gpa;
  wire                          step_implicit;
  wire                          step_fill;
  wire                          step_s1_present;
  wire [         `DZ_PPN_W-1:0] step_s1_ppn;
  wire [        `DZ_SIZE_W-1:0] step_s1_size;
  wire [        `DZ_PBMT_W-1:0] step_s1_pbmt;
  wire [        `DZ_PERM_W-1:0] step_s1_perm;
  wire                          step_s1_leaf_global;
  wire                          step_g_present;
  wire [         `DZ_PPN_W-1:0] step_g_ppn;
  wire [        `DZ_SIZE_W-1:0] step_g_size;
  wire [        `DZ_PBMT_W-1:0] step_g_pbmt;
  wire [       `DZ_GPERM_W-1:0] step_g_gperm;
  wire                          step_s1wc_fill;
  wire [       `DZ_LEVEL_W-1:0] step_s1wc_level;
  wire [       S1WC_DATA_W-1:0] step_s1wc_data;
  wire                          step_gwc_fill;
  wire [       `DZ_LEVEL_W-1:0] step_gwc_level;
  wire [         `DZ_PPN_W-1:0] step_gwc_data;
  wire                          step_ntlb_fill;
  wire [         `DZ_VPN_W-1:0] step_vpn;
  wire [          S1_TAG_W-1:0] step_s1_tag;
  wire [           G_TAG_W-1:0] step_g_tag;
  wire [         `DZ_PPN_W-1:0] step_s1_root;
  wire [         `DZ_PPN_W-3:0] step_g_root;
  wire                          step_s1_sv48;
  wire                          step_s1_sv57;
  wire                          step_g_sv48;
  wire                          step_g_sv57;
  wire                          step_g_paged;
  wire [         `DZ_ACC_W-1:0] step_access;
  wire                          step_mxr;
  wire                          step_nofill;
  wire                          step_s1_leaf;
  wire                          step_g_table;
  wire                          step_g_leaf;

  dz_walk_step #(
      .HYP_EN    (HYP_EN),
      .SVADU_EN  (SVADU_EN),
      .SVNAPOT_EN(SVNAPOT_EN),
      .S1_TAG_W  (S1_TAG_W),
      .G_TAG_W   (G_TAG_W)
  ) walk_step (
      .clk             (clk),
      .rst             (rst),
      .s_valid         (step_start),
      .s_index         (step_pick),
      .s_event         (read_bypass ? `DZ_WALK_EVENT_PTE : pick_event),
      .s_pte           (read_bypass ? s_rdrsp_data : pick_pte),
      .s_err           (read_bypass ? s_rdrsp_err : pick_err),
      .s_gstage        (pick_gstage),
      .s_vpn           (pick_vpn),
      .s_access        (pick_access),
      .s_priv          (pick_priv),
      .s_virt          (pick_virt),
      .s_nofill        (pick_nofill),
      .s_snapshot      (pick_snapshot),
      .s_s1_level      (pick_s1_level),
      .s_s1_pte        (pick_s1_pte),
      .s_s1_addr       (pick_s1_addr),
      .s_s1_global     (pick_s1_global),
      .s_g_level       (pick_g_level),
      .s_g_gpa         (pick_g_gpa),
      .s_g_purpose     (pick_g_purpose),
      .s_addr          (pick_addr),
      .m_valid         (step_valid),
      .m_index         (step_ctx),
      .m_action        (step_action),
      .m_gstage        (step_gstage),
      .m_addr          (step_addr),
      .m_compare       (step_compare),
      .m_swap          (step_swap),
      .m_gpa           (step_gpa),
      .m_purpose       (step_purpose),
      .m_s1_level      (step_s1_level),
      .m_s1_pte        (step_s1_pte),
      .m_s1_addr       (step_s1_addr),
      .m_s1_global     (step_s1_global),
      .m_g_level       (step_g_level),
      .m_fault         (step_fault),
      .m_fault_gpa     (step_fault_gpa),
      .m_implicit      (step_implicit),
      .m_fill          (step_fill),
      .m_s1_present    (step_s1_present),
      .m_s1_ppn        (step_s1_ppn),
      .m_s1_size       (step_s1_size),
      .m_s1_pbmt       (step_s1_pbmt),
      .m_s1_perm       (step_s1_perm),
      .m_s1_leaf_global(step_s1_leaf_global),
      .m_g_present     (step_g_present),
      .m_g_ppn         (step_g_ppn),
      .m_g_size        (step_g_size),
      .m_g_pbmt        (step_g_pbmt),
      .m_g_gperm       (step_g_gperm),
      .m_s1wc_fill     (step_s1wc_fill),
      .m_s1wc_level    (step_s1wc_level),
      .m_s1wc_data     (step_s1wc_data),
      .m_gwc_fill      (step_gwc_fill),
      .m_gwc_level     (step_gwc_level),
      .m_gwc_data      (step_gwc_data),
      .m_ntlb_fill     (step_ntlb_fill),
      .m_vpn           (step_vpn),
      .m_s1_tag        (step_s1_tag),
      .m_g_tag         (step_g_tag),
      .m_s1_root       (step_s1_root),
      .m_g_root        (step_g_root),
      .m_s1_sv48       (step_s1_sv48),
      .m_s1_sv57       (step_s1_sv57),
      .m_g_sv48        (step_g_sv48),
      .m_g_sv57        (step_g_sv57),
      .m_g_paged       (step_g_paged),
      .m_access        (step_access),
      .m_mxr           (step_mxr),
      .m_nofill        (step_nofill),
      .m_s1_leaf       (step_s1_leaf),
      .m_g_table       (step_g_table),
      .m_g_leaf        (step_g_leaf)
  );

  // Stop fills from a walk that a fence has marked, now or earlier
  wire                   step_marked = marked[step_ctx] || mark_hit[step_ctx];
  wire                   cache_fill_request = step_valid && !step_nofill;
  wire                   cache_fill_allowed = cache_fill_request && !step_marked;

  // Walk caches and completion merge
  wire [`DZ_LEVEL_W-1:0] start_level;
  wire [   `DZ_PA_W-1:0] start_addr;
  wire                   start_global;
  wire                   ntlb_use;
  wire [ `DZ_SIZE_W-1:0] ntlb_size;
  wire [   `DZ_PA_W-1:0] ntlb_addr;
  wire [`DZ_LEVEL_W-1:0] g_walk_level;
  wire [   `DZ_PA_W-1:0] g_walk_addr;
  wire [  `DZ_PPN_W-1:0] final_ppn;
  wire [ `DZ_SIZE_W-1:0] final_size;
  wire [ `DZ_PBMT_W-1:0] final_pbmt;
  wire [ `DZ_PERM_W-1:0] final_perm;
  wire [`DZ_GPERM_W-1:0] final_gperm;
  wire                   final_global;
  wire [ `DZ_SIZE_W-1:0] final_s1_size;

  dz_walk_lookup #(
      .HYP_EN      (HYP_EN),
      .S1WC_ENTRIES(S1WC_ENTRIES),
      .GWC_ENTRIES (GWC_ENTRIES),
      .NTLB_ENTRIES(NTLB_ENTRIES),
      .S1_TAG_W    (S1_TAG_W),
      .G_TAG_W     (G_TAG_W)
  ) walk_lookup (
      .clk             (clk),
      .rst             (rst),
      .s_mark_valid    (s_mark_valid),
      .s_mark_type     (s_mark_type),
      .s_mark_asid     (s_mark_asid),
      .s_mark_asid_all (s_mark_asid_all),
      .s_mark_vmid     (s_mark_vmid),
      .s_mark_vmid_all (s_mark_vmid_all),
      .s_mark_address  (s_mark_address),
      .s_mark_first    (s_mark_first),
      .s_mark_last     (s_mark_last),
      .s_fill_request  (cache_fill_request),
      .s_fill_allowed  (cache_fill_allowed),
      .s_action        (step_action),
      .s_purpose       (step_purpose),
      .s_access        (step_access),
      .s_mxr           (step_mxr),
      .s_nofill        (step_nofill),
      .s_vpn           (step_vpn),
      .s_gpa           (step_gpa),
      .s_s1_tag        (step_s1_tag),
      .s_g_tag         (step_g_tag),
      .s_s1_root       (step_s1_root),
      .s_g_root        (step_g_root),
      .s_s1_sv48       (step_s1_sv48),
      .s_s1_sv57       (step_s1_sv57),
      .s_g_sv48        (step_g_sv48),
      .s_g_sv57        (step_g_sv57),
      .s_g_paged       (step_g_paged),
      .s_s1wc_fill     (step_s1wc_fill),
      .s_s1wc_level    (step_s1wc_level),
      .s_s1wc_data     (step_s1wc_data),
      .s_gwc_fill      (step_gwc_fill),
      .s_gwc_level     (step_gwc_level),
      .s_gwc_data      (step_gwc_data),
      .s_ntlb_fill     (step_ntlb_fill),
      .s_s1_present    (step_s1_present),
      .s_s1_ppn        (step_s1_ppn),
      .s_s1_size       (step_s1_size),
      .s_s1_pbmt       (step_s1_pbmt),
      .s_s1_perm       (step_s1_perm),
      .s_s1_leaf_global(step_s1_leaf_global),
      .s_g_present     (step_g_present),
      .s_g_ppn         (step_g_ppn),
      .s_g_size        (step_g_size),
      .s_g_pbmt        (step_g_pbmt),
      .s_g_gperm       (step_g_gperm),
      .m_start_level   (start_level),
      .m_start_addr    (start_addr),
      .m_start_global  (start_global),
      .m_ntlb_use      (ntlb_use),
      .m_ntlb_size     (ntlb_size),
      .m_ntlb_addr     (ntlb_addr),
      .m_g_walk_level  (g_walk_level),
      .m_g_walk_addr   (g_walk_addr),
      .m_final_ppn     (final_ppn),
      .m_final_size    (final_size),
      .m_final_pbmt    (final_pbmt),
      .m_final_perm    (final_perm),
      .m_final_gperm   (final_gperm),
      .m_final_global  (final_global),
      .m_final_s1_size (final_s1_size)
  );

  // Guest-physical pages each walk has translated
  wire [CONTEXTS-1:0] gpa_hit;
  wire [CONTEXTS-1:0] gpa_cover;

  dz_walk_gpa_record u_gpa_record (
      .clk          (clk),
      .rst          (rst),
      .start_fire   (start_fire),
      .start_index  (start_index),
      .step_valid   (step_valid),
      .step_ctx     (step_ctx),
      .step_action  (step_action),
      .step_purpose (step_purpose),
      .step_block   (step_gpa[`DZ_GPA_W-1:`DZ_OFFSET_W+4]),
      .step_offset  (step_gpa[`DZ_OFFSET_W+3:`DZ_OFFSET_W]),
      .step_s1_level(step_s1_level),
      .step_g_sv48  (step_g_sv48),
      .step_g_sv57  (step_g_sv57),
      .step_g_paged (step_g_paged),
      .step_g_table (step_g_table),
      .step_g_leaf  (step_g_leaf),
      .step_g_level (step_g_level),
      .step_g_size  (step_g_size),
      .start_level  (start_level),
      .start_block  ({{(`DZ_GPA_W - `DZ_PA_W) {1'b0}}, start_addr[`DZ_PA_W-1:`DZ_OFFSET_W+4]}),
      .start_offset (start_addr[`DZ_OFFSET_W+3:`DZ_OFFSET_W]),
      .ntlb_use     (ntlb_use),
      .ntlb_size    (ntlb_size),
      .g_walk_level (g_walk_level),
      .s_mark_first (s_mark_first),
      .s_mark_last  (s_mark_last),
      .s_mark_pages (s_mark_pages),
      .gpa_hit      (gpa_hit),
      .gpa_cover    (gpa_cover)
  );

  // Walk contexts
  dz_walk_context #(
      .MSHR_W   (MSHR_W),
      .ORDINAL_W(ORDINAL_W)
  ) u_context (
      .clk            (clk),
      .rst            (rst),
      .start_fire     (start_fire),
      .start_index    (start_index),
      .start_mshr     (s_start_mshr),
      .start_vpn      (s_start_vpn),
      .start_access   (s_start_access),
      .start_priv     (s_start_priv),
      .start_virt     (s_start_virt),
      .start_ctx      (s_start_ctx),
      .start_nofill   (s_start_nofill),
      .idle           (idle),
      .queued         (queued),
      .reading        (reading),
      .updating       (updating),
      .finished       (finished),
      .step_select    (step_select),
      .step_index     (step_index),
      .step_pick      (step_pick),
      .read_bypass    (read_bypass),
      .pick_event     (pick_event),
      .pick_pte       (pick_pte),
      .pick_err       (pick_err),
      .pick_gstage    (pick_gstage),
      .pick_vpn       (pick_vpn),
      .pick_access    (pick_access),
      .pick_priv      (pick_priv),
      .pick_virt      (pick_virt),
      .pick_nofill    (pick_nofill),
      .pick_snapshot  (pick_snapshot),
      .pick_s1_level  (pick_s1_level),
      .pick_s1_pte    (pick_s1_pte),
      .pick_s1_addr   (pick_s1_addr),
      .pick_s1_global (pick_s1_global),
      .pick_g_level   (pick_g_level),
      .pick_g_gpa     (pick_g_gpa),
      .pick_g_purpose (pick_g_purpose),
      .pick_addr      (pick_addr),
      .step_valid     (step_valid),
      .step_ctx       (step_ctx),
      .step_marked    (step_marked),
      .step_action    (step_action),
      .step_gstage    (step_gstage),
      .step_addr      (step_addr),
      .step_compare   (step_compare),
      .step_swap      (step_swap),
      .step_gpa       (step_gpa),
      .step_purpose   (step_purpose),
      .step_s1_level  (step_s1_level),
      .step_s1_pte    (step_s1_pte),
      .step_s1_addr   (step_s1_addr),
      .step_s1_global (step_s1_global),
      .step_g_level   (step_g_level),
      .step_fault     (step_fault),
      .step_fault_gpa (step_fault_gpa),
      .step_implicit  (step_implicit),
      .step_fill      (step_fill),
      .step_nofill    (step_nofill),
      .step_g_paged   (step_g_paged),
      .step_s1_leaf   (step_s1_leaf),
      .start_level    (start_level),
      .start_addr     (start_addr),
      .start_global   (start_global),
      .ntlb_use       (ntlb_use),
      .ntlb_addr      (ntlb_addr),
      .g_walk_level   (g_walk_level),
      .g_walk_addr    (g_walk_addr),
      .final_ppn      (final_ppn),
      .final_size     (final_size),
      .final_pbmt     (final_pbmt),
      .final_perm     (final_perm),
      .final_gperm    (final_gperm),
      .final_global   (final_global),
      .final_s1_size  (final_s1_size),
      .read_fire      (read_fire),
      .read_index     (read_index),
      .read_addr      (m_rd_addr),
      .atomic_fire    (atomic_fire),
      .atomic_index   (atomic_index),
      .atomic_held    (atomic_held),
      .atomic_addr    (m_amo_addr),
      .atomic_compare (m_amo_compare),
      .atomic_swap    (m_amo_swap),
      .s_rdrsp_valid  (s_rdrsp_valid),
      .s_rdrsp_id     (s_rdrsp_id),
      .s_rdrsp_data   (s_rdrsp_data),
      .s_rdrsp_err    (s_rdrsp_err),
      .s_amorsp_valid (s_amorsp_valid),
      .s_amorsp_id    (s_amorsp_id),
      .s_amorsp_data  (s_amorsp_data),
      .s_amorsp_err   (s_amorsp_err),
      .atomic_lost    (atomic_lost),
      .s_mark_valid   (s_mark_valid),
      .s_mark_type    (s_mark_type),
      .s_mark_asid    (s_mark_asid),
      .s_mark_asid_all(s_mark_asid_all),
      .s_mark_vmid    (s_mark_vmid),
      .s_mark_vmid_all(s_mark_vmid_all),
      .s_mark_address (s_mark_address),
      .s_mark_first   (s_mark_first),
      .s_mark_last    (s_mark_last),
      .s_mark_pages   (s_mark_pages),
      .mark_count     (mark_count_reg),
      .settle_count   (settle_count_reg),
      .gpa_hit        (gpa_hit),
      .gpa_cover      (gpa_cover),
      .mark_hit       (mark_hit),
      .marked         (marked),
      .settle_blocked (settle_blocked),
      .done_fire      (done_fire),
      .done_index     (done_index),
      .done_mshr      (m_done_mshr),
      .done_fault     (m_done_fault),
      .done_gpa       (m_done_gpa),
      .done_implicit  (m_done_implicit),
      .done_fill      (held_fill),
      .done_ppn       (m_done_ppn),
      .done_size      (m_done_size),
      .done_pbmt      (m_done_pbmt),
      .done_global    (m_done_global),
      .done_perm      (m_done_perm),
      .done_gperm     (m_done_gperm),
      .done_s1_size   (m_done_s1_size)
  );

  // Next arbitration and fence counts
  always @* begin
    step_pointer_next = step_select ? step_index + 2'd1 : step_pointer_reg;
    mark_count_next   = mark_count_reg + {{(ORDINAL_W - 1) {1'b0}}, s_mark_valid};
    settle_count_next = settle_count_reg + {{(ORDINAL_W - 1) {1'b0}}, s_mark_settle};
  end

  // Registers
  always @(posedge clk) begin
    if (rst) begin
      step_pointer_reg <= 2'd0;
      read_lock_reg <= 1'b0;
      atomic_lock_reg <= 1'b0;
      done_lock_reg <= 1'b0;
      mark_count_reg <= {ORDINAL_W{1'b0}};
      settle_count_reg <= {ORDINAL_W{1'b0}};
    end else begin
      step_pointer_reg <= step_pointer_next;
      read_lock_reg <= m_rd_valid && !m_rd_ready;
      atomic_lock_reg <= m_amo_valid && !m_amo_ready;
      done_lock_reg <= m_done_valid && !m_done_ready;
      mark_count_reg <= mark_count_next;
      settle_count_reg <= settle_count_next;
    end
    read_lock_index_reg   <= read_index;
    atomic_lock_index_reg <= atomic_index;
    done_lock_index_reg   <= done_index;
  end

  // Events
  assign event_walk = start_fire;
  assign event_pte_read = read_fire;
  assign event_ad_retry = atomic_lost;

endmodule
