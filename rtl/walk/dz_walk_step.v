// Walk step: PTE check and next action

`include "dz_defs.vh"

module dz_walk_step #(
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer S1_TAG_W = 35,
    parameter integer G_TAG_W = 18
) (
    input wire clk,
    input wire rst,

    // Selected walk context and its event
    input wire                          s_valid,
    input wire [                   1:0] s_index,
    input wire [  `DZ_WALK_EVENT_W-1:0] s_event,
    input wire [          `DZ_XLEN-1:0] s_pte,
    input wire                          s_err,
    input wire                          s_gstage,
    input wire [         `DZ_VPN_W-1:0] s_vpn,
    input wire [         `DZ_ACC_W-1:0] s_access,
    input wire [        `DZ_PRIV_W-1:0] s_priv,
    input wire                          s_virt,
    input wire                          s_nofill,
    // hgatp bits 59:58 are reserved and its PPN bits 1:0 read as zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [        `DZ_SNAP_W-1:0] s_snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       `DZ_LEVEL_W-1:0] s_s1_level,
    input wire [          `DZ_XLEN-1:0] s_s1_pte,
    input wire [          `DZ_PA_W-1:0] s_s1_addr,
    input wire                          s_s1_global,
    input wire [       `DZ_LEVEL_W-1:0] s_g_level,
    input wire [         `DZ_GPA_W-1:0] s_g_gpa,
    input wire [`DZ_WALK_PURPOSE_W-1:0] s_g_purpose,
    input wire [          `DZ_PA_W-1:0] s_addr,

    // Registered step result
    output wire                          m_valid,
    output wire [                   1:0] m_index,
    output wire [ `DZ_WALK_ACTION_W-1:0] m_action,
    output wire                          m_gstage,
    output wire [          `DZ_PA_W-1:0] m_addr,
    output wire [          `DZ_XLEN-1:0] m_compare,
    output wire [          `DZ_XLEN-1:0] m_swap,
    output wire [         `DZ_GPA_W-1:0] m_gpa,
    output wire [`DZ_WALK_PURPOSE_W-1:0] m_purpose,
    output wire [       `DZ_LEVEL_W-1:0] m_s1_level,
    output wire [          `DZ_XLEN-1:0] m_s1_pte,
    output wire [          `DZ_PA_W-1:0] m_s1_addr,
    output wire                          m_s1_global,
    output wire [       `DZ_LEVEL_W-1:0] m_g_level,
    output wire [       `DZ_FAULT_W-1:0] m_fault,
    output wire [         `DZ_GPA_W-1:0] m_fault_gpa,
    output wire                          m_implicit,
    output wire                          m_fill,
    output wire                          m_s1_present,
    output wire [         `DZ_PPN_W-1:0] m_s1_ppn,
    output wire [        `DZ_SIZE_W-1:0] m_s1_size,
    output wire [        `DZ_PBMT_W-1:0] m_s1_pbmt,
    output wire [        `DZ_PERM_W-1:0] m_s1_perm,
    output wire                          m_s1_leaf_global,
    output wire                          m_g_present,
    output wire [         `DZ_PPN_W-1:0] m_g_ppn,
    output wire [        `DZ_SIZE_W-1:0] m_g_size,
    output wire [        `DZ_PBMT_W-1:0] m_g_pbmt,
    output wire [       `DZ_GPERM_W-1:0] m_g_gperm,
    output wire                          m_s1wc_fill,
    output wire [       `DZ_LEVEL_W-1:0] m_s1wc_level,
    output wire [           `DZ_PPN_W:0] m_s1wc_data,
    output wire                          m_gwc_fill,
    output wire [       `DZ_LEVEL_W-1:0] m_gwc_level,
    output wire [         `DZ_PPN_W-1:0] m_gwc_data,
    output wire                          m_ntlb_fill,
    output wire [         `DZ_VPN_W-1:0] m_vpn,
    output wire [          S1_TAG_W-1:0] m_s1_tag,
    output wire [           G_TAG_W-1:0] m_g_tag,
    output wire [         `DZ_PPN_W-1:0] m_s1_root,
    output wire [         `DZ_PPN_W-3:0] m_g_root,
    output wire                          m_s1_sv48,
    output wire                          m_s1_sv57,
    output wire                          m_g_sv48,
    output wire                          m_g_sv57,
    output wire                          m_g_paged,
    output wire [         `DZ_ACC_W-1:0] m_access,
    output wire                          m_mxr,
    output wire                          m_nofill,
    output wire                          m_s1_leaf,
    output wire                          m_g_table,
    output wire                          m_g_leaf
);

  // The shared functions read only some of their inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Context fields
  wire [`DZ_XLEN-1:0] s1_atp = s_snapshot[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO];
  wire [`DZ_MODE_W-1:0] g_mode = s_snapshot[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO];
  wire [`DZ_VMID_W-1:0] vmid = s_snapshot[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO];

  // Take the 16 KiB-aligned G-stage root, whose two low PPN bits read as zero
  wire [`DZ_PPN_W-3:0] g_root = s_snapshot[`DZ_SNAP_G_ROOT_HI:`DZ_SNAP_G_ROOT_LO];
  wire [`DZ_MODE_W-1:0] s1_mode = s1_atp[`DZ_ATP_MODE_HI:`DZ_ATP_MODE_LO];
  wire s1_sv48 = (s1_mode == `DZ_MODE_SV48);
  wire s1_sv57 = (s1_mode == `DZ_MODE_SV57);
  wire s1_paged = (s1_mode == `DZ_MODE_SV39) || s1_sv48 || s1_sv57;
  wire g_sv48 = (g_mode == `DZ_MODE_SV48);
  wire g_sv57 = (g_mode == `DZ_MODE_SV57);
  wire g_paged = (HYP_EN != 0) && s_virt && ((g_mode == `DZ_MODE_SV39) || g_sv48 || g_sv57);
  wire [`DZ_ASID_W-1:0] asid = s1_atp[`DZ_ATP_ASID_HI:`DZ_ATP_ASID_LO];
  wire [`DZ_DOMAIN_W-1:0] domain = s_snapshot[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO];
  wire mxr = s_snapshot[`DZ_SNAP_G_MXR];
  wire s1_sum = s_snapshot[`DZ_SNAP_S1_SUM];
  wire s1_mxr = s_snapshot[`DZ_SNAP_S1_MXR];
  wire s1_pbmte = s_snapshot[`DZ_SNAP_S1_PBMTE];
  wire s1_adue = (SVADU_EN != 0) && s_snapshot[`DZ_SNAP_S1_ADUE];
  wire g_adue = (SVADU_EN != 0) && s_snapshot[`DZ_SNAP_G_ADUE];
  wire store = (s_access == `DZ_ACC_STORE) || (s_access == `DZ_ACC_AMO);

  // Walk cache tags
  wire [S1_TAG_W-1:0] s1_tag = {s_virt, s_virt ? vmid : {`DZ_VMID_W{1'b0}}, asid, domain, s1_sv48};
  wire [G_TAG_W-1:0] g_tag = {vmid, domain, g_sv48};

  // Select check inputs by stage
  wire g_event = (s_event == `DZ_WALK_EVENT_PTE) && s_gstage;
  wire s1_event = (s_event == `DZ_WALK_EVENT_PTE) && !s_gstage;
  wire [44:0] gpn = s_g_gpa[`DZ_OFFSET_W+44:`DZ_OFFSET_W];

  // Apply sstatus.MXR to the explicit access only, because a VS-stage PTE read is an implicit load
  wire g_mxr = mxr && (s_g_purpose == `DZ_WALK_PURPOSE_FINAL);
  reg [`DZ_ACC_W-1:0] g_access;
  always @* begin
    case (s_g_purpose)
      `DZ_WALK_PURPOSE_PTE: g_access = `DZ_ACC_LOAD;
      `DZ_WALK_PURPOSE_UPDATE: g_access = `DZ_ACC_STORE;
      default: g_access = s_access;
    endcase
  end

  wire                  check_malformed;
  wire                  check_leaf;
  wire                  check_permitted;
  wire                  check_accessed;
  wire                  check_need_update;
  wire [  `DZ_XLEN-1:0] check_updated;
  wire [ `DZ_PPN_W-1:0] check_granule;
  wire [`DZ_SIZE_W-1:0] check_size;

  dz_pte_check #(
      .SVNAPOT_EN(SVNAPOT_EN)
  ) pte_check (
      .pte        (s_pte),
      .level      (g_event ? s_g_level : s_s1_level),
      .page       (g_event ? gpn[35:0] : s_vpn[35:0]),
      .access     (g_event ? g_access : s_access),
      .user       (g_event || (s_priv == `DZ_PRIV_U)),
      .sum        (!g_event && s1_sum),
      .mxr        (g_event ? g_mxr : s1_mxr),
      .pbmte      (g_event ? s_snapshot[`DZ_SNAP_G_PBMTE] : s1_pbmte),
      .malformed  (check_malformed),
      .leaf       (check_leaf),
      .permitted  (check_permitted),
      .accessed   (check_accessed),
      .need_update(check_need_update),
      .updated    (check_updated),
      .granule    (check_granule),
      .size       (check_size)
  );

  // Tell fence marking which PTE kind this step read
  wire pte_usable = !s_err && !check_malformed;

  // Stage-1 leaf seen by this step
  wire [`DZ_XLEN-1:0] s1_leaf = s1_event ? s_pte : s_s1_pte;
  wire [`DZ_XLEN-1:0] s1_leaf_updated = s1_leaf | ({{(`DZ_XLEN - 1) {1'b0}}, 1'b1} << `DZ_PTE_A) |
      ({{(`DZ_XLEN - 1) {1'b0}}, store} << `DZ_PTE_D);
  wire [`DZ_PPN_W-1:0] pte_ppn = s_pte[`DZ_PTE_PPN_HI:`DZ_PTE_PPN_LO];
  wire [`DZ_LEVEL_W-1:0] s1_next_level = s_s1_level - 3'd1;
  wire [`DZ_LEVEL_W-1:0] g_next_level = s_g_level - 3'd1;
  wire [`DZ_PA_W-1:0] s1_next_addr = {pte_ppn, dz_table_index(s_vpn[44:0], s1_next_level), 3'b000};
  wire [`DZ_PA_W-1:0] g_next_addr = {pte_ppn, dz_table_index(gpn, g_next_level), 3'b000};
  wire [`DZ_PA_W-1:0] host_addr = {check_granule, s_g_gpa[`DZ_OFFSET_W-1:0]};
  wire [`DZ_GPA_W-1:0] final_gpa = {
    {(`DZ_GPA_W - `DZ_PA_W) {1'b0}}, check_granule, {`DZ_OFFSET_W{1'b0}}
  };
  wire [`DZ_GPA_W-1:0] bare_gpa = {s_vpn, {`DZ_OFFSET_W{1'b0}}};

  // Widen host-physical PTE addresses to guest-physical ones
  wire [`DZ_GPA_W-1:0] s1_next_gpa = {{(`DZ_GPA_W - `DZ_PA_W) {1'b0}}, s1_next_addr};
  wire [`DZ_GPA_W-1:0] s1_leaf_gpa = {{(`DZ_GPA_W - `DZ_PA_W) {1'b0}}, s_s1_addr};

  // Return 1 when a guest-physical address is beyond the G-stage mode
  // Sv57x4 takes every address held here, because the walk carries 59 bits.
  function automatic gpa_out_of_range;
    input [`DZ_GPA_W-1:41] gpa;
    input sv48;
    input sv57;
    begin
      if (sv57) gpa_out_of_range = 1'b0;
      else if (sv48) gpa_out_of_range = |gpa[`DZ_GPA_W-1:50];
      else gpa_out_of_range = |gpa;
    end
  endfunction

  // Decide next action
  reg [`DZ_WALK_ACTION_W-1:0] action_next;
  reg gstage_next;
  reg [`DZ_PA_W-1:0] addr_next;
  reg [`DZ_XLEN-1:0] compare_next;
  reg [`DZ_XLEN-1:0] swap_next;
  reg [`DZ_GPA_W-1:0] gpa_next;
  reg [`DZ_WALK_PURPOSE_W-1:0] purpose_next;
  reg [`DZ_LEVEL_W-1:0] s1_level_next;
  reg [`DZ_XLEN-1:0] s1_pte_next;
  reg [`DZ_PA_W-1:0] s1_addr_next;
  reg s1_global_next;
  reg [`DZ_LEVEL_W-1:0] g_level_next;
  reg [`DZ_FAULT_W-1:0] fault_next;
  reg [`DZ_GPA_W-1:0] fault_gpa_next;
  reg implicit_next;
  reg fill_next;
  reg s1_present_next;
  reg [`DZ_PPN_W-1:0] s1_ppn_next;
  reg [`DZ_SIZE_W-1:0] s1_size_next;
  reg s1wc_fill_next;
  reg gwc_fill_next;
  reg ntlb_fill_next;

  // Request a G-stage translation, or fault when the address is out of range
  task automatic translate;
    input [`DZ_GPA_W-1:0] target;
    input [`DZ_WALK_PURPOSE_W-1:0] target_purpose;
    input sv48;
    input sv57;
    input fill_allowed;
    begin
      gpa_next = target;
      purpose_next = target_purpose;
      if (gpa_out_of_range(target[`DZ_GPA_W-1:41], sv48, sv57)) begin
        // The fault keeps the fill decision made so far
        guest_fault(target[`DZ_GPA_W-1:0], target_purpose, fill_allowed);
      end else begin
        action_next = `DZ_WALK_ACTION_TRANSLATE;
      end
    end
  endtask

  // End the walk with a G-stage fault on the address being translated
  task automatic guest_fault;
    input [`DZ_GPA_W-1:0] target;
    input [`DZ_WALK_PURPOSE_W-1:0] target_purpose;
    input fill_allowed;
    reg implicit;
    begin
      action_next = `DZ_WALK_ACTION_DONE;
      fault_next = `DZ_FAULT_GUEST;
      implicit = (target_purpose != `DZ_WALK_PURPOSE_FINAL);
      implicit_next = implicit;
      fault_gpa_next = implicit ? target : {target[`DZ_GPA_W-1:`DZ_OFFSET_W], {`DZ_OFFSET_W{1'b0}}};
      fill_next = fill_allowed;
    end
  endtask

  always @* begin
    action_next = `DZ_WALK_ACTION_DONE;
    gstage_next = 1'b0;
    addr_next = s_addr;
    compare_next = s1_leaf;
    swap_next = s1_leaf_updated;
    gpa_next = s_g_gpa;
    purpose_next = s_g_purpose;
    s1_level_next = s_s1_level;
    s1_pte_next = s_s1_pte;
    s1_addr_next = s_s1_addr;
    s1_global_next = s_s1_global;
    g_level_next = s_g_level;
    fault_next = `DZ_FAULT_NONE;
    fault_gpa_next = {`DZ_GPA_W{1'b0}};
    implicit_next = 1'b0;
    fill_next = 1'b0;
    s1_present_next = s1_paged;
    s1_ppn_next = check_granule;
    s1_size_next = s1_event ? check_size : dz_level_size(s_s1_level, s_s1_pte[`DZ_PTE_N]);
    s1wc_fill_next = 1'b0;
    gwc_fill_next = 1'b0;
    ntlb_fill_next = 1'b0;

    case (s_event)
      `DZ_WALK_EVENT_START: begin
        if (s_virt && (HYP_EN == 0)) begin
          fault_next = `DZ_FAULT_ACCESS;
        end else if (!s1_paged && !g_paged) begin
          s1_present_next = 1'b1;
          s1_ppn_next = s_vpn[`DZ_PPN_W-1:0];
          s1_size_next = `DZ_SIZE_4K;
        end else if (!s1_paged) begin
          translate(bare_gpa, `DZ_WALK_PURPOSE_FINAL, g_sv48, g_sv57, fill_next);
        end else begin
          action_next = `DZ_WALK_ACTION_S1_START;
        end
      end

      `DZ_WALK_EVENT_TRANSLATE: begin
        translate(s_g_gpa, s_g_purpose, g_sv48, g_sv57, fill_next);
      end

      default: begin
        if (s_err) begin
          fault_next = `DZ_FAULT_ACCESS;
        end else if (!s_gstage) begin
          // Stage-1 PTE
          if (check_malformed) begin
            fault_next = `DZ_FAULT_PAGE;
          end else if (!check_leaf) begin
            s1wc_fill_next = 1'b1;
            s1_level_next  = s1_next_level;
            s1_addr_next   = s1_next_addr;
            s1_global_next = s_s1_global | s_pte[`DZ_PTE_G];
            if (g_paged) begin
              translate(s1_next_gpa, `DZ_WALK_PURPOSE_PTE, g_sv48, g_sv57, fill_next);
            end else begin
              action_next = `DZ_WALK_ACTION_READ;
              addr_next   = s1_next_addr;
            end
          end else begin
            s1_pte_next = s_pte;
            if (!check_permitted || (check_need_update && !s1_adue)) begin
              fault_next = `DZ_FAULT_PAGE;
              fill_next  = check_accessed && !g_paged;
            end else if (check_need_update) begin
              if (g_paged) begin
                translate(s1_leaf_gpa, `DZ_WALK_PURPOSE_UPDATE, g_sv48, g_sv57, fill_next);
              end else begin
                action_next = `DZ_WALK_ACTION_ATOMIC;
                addr_next   = s_s1_addr;
              end
            end else if (g_paged) begin
              translate(final_gpa, `DZ_WALK_PURPOSE_FINAL, g_sv48, g_sv57, fill_next);
            end else begin
              fill_next = 1'b1;
            end
          end
        end else begin
          // G-stage PTE
          if (check_malformed) begin
            guest_fault(s_g_gpa[`DZ_GPA_W-1:0], s_g_purpose, 1'b0);
          end else if (!check_leaf) begin
            gwc_fill_next = 1'b1;
            g_level_next = g_next_level;
            action_next = `DZ_WALK_ACTION_READ;
            gstage_next = 1'b1;
            addr_next = g_next_addr;
          end else if (!check_permitted || (check_need_update && !g_adue)) begin
            // Fill only where the entry's G-stage bits repeat the failure. They hold no U bit,
            // so a leaf with U clear would let a later access of another type hit.
            guest_fault(
                s_g_gpa[`DZ_GPA_W-1:0], s_g_purpose,
                (s_g_purpose == `DZ_WALK_PURPOSE_FINAL) && check_accessed && s_pte[`DZ_PTE_U]);
          end else if (check_need_update) begin
            action_next = `DZ_WALK_ACTION_ATOMIC;
            gstage_next = 1'b1;
            compare_next = s_pte;
            swap_next = check_updated;
          end else begin
            ntlb_fill_next = 1'b1;
            case (s_g_purpose)
              `DZ_WALK_PURPOSE_PTE: begin
                action_next = `DZ_WALK_ACTION_READ;
                addr_next   = host_addr;
              end
              `DZ_WALK_PURPOSE_UPDATE: begin
                action_next = `DZ_WALK_ACTION_ATOMIC;
                addr_next   = host_addr;
              end
              default: begin
                fill_next = 1'b1;
              end
            endcase
          end
        end
      end
    endcase
  end

  // Step result registers
  reg valid_reg;
  reg [1:0] index_reg;
  reg [`DZ_WALK_ACTION_W-1:0] action_reg;
  reg gstage_reg;
  reg [`DZ_PA_W-1:0] addr_reg;
  reg [`DZ_XLEN-1:0] compare_reg;
  reg [`DZ_XLEN-1:0] swap_reg;
  reg [`DZ_GPA_W-1:0] gpa_reg;
  reg [`DZ_WALK_PURPOSE_W-1:0] purpose_reg;
  reg [`DZ_LEVEL_W-1:0] s1_level_reg;
  reg [`DZ_XLEN-1:0] s1_pte_reg;
  reg [`DZ_PA_W-1:0] s1_addr_reg;
  reg s1_global_reg;
  reg [`DZ_LEVEL_W-1:0] g_level_reg;
  reg [`DZ_FAULT_W-1:0] fault_reg;
  reg [`DZ_GPA_W-1:0] fault_gpa_reg;
  reg implicit_reg;
  reg fill_reg;
  reg s1_present_reg;
  reg [`DZ_PPN_W-1:0] s1_ppn_reg;
  reg [`DZ_SIZE_W-1:0] s1_size_reg;
  reg [`DZ_PBMT_W-1:0] s1_pbmt_reg;
  reg [`DZ_PERM_W-1:0] s1_perm_reg;
  reg s1_leaf_global_reg;
  reg g_present_reg;
  reg [`DZ_PPN_W-1:0] g_ppn_reg;
  reg [`DZ_SIZE_W-1:0] g_size_reg;
  reg [`DZ_PBMT_W-1:0] g_pbmt_reg;
  reg [`DZ_GPERM_W-1:0] g_gperm_reg;
  reg s1wc_fill_reg;
  reg [`DZ_LEVEL_W-1:0] s1wc_level_reg;
  reg [`DZ_PPN_W:0] s1wc_data_reg;
  reg gwc_fill_reg;
  reg [`DZ_LEVEL_W-1:0] gwc_level_reg;
  reg [`DZ_PPN_W-1:0] gwc_data_reg;
  reg ntlb_fill_reg;
  reg [`DZ_VPN_W-1:0] vpn_reg;
  reg [S1_TAG_W-1:0] s1_tag_reg;
  reg [G_TAG_W-1:0] g_tag_reg;
  reg [`DZ_PPN_W-1:0] s1_root_reg;
  reg [`DZ_PPN_W-3:0] g_root_reg;
  reg s1_sv48_reg;
  reg s1_sv57_reg;
  reg g_sv48_reg;
  reg g_sv57_reg;
  reg g_paged_reg;
  reg [`DZ_ACC_W-1:0] access_reg;
  reg mxr_reg;
  reg nofill_reg;
  reg s1_leaf_reg;
  reg g_table_reg;
  reg g_leaf_reg;

  // Register step result
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      index_reg <= s_index;
      action_reg <= action_next;
      gstage_reg <= gstage_next;
      addr_reg <= addr_next;
      compare_reg <= compare_next;
      swap_reg <= swap_next;
      gpa_reg <= gpa_next;
      purpose_reg <= purpose_next;
      s1_level_reg <= s1_level_next;
      s1_pte_reg <= s1_pte_next;
      s1_addr_reg <= s1_addr_next;
      s1_global_reg <= s1_global_next;
      g_level_reg <= g_level_next;
      fault_reg <= fault_next;
      fault_gpa_reg <= fault_gpa_next;
      implicit_reg <= implicit_next;
      fill_reg <= fill_next;
      s1_present_reg <= s1_present_next;
      s1_ppn_reg <= s1_ppn_next;
      s1_size_reg <= s1_size_next;
      s1_pbmt_reg <= s1_leaf[`DZ_PTE_PBMT_HI:`DZ_PTE_PBMT_LO];
      s1_perm_reg <= {
        s1_leaf[`DZ_PTE_D],
        s1_leaf[`DZ_PTE_U],
        s1_leaf[`DZ_PTE_X],
        s1_leaf[`DZ_PTE_W],
        s1_leaf[`DZ_PTE_R]
      };
      s1_leaf_global_reg <= s_s1_global | s1_leaf[`DZ_PTE_G];
      g_present_reg <= g_paged;
      g_ppn_reg <= check_granule;
      g_size_reg <= check_size;
      g_pbmt_reg <= s_pte[`DZ_PTE_PBMT_HI:`DZ_PTE_PBMT_LO];
      g_gperm_reg <= {s_pte[`DZ_PTE_D], s_pte[`DZ_PTE_X], s_pte[`DZ_PTE_W], s_pte[`DZ_PTE_R]};
      s1wc_fill_reg <= s1wc_fill_next;
      s1wc_level_reg <= s_s1_level;
      s1wc_data_reg <= {s_s1_global | s_pte[`DZ_PTE_G], pte_ppn};
      gwc_fill_reg <= gwc_fill_next;
      gwc_level_reg <= s_g_level;
      gwc_data_reg <= pte_ppn;
      ntlb_fill_reg <= ntlb_fill_next;
      vpn_reg <= s_vpn;
      s1_tag_reg <= s1_tag;
      g_tag_reg <= g_tag;
      s1_root_reg <= s1_atp[`DZ_ATP_PPN_HI:`DZ_ATP_PPN_LO];
      g_root_reg <= g_root;
      s1_sv48_reg <= s1_sv48;
      s1_sv57_reg <= s1_sv57;
      g_sv48_reg <= g_sv48;
      g_sv57_reg <= g_sv57;
      g_paged_reg <= g_paged;
      access_reg <= s_access;
      mxr_reg <= mxr;
      nofill_reg <= s_nofill;
      s1_leaf_reg <= s1_event && pte_usable && check_leaf;
      g_table_reg <= g_event && pte_usable && !check_leaf;
      g_leaf_reg <= g_event && pte_usable && check_leaf;
    end
  end

  assign m_valid = valid_reg;
  assign m_index = index_reg;
  assign m_action = action_reg;
  assign m_gstage = gstage_reg;
  assign m_addr = addr_reg;
  assign m_compare = compare_reg;
  assign m_swap = swap_reg;
  assign m_gpa = gpa_reg;
  assign m_purpose = purpose_reg;
  assign m_s1_level = s1_level_reg;
  assign m_s1_pte = s1_pte_reg;
  assign m_s1_addr = s1_addr_reg;
  assign m_s1_global = s1_global_reg;
  assign m_g_level = g_level_reg;
  assign m_fault = fault_reg;
  assign m_fault_gpa = fault_gpa_reg;
  assign m_implicit = implicit_reg;
  assign m_fill = fill_reg;
  assign m_s1_present = s1_present_reg;
  assign m_s1_ppn = s1_ppn_reg;
  assign m_s1_size = s1_size_reg;
  assign m_s1_pbmt = s1_pbmt_reg;
  assign m_s1_perm = s1_perm_reg;
  assign m_s1_leaf_global = s1_leaf_global_reg;
  assign m_g_present = g_present_reg;
  assign m_g_ppn = g_ppn_reg;
  assign m_g_size = g_size_reg;
  assign m_g_pbmt = g_pbmt_reg;
  assign m_g_gperm = g_gperm_reg;
  assign m_s1wc_fill = s1wc_fill_reg;
  assign m_s1wc_level = s1wc_level_reg;
  assign m_s1wc_data = s1wc_data_reg;
  assign m_gwc_fill = gwc_fill_reg;
  assign m_gwc_level = gwc_level_reg;
  assign m_gwc_data = gwc_data_reg;
  assign m_ntlb_fill = ntlb_fill_reg;
  assign m_vpn = vpn_reg;
  assign m_s1_tag = s1_tag_reg;
  assign m_g_tag = g_tag_reg;
  assign m_s1_root = s1_root_reg;
  assign m_g_root = g_root_reg;
  assign m_s1_sv48 = s1_sv48_reg;
  assign m_s1_sv57 = s1_sv57_reg;
  assign m_g_sv48 = g_sv48_reg;
  assign m_g_sv57 = g_sv57_reg;
  assign m_g_paged = g_paged_reg;
  assign m_access = access_reg;
  assign m_mxr = mxr_reg;
  assign m_nofill = nofill_reg;
  assign m_s1_leaf = s1_leaf_reg;
  assign m_g_table = g_table_reg;
  assign m_g_leaf = g_leaf_reg;

endmodule
