// Walk cache lookup and completion merge

`include "dz_defs.vh"

module dz_walk_lookup #(
    parameter integer HYP_EN = 1,
    parameter integer S1WC_ENTRIES = 32,
    parameter integer GWC_ENTRIES = 32,
    parameter integer NTLB_ENTRIES = 64,
    parameter integer S1_TAG_W = 35,
    parameter integer G_TAG_W = 18
) (
    input wire clk,
    input wire rst,

    // Fence marks
    input wire                        s_mark_valid,
    input wire [`DZ_FENCE_TYPE_W-1:0] s_mark_type,
    input wire [      `DZ_ASID_W-1:0] s_mark_asid,
    input wire                        s_mark_asid_all,
    input wire [      `DZ_VMID_W-1:0] s_mark_vmid,
    input wire                        s_mark_vmid_all,
    input wire                        s_mark_address,
    input wire [       `DZ_VPN_W-1:4] s_mark_first,
    input wire [       `DZ_VPN_W-1:4] s_mark_last,

    // Registered step result
    input wire                          s_fill_request,
    input wire                          s_fill_allowed,
    input wire [ `DZ_WALK_ACTION_W-1:0] s_action,
    input wire [`DZ_WALK_PURPOSE_W-1:0] s_purpose,
    input wire [         `DZ_ACC_W-1:0] s_access,
    input wire                          s_mxr,
    input wire                          s_nofill,
    input wire [         `DZ_VPN_W-1:0] s_vpn,
    input wire [         `DZ_GPA_W-1:0] s_gpa,
    input wire [          S1_TAG_W-1:0] s_s1_tag,
    input wire [           G_TAG_W-1:0] s_g_tag,
    input wire [         `DZ_PPN_W-1:0] s_s1_root,
    input wire [         `DZ_PPN_W-3:0] s_g_root,
    input wire                          s_s1_sv48,
    input wire                          s_s1_sv57,
    input wire                          s_g_sv48,
    input wire                          s_g_sv57,
    input wire                          s_g_paged,
    input wire                          s_s1wc_fill,
    input wire [       `DZ_LEVEL_W-1:0] s_s1wc_level,
    input wire [           `DZ_PPN_W:0] s_s1wc_data,
    input wire                          s_gwc_fill,
    input wire [       `DZ_LEVEL_W-1:0] s_gwc_level,
    input wire [         `DZ_PPN_W-1:0] s_gwc_data,
    input wire                          s_ntlb_fill,
    input wire                          s_s1_present,
    input wire [         `DZ_PPN_W-1:0] s_s1_ppn,
    input wire [        `DZ_SIZE_W-1:0] s_s1_size,
    input wire [        `DZ_PBMT_W-1:0] s_s1_pbmt,
    input wire [        `DZ_PERM_W-1:0] s_s1_perm,
    input wire                          s_s1_leaf_global,
    input wire                          s_g_present,
    input wire [         `DZ_PPN_W-1:0] s_g_ppn,
    input wire [        `DZ_SIZE_W-1:0] s_g_size,
    input wire [        `DZ_PBMT_W-1:0] s_g_pbmt,
    input wire [       `DZ_GPERM_W-1:0] s_g_gperm,

    // Where the walk goes next
    output wire [`DZ_LEVEL_W-1:0] m_start_level,
    output wire [   `DZ_PA_W-1:0] m_start_addr,
    output wire                   m_start_global,
    output wire                   m_ntlb_use,
    output wire [ `DZ_SIZE_W-1:0] m_ntlb_size,
    output wire [   `DZ_PA_W-1:0] m_ntlb_addr,
    output wire [`DZ_LEVEL_W-1:0] m_g_walk_level,
    output wire [   `DZ_PA_W-1:0] m_g_walk_addr,

    // Completion fields merged over both stages
    output wire [  `DZ_PPN_W-1:0] m_final_ppn,
    output wire [ `DZ_SIZE_W-1:0] m_final_size,
    output wire [ `DZ_PBMT_W-1:0] m_final_pbmt,
    output wire [ `DZ_PERM_W-1:0] m_final_perm,
    output wire [`DZ_GPERM_W-1:0] m_final_gperm,
    output wire                   m_final_global,
    output wire [ `DZ_SIZE_W-1:0] m_final_s1_size
);

  // Keys: the tags, and the roots that the walk's path starts from
  // A nofill walk may carry an old root under a recycled ASID or VMID, so a hit must name the
  // same root. A stage-1 entry at V=1 holds a PTE read through the G stage, so its key also
  // holds the G-stage mode and root. The Sv57 mode bits sit beside the roots.
  localparam integer G_ROOT_W = `DZ_PPN_W - 2;
  localparam integer S1_KEY_W = S1_TAG_W + 1 + `DZ_PPN_W + 3 + G_ROOT_W;
  localparam integer G_KEY_W = G_TAG_W + 1 + G_ROOT_W;
  localparam integer S1WC_DATA_W = `DZ_PPN_W + 1;
  localparam integer NTLB_DATA_W = `DZ_PBMT_W + `DZ_GPERM_W + `DZ_PPN_W;

  // Key fields that a fence compares: V, VMID and ASID of a stage-1 key, VMID of a G-stage key
  localparam integer S1_GROUPS = 3;
  localparam integer S1_LOW_W = S1_KEY_W - 1 - `DZ_VMID_W - `DZ_ASID_W;
  localparam [S1_KEY_W-1:0] S1_V_BITS = {1'b1, {(S1_KEY_W - 1) {1'b0}}};
  localparam [S1_KEY_W-1:0] S1_VMID_BITS = {
    1'b0, {`DZ_VMID_W{1'b1}}, {(`DZ_ASID_W + S1_LOW_W) {1'b0}}
  };
  localparam [S1_KEY_W-1:0] S1_ASID_BITS = {
    {(1 + `DZ_VMID_W) {1'b0}}, {`DZ_ASID_W{1'b1}}, {S1_LOW_W{1'b0}}
  };
  localparam [S1_GROUPS*S1_KEY_W-1:0] S1_GROUP_BITS = {S1_ASID_BITS, S1_VMID_BITS, S1_V_BITS};
  localparam integer G_GROUPS = 1;
  localparam [G_KEY_W-1:0] G_GROUP_BITS = {{`DZ_VMID_W{1'b1}}, {(G_KEY_W - `DZ_VMID_W) {1'b0}}};

  // The shared functions read only some of their inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  wire [`DZ_VPN_W-1:0] gpn = s_gpa[`DZ_GPA_W-1:`DZ_OFFSET_W];
  wire [S1_KEY_W-1:0] s1_key = {
    s_s1_tag, s_s1_sv57, s_s1_root, s_g_paged, s_g_sv48, s_g_sv57, s_g_root
  };
  wire [G_KEY_W-1:0] g_key = {s_g_tag, s_g_sv57, s_g_root};

  // Decode the fence per cache
  // Keep every non-leaf entry on a fence with an address range, because such a fence orders only
  // the leaf PTEs of its addresses (RISC-V privileged architecture, Supervisor Memory-Management
  // Fence Instruction, which Hypervisor Memory-Management Fence Instructions extends to both
  // HFENCE forms). An address HFENCE.GVMA therefore clears only nested TLB entries, since a
  // stage-1 entry at V=1 holds the guest-physical address of its next table. Each cache takes
  // the fence in the cycle it marks the walks and applies it in the next, which keeps the decode
  // and the range compare off the lookup path.
  wire fence_sfence = s_mark_valid && (s_mark_type == `DZ_FENCE_SFENCE);
  wire fence_hvvma = s_mark_valid && (s_mark_type == `DZ_FENCE_HVVMA);
  wire fence_hgvma = s_mark_valid && (s_mark_type == `DZ_FENCE_HGVMA);
  wire fence_wide = !s_mark_address;
  wire fence_virtual = (HYP_EN != 0) && (fence_hvvma || fence_hgvma);
  wire s1_invalidate = fence_wide && (fence_sfence || fence_virtual);
  wire g_invalidate = fence_wide && fence_hgvma;
  wire asid_care = !s_mark_asid_all;
  wire vmid_care = !s_mark_vmid_all || fence_hvvma;

  // Stage-1 keys match on V, and on the VMID and ASID where the fence names them
  wire [S1_GROUPS-1:0] s1_invalidate_care = {
    !fence_hgvma && asid_care, !fence_sfence && vmid_care, 1'b1
  };
  wire [S1_KEY_W-1:0] s1_invalidate_tag = {
    !fence_sfence, s_mark_vmid, s_mark_asid, {(S1_KEY_W - S1_TAG_W + `DZ_DOMAIN_W + 1) {1'b0}}
  };

  // G-stage keys match on the VMID where the fence names it
  wire [G_GROUPS-1:0] g_invalidate_care = vmid_care;
  wire [G_KEY_W-1:0] g_invalidate_tag = {s_mark_vmid, {(G_KEY_W - `DZ_VMID_W) {1'b0}}};

  // Stage-1 non-leaf cache
  wire s1wc_hit;
  wire [`DZ_LEVEL_W-1:0] s1wc_level;
  wire [S1WC_DATA_W-1:0] s1wc_data;

  // Stage-1 entries hold no page size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DZ_SIZE_W-1:0] s1wc_size;
  /* verilator lint_on UNUSEDSIGNAL */

  dz_walk_cache #(
      .ENTRIES   (S1WC_ENTRIES),
      .TAG_W     (S1_KEY_W),
      .DATA_W    (S1WC_DATA_W),
      .RANGE_EN  (0),
      .GROUPS    (S1_GROUPS),
      .GROUP_BITS(S1_GROUP_BITS)
  ) stage1_cache (
      .clk               (clk),
      .rst               (rst),
      .s_tag             (s1_key),
      .s_lookup_page     (s_vpn),
      .m_lookup_hit      (s1wc_hit),
      .m_lookup_level    (s1wc_level),
      .m_lookup_data     (s1wc_data),
      .m_lookup_size     (s1wc_size),
      .s_fill_valid      (s_fill_request && s_s1wc_fill),
      .s_fill_cancel     (!s_fill_allowed),
      .s_fill_level      (s_s1wc_level),
      .s_fill_page       (s_vpn),
      .s_fill_data       (s_s1wc_data),
      .s_fill_size       (`DZ_SIZE_4K),
      .s_invalidate_valid(s1_invalidate),
      .s_invalidate_care (s1_invalidate_care),
      .s_invalidate_tag  (s1_invalidate_tag),
      .s_invalidate_range(1'b0),
      .s_invalidate_first(s_mark_first),
      .s_invalidate_last (s_mark_last)
  );

  // G-stage non-leaf cache and nested TLB
  wire gwc_hit;
  wire [`DZ_LEVEL_W-1:0] gwc_level;
  wire [`DZ_PPN_W-1:0] gwc_data;
  wire ntlb_hit;
  wire [NTLB_DATA_W-1:0] ntlb_data;
  wire [`DZ_SIZE_W-1:0] ntlb_size;

  generate
    if (HYP_EN != 0) begin : g_stage_caches
      // Nested TLB entries are all level 0, and G-stage non-leaf entries hold no page size
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`DZ_LEVEL_W-1:0] ntlb_level;
      wire [ `DZ_SIZE_W-1:0] gwc_size;
      /* verilator lint_on UNUSEDSIGNAL */

      dz_walk_cache #(
          .ENTRIES   (GWC_ENTRIES),
          .TAG_W     (G_KEY_W),
          .DATA_W    (`DZ_PPN_W),
          .RANGE_EN  (0),
          .GROUPS    (G_GROUPS),
          .GROUP_BITS(G_GROUP_BITS)
      ) g_cache (
          .clk               (clk),
          .rst               (rst),
          .s_tag             (g_key),
          .s_lookup_page     (gpn),
          .m_lookup_hit      (gwc_hit),
          .m_lookup_level    (gwc_level),
          .m_lookup_data     (gwc_data),
          .m_lookup_size     (gwc_size),
          .s_fill_valid      (s_fill_request && s_gwc_fill),
          .s_fill_cancel     (!s_fill_allowed),
          .s_fill_level      (s_gwc_level),
          .s_fill_page       (gpn),
          .s_fill_data       (s_gwc_data),
          .s_fill_size       (`DZ_SIZE_4K),
          .s_invalidate_valid(g_invalidate),
          .s_invalidate_care (g_invalidate_care),
          .s_invalidate_tag  (g_invalidate_tag),
          .s_invalidate_range(1'b0),
          .s_invalidate_first(s_mark_first),
          .s_invalidate_last (s_mark_last)
      );

      // Clear nested TLB entries by range at their G-stage leaf size
      dz_walk_cache #(
          .ENTRIES   (NTLB_ENTRIES),
          .TAG_W     (G_KEY_W),
          .DATA_W    (NTLB_DATA_W),
          .RANGE_EN  (1),
          .GROUPS    (G_GROUPS),
          .GROUP_BITS(G_GROUP_BITS)
      ) nested_tlb (
          .clk               (clk),
          .rst               (rst),
          .s_tag             (g_key),
          .s_lookup_page     (gpn),
          .m_lookup_hit      (ntlb_hit),
          .m_lookup_level    (ntlb_level),
          .m_lookup_data     (ntlb_data),
          .m_lookup_size     (ntlb_size),
          .s_fill_valid      (s_fill_request && s_ntlb_fill),
          .s_fill_cancel     (!s_fill_allowed),
          .s_fill_level      (3'd0),
          .s_fill_page       (gpn),
          .s_fill_data       ({s_g_pbmt, s_g_gperm, s_g_ppn}),
          .s_fill_size       (s_g_size),
          .s_invalidate_valid(fence_hgvma),
          .s_invalidate_care (g_invalidate_care),
          .s_invalidate_tag  (g_invalidate_tag),
          .s_invalidate_range(s_mark_address),
          .s_invalidate_first(s_mark_first),
          .s_invalidate_last (s_mark_last)
      );
    end else begin : g_stage_absent
      // Sink the G-stage cache inputs of a build without the G stage
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_g_stage = &{
        1'b0,
        s_gwc_fill,
        s_gwc_level,
        s_gwc_data,
        s_ntlb_fill,
        g_key,
        g_invalidate,
        g_invalidate_care,
        g_invalidate_tag
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign gwc_hit   = 1'b0;
      assign gwc_level = 3'd0;
      assign gwc_data  = {`DZ_PPN_W{1'b0}};
      assign ntlb_hit  = 1'b0;
      assign ntlb_data = {NTLB_DATA_W{1'b0}};
      assign ntlb_size = `DZ_SIZE_4K;
    end
  endgenerate

  // Let every walk use the caches, nofill walks included, since a hit names the walk's own roots
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_nofill = s_nofill;
  /* verilator lint_on UNUSEDSIGNAL */

  // Start stage 1 below the deepest cached table
  wire s1wc_use = s1wc_hit;
  wire [`DZ_LEVEL_W-1:0] s1_root_level = s_s1_sv57 ? 3'd4 : s_s1_sv48 ? 3'd3 : 3'd2;
  assign m_start_level = s1wc_use ? s1wc_level - 3'd1 : s1_root_level;
  wire [`DZ_PPN_W-1:0] start_table = s1wc_use ? s1wc_data[`DZ_PPN_W-1:0] : s_s1_root;
  assign m_start_global = s1wc_use && s1wc_data[`DZ_PPN_W];
  assign m_start_addr   = {start_table, dz_table_index(s_vpn[44:0], m_start_level), 3'b000};

  // Check nested TLB permission for the purpose
  wire [`DZ_PBMT_W-1:0] ntlb_pbmt = ntlb_data[NTLB_DATA_W-1-:`DZ_PBMT_W];
  wire [`DZ_GPERM_W-1:0] ntlb_gperm = ntlb_data[`DZ_PPN_W+:`DZ_GPERM_W];
  wire [`DZ_PPN_W-1:0] ntlb_ppn = ntlb_data[`DZ_PPN_W-1:0];
  reg ntlb_permitted;
  always @* begin
    if (s_purpose == `DZ_WALK_PURPOSE_PTE) begin
      ntlb_permitted = ntlb_gperm[`DZ_GPERM_R];
    end else if (s_purpose == `DZ_WALK_PURPOSE_UPDATE) begin
      ntlb_permitted = ntlb_gperm[`DZ_GPERM_W_BIT] && ntlb_gperm[`DZ_GPERM_D];
    end else begin
      case (s_access)
        `DZ_ACC_FETCH: ntlb_permitted = ntlb_gperm[`DZ_GPERM_X];
        `DZ_ACC_LOAD:
        ntlb_permitted = ntlb_gperm[`DZ_GPERM_R] || (s_mxr && ntlb_gperm[`DZ_GPERM_X]);
        default: ntlb_permitted = ntlb_gperm[`DZ_GPERM_W_BIT] && ntlb_gperm[`DZ_GPERM_D];
      endcase
    end
  end

  assign m_ntlb_use  = ntlb_hit && ntlb_permitted;
  assign m_ntlb_addr = {ntlb_ppn, s_gpa[`DZ_OFFSET_W-1:0]};
  assign m_ntlb_size = ntlb_size;

  // Start G stage below the deepest cached table
  wire gwc_use = gwc_hit;
  wire [`DZ_LEVEL_W-1:0] g_root_level = s_g_sv57 ? 3'd4 : s_g_sv48 ? 3'd3 : 3'd2;
  assign m_g_walk_level = gwc_use ? gwc_level - 3'd1 : g_root_level;
  wire [10:0] g_root_index = s_g_sv57 ? gpn[46:36] : s_g_sv48 ? gpn[37:27] : gpn[28:18];
  assign m_g_walk_addr = gwc_use ? {gwc_data, dz_table_index(
      gpn[44:0], m_g_walk_level
  ), 3'b000} : {s_g_root, g_root_index, 3'b000};

  // Combine stage results for a completion
  wire finish_from_ntlb = (s_action == `DZ_WALK_ACTION_TRANSLATE);
  wire combine_g = finish_from_ntlb || s_g_present;
  wire [`DZ_PPN_W-1:0] combine_g_ppn = finish_from_ntlb ? ntlb_ppn : s_g_ppn;
  wire [`DZ_SIZE_W-1:0] combine_g_size = finish_from_ntlb ? ntlb_size : s_g_size;
  wire [`DZ_PBMT_W-1:0] combine_g_pbmt = finish_from_ntlb ? ntlb_pbmt : s_g_pbmt;
  wire [`DZ_GPERM_W-1:0] combine_g_gperm = finish_from_ntlb ? ntlb_gperm : s_g_gperm;
  assign m_final_ppn = combine_g ? combine_g_ppn : s_s1_ppn;
  assign m_final_size = !combine_g ? s_s1_size :
      (!s_s1_present || (combine_g_size < s_s1_size)) ? combine_g_size : s_s1_size;
  assign m_final_pbmt = (s_s1_present && (s_s1_pbmt != `DZ_PBMT_PMA)) ? s_s1_pbmt :
      (combine_g ? combine_g_pbmt : `DZ_PBMT_PMA);
  assign m_final_perm = s_s1_present ? s_s1_perm : {`DZ_PERM_W{1'b1}};
  assign m_final_gperm = combine_g ? combine_g_gperm : {`DZ_GPERM_W{1'b1}};
  assign m_final_global = s_s1_present && s_s1_leaf_global;
  assign m_final_s1_size = s_s1_present ? s_s1_size : combine_g_size;

endmodule
