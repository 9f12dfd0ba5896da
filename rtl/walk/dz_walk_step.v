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
    input wire                  s_valid,
    input wire [           1:0] s_index,
    input wire [           1:0] s_event,
    input wire [  `DZ_XLEN-1:0] s_pte,
    input wire                  s_err,
    input wire                  s_gstage,
    input wire [ `DZ_VPN_W-1:0] s_vpn,
    input wire [ `DZ_ACC_W-1:0] s_access,
    input wire [`DZ_PRIV_W-1:0] s_priv,
    input wire                  s_virt,
    input wire                  s_nofill,
    // hgatp bits 59:58 are reserved and its PPN bits 1:0 read as zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DZ_SNAP_W-1:0] s_snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           1:0] s_s1_level,
    input wire [  `DZ_XLEN-1:0] s_s1_pte,
    input wire [  `DZ_PA_W-1:0] s_s1_addr,
    input wire                  s_s1_global,
    input wire [           1:0] s_g_level,
    input wire [  `DZ_PA_W-1:0] s_g_gpa,
    input wire [           1:0] s_g_purpose,
    input wire [  `DZ_PA_W-1:0] s_addr,

    // Registered step result
    output reg                   m_valid,
    output reg [            1:0] m_index,
    output reg [            2:0] m_action,
    output reg                   m_gstage,
    output reg [   `DZ_PA_W-1:0] m_addr,
    output reg [   `DZ_XLEN-1:0] m_compare,
    output reg [   `DZ_XLEN-1:0] m_swap,
    output reg [   `DZ_PA_W-1:0] m_gpa,
    output reg [            1:0] m_purpose,
    output reg [            1:0] m_s1_level,
    output reg [   `DZ_XLEN-1:0] m_s1_pte,
    output reg [   `DZ_PA_W-1:0] m_s1_addr,
    output reg                   m_s1_global,
    output reg [            1:0] m_g_level,
    output reg [`DZ_FAULT_W-1:0] m_fault,
    output reg [  `DZ_GPA_W-1:0] m_fault_gpa,
    output reg                   m_implicit,
    output reg                   m_fill,
    output reg                   m_s1_present,
    output reg [  `DZ_PPN_W-1:0] m_s1_ppn,
    output reg [ `DZ_SIZE_W-1:0] m_s1_size,
    output reg [ `DZ_PBMT_W-1:0] m_s1_pbmt,
    output reg [ `DZ_PERM_W-1:0] m_s1_perm,
    output reg                   m_s1_leaf_global,
    output reg                   m_g_present,
    output reg [  `DZ_PPN_W-1:0] m_g_ppn,
    output reg [ `DZ_SIZE_W-1:0] m_g_size,
    output reg [ `DZ_PBMT_W-1:0] m_g_pbmt,
    output reg [`DZ_GPERM_W-1:0] m_g_gperm,
    output reg                   m_s1wc_fill,
    output reg [            1:0] m_s1wc_level,
    output reg [    `DZ_PPN_W:0] m_s1wc_data,
    output reg                   m_gwc_fill,
    output reg [            1:0] m_gwc_level,
    output reg [  `DZ_PPN_W-1:0] m_gwc_data,
    output reg                   m_ntlb_fill,
    output reg [  `DZ_VPN_W-1:0] m_vpn,
    output reg [   S1_TAG_W-1:0] m_s1_tag,
    output reg [    G_TAG_W-1:0] m_g_tag,
    output reg [  `DZ_PPN_W-1:0] m_s1_root,
    output reg [  `DZ_PPN_W-3:0] m_g_root,
    output reg                   m_s1_sv48,
    output reg                   m_g_sv48,
    output reg                   m_g_paged,
    output reg [  `DZ_ACC_W-1:0] m_access,
    output reg                   m_mxr,
    output reg                   m_nofill,
    output reg                   m_s1_leaf,
    output reg                   m_g_table,
    output reg                   m_g_leaf
);

  // Events, actions and G-stage purposes, shared with the walker
  localparam [1:0] EVENT_START = 2'd0;
  localparam [1:0] EVENT_PTE = 2'd1;
  localparam [1:0] EVENT_TRANSLATE = 2'd2;
  localparam [2:0] ACTION_READ = 3'd0;
  localparam [2:0] ACTION_ATOMIC = 3'd1;
  localparam [2:0] ACTION_DONE = 3'd2;
  localparam [2:0] ACTION_TRANSLATE = 3'd3;
  localparam [2:0] ACTION_S1_START = 3'd4;
  localparam [1:0] PURPOSE_PTE = 2'd0;
  localparam [1:0] PURPOSE_UPDATE = 2'd1;
  localparam [1:0] PURPOSE_FINAL = 2'd2;

  // Nine-bit table index of a page at a level
  function automatic [8:0] table_index;
    input [35:0] page;
    input [1:0] level;
    begin
      case (level)
        2'd1: table_index = page[17:9];
        2'd2: table_index = page[26:18];
        2'd3: table_index = page[35:27];
        default: table_index = page[8:0];
      endcase
    end
  endfunction

  function automatic [`DZ_SIZE_W-1:0] level_size;
    input [1:0] level;
    input napot;
    begin
      case (level)
        2'd1: level_size = `DZ_SIZE_2M;
        2'd2: level_size = `DZ_SIZE_1G;
        2'd3: level_size = `DZ_SIZE_512G;
        default: level_size = napot ? `DZ_SIZE_64K : `DZ_SIZE_4K;
      endcase
    end
  endfunction

  // Context fields
  wire [`DZ_XLEN-1:0] s1_atp = s_snapshot[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO];
  wire [`DZ_MODE_W-1:0] g_mode = s_snapshot[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO];
  wire [`DZ_VMID_W-1:0] vmid = s_snapshot[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO];

  // Take the 16 KiB-aligned G-stage root, whose two low PPN bits read as zero
  wire [`DZ_PPN_W-3:0] g_root = s_snapshot[`DZ_SNAP_G_ROOT_HI:`DZ_SNAP_G_ROOT_LO];
  wire [`DZ_MODE_W-1:0] s1_mode = s1_atp[`DZ_ATP_MODE_HI:`DZ_ATP_MODE_LO];
  wire s1_sv48 = (s1_mode == `DZ_MODE_SV48);
  wire s1_paged = (s1_mode == `DZ_MODE_SV39) || s1_sv48;
  wire g_sv48 = (g_mode == `DZ_MODE_SV48);
  wire g_paged = (HYP_EN != 0) && s_virt && ((g_mode == `DZ_MODE_SV39) || g_sv48);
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
  wire g_event = (s_event == EVENT_PTE) && s_gstage;
  wire s1_event = (s_event == EVENT_PTE) && !s_gstage;
  wire [35:0] gpn = s_g_gpa[47:`DZ_OFFSET_W];
  reg [`DZ_ACC_W-1:0] g_access;
  always @* begin
    case (s_g_purpose)
      PURPOSE_PTE: g_access = `DZ_ACC_LOAD;
      PURPOSE_UPDATE: g_access = `DZ_ACC_STORE;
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
      .page       (g_event ? gpn[26:0] : s_vpn[26:0]),
      .access     (g_event ? g_access : s_access),
      .user       (g_event || (s_priv == `DZ_PRIV_U)),
      .sum        (!g_event && s1_sum),
      .mxr        (g_event ? mxr : s1_mxr),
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
  wire [1:0] s1_next_level = s_s1_level - 2'd1;
  wire [1:0] g_next_level = s_g_level - 2'd1;
  wire [`DZ_PA_W-1:0] s1_next_addr = {pte_ppn, table_index(s_vpn[35:0], s1_next_level), 3'b000};
  wire [`DZ_PA_W-1:0] g_next_addr = {pte_ppn, table_index(gpn, g_next_level), 3'b000};
  wire [`DZ_PA_W-1:0] host_addr = {check_granule, s_g_gpa[`DZ_OFFSET_W-1:0]};
  wire [`DZ_PA_W-1:0] final_gpa = {check_granule, {`DZ_OFFSET_W{1'b0}}};
  wire [`DZ_PA_W-1:0] bare_gpa = {{(`DZ_PA_W - `DZ_GPA_W) {1'b0}}, s_vpn, {`DZ_OFFSET_W{1'b0}}};

  // Return 1 when a guest-physical address is beyond the G-stage mode
  function automatic gpa_out_of_range;
    input [`DZ_PA_W-1:41] gpa;
    input sv48;
    begin
      if (sv48) gpa_out_of_range = |gpa[`DZ_PA_W-1:50];
      else gpa_out_of_range = |gpa;
    end
  endfunction

  // Decide next action
  reg [2:0] action;
  reg gstage;
  reg [`DZ_PA_W-1:0] addr;
  reg [`DZ_XLEN-1:0] compare;
  reg [`DZ_XLEN-1:0] swap;
  reg [`DZ_PA_W-1:0] gpa;
  reg [1:0] purpose;
  reg [1:0] s1_level;
  reg [`DZ_XLEN-1:0] s1_pte;
  reg [`DZ_PA_W-1:0] s1_addr;
  reg s1_global;
  reg [1:0] g_level;
  reg [`DZ_FAULT_W-1:0] fault;
  reg [`DZ_GPA_W-1:0] fault_gpa;
  reg implicit;
  reg fill;
  reg s1_present;
  reg [`DZ_PPN_W-1:0] s1_ppn;
  reg [`DZ_SIZE_W-1:0] s1_size;
  reg s1wc_fill;
  reg gwc_fill;
  reg ntlb_fill;

  // Request a G-stage translation, or fault when the address is out of range
  task automatic translate;
    input [`DZ_PA_W-1:0] target;
    input [1:0] target_purpose;
    begin
      gpa = target;
      purpose = target_purpose;
      if (gpa_out_of_range(target[`DZ_PA_W-1:41], g_sv48)) begin
        action = ACTION_DONE;
        fault = `DZ_FAULT_GUEST;
        implicit = (target_purpose != PURPOSE_FINAL);
        fault_gpa = implicit ? target[`DZ_GPA_W-1:0] :
            {target[`DZ_GPA_W-1:`DZ_OFFSET_W], {`DZ_OFFSET_W{1'b0}}};
      end else begin
        action = ACTION_TRANSLATE;
      end
    end
  endtask

  // End the walk with a G-stage fault on the address being translated
  task automatic guest_fault;
    input fill_allowed;
    begin
      action = ACTION_DONE;
      fault = `DZ_FAULT_GUEST;
      implicit = (s_g_purpose != PURPOSE_FINAL);
      fault_gpa = implicit ? s_g_gpa[`DZ_GPA_W-1:0] :
          {s_g_gpa[`DZ_GPA_W-1:`DZ_OFFSET_W], {`DZ_OFFSET_W{1'b0}}};
      fill = fill_allowed;
    end
  endtask

  always @* begin
    action = ACTION_DONE;
    gstage = 1'b0;
    addr = s_addr;
    compare = s1_leaf;
    swap = s1_leaf_updated;
    gpa = s_g_gpa;
    purpose = s_g_purpose;
    s1_level = s_s1_level;
    s1_pte = s_s1_pte;
    s1_addr = s_s1_addr;
    s1_global = s_s1_global;
    g_level = s_g_level;
    fault = `DZ_FAULT_NONE;
    fault_gpa = {`DZ_GPA_W{1'b0}};
    implicit = 1'b0;
    fill = 1'b0;
    s1_present = s1_paged;
    s1_ppn = check_granule;
    s1_size = s1_event ? check_size : level_size(s_s1_level, s_s1_pte[`DZ_PTE_N]);
    s1wc_fill = 1'b0;
    gwc_fill = 1'b0;
    ntlb_fill = 1'b0;

    case (s_event)
      EVENT_START: begin
        if (s_virt && (HYP_EN == 0)) begin
          fault = `DZ_FAULT_ACCESS;
        end else if (!s1_paged && !g_paged) begin
          s1_present = 1'b1;
          s1_ppn = {{(`DZ_PPN_W - `DZ_VPN_W) {1'b0}}, s_vpn};
          s1_size = `DZ_SIZE_4K;
        end else if (!s1_paged) begin
          translate(bare_gpa, PURPOSE_FINAL);
        end else begin
          action = ACTION_S1_START;
        end
      end

      EVENT_TRANSLATE: begin
        translate(s_g_gpa, s_g_purpose);
      end

      default: begin
        if (s_err) begin
          fault = `DZ_FAULT_ACCESS;
        end else if (!s_gstage) begin
          // Stage-1 PTE
          if (check_malformed) begin
            fault = `DZ_FAULT_PAGE;
          end else if (!check_leaf) begin
            s1wc_fill = 1'b1;
            s1_level  = s1_next_level;
            s1_addr   = s1_next_addr;
            s1_global = s_s1_global | s_pte[`DZ_PTE_G];
            if (g_paged) begin
              translate(s1_next_addr, PURPOSE_PTE);
            end else begin
              action = ACTION_READ;
              addr   = s1_next_addr;
            end
          end else begin
            s1_pte = s_pte;
            if (!check_permitted || (check_need_update && !s1_adue)) begin
              fault = `DZ_FAULT_PAGE;
              fill  = check_accessed && !g_paged;
            end else if (check_need_update) begin
              if (g_paged) begin
                translate(s_s1_addr, PURPOSE_UPDATE);
              end else begin
                action = ACTION_ATOMIC;
                addr   = s_s1_addr;
              end
            end else if (g_paged) begin
              translate(final_gpa, PURPOSE_FINAL);
            end else begin
              fill = 1'b1;
            end
          end
        end else begin
          // G-stage PTE
          if (check_malformed) begin
            guest_fault(1'b0);
          end else if (!check_leaf) begin
            gwc_fill = 1'b1;
            g_level = g_next_level;
            action = ACTION_READ;
            gstage = 1'b1;
            addr = g_next_addr;
          end else if (!check_permitted || (check_need_update && !g_adue)) begin
            // Fill only where the entry's G-stage bits repeat the failure. They hold no U bit,
            // so a leaf with U clear would let a later access of another type hit.
            guest_fault((s_g_purpose == PURPOSE_FINAL) && check_accessed && s_pte[`DZ_PTE_U]);
          end else if (check_need_update) begin
            action = ACTION_ATOMIC;
            gstage = 1'b1;
            compare = s_pte;
            swap = check_updated;
          end else begin
            ntlb_fill = 1'b1;
            case (s_g_purpose)
              PURPOSE_PTE: begin
                action = ACTION_READ;
                addr   = host_addr;
              end
              PURPOSE_UPDATE: begin
                action = ACTION_ATOMIC;
                addr   = host_addr;
              end
              default: begin
                fill = 1'b1;
              end
            endcase
          end
        end
      end
    endcase
  end

  // Register step result
  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      m_index <= s_index;
      m_action <= action;
      m_gstage <= gstage;
      m_addr <= addr;
      m_compare <= compare;
      m_swap <= swap;
      m_gpa <= gpa;
      m_purpose <= purpose;
      m_s1_level <= s1_level;
      m_s1_pte <= s1_pte;
      m_s1_addr <= s1_addr;
      m_s1_global <= s1_global;
      m_g_level <= g_level;
      m_fault <= fault;
      m_fault_gpa <= fault_gpa;
      m_implicit <= implicit;
      m_fill <= fill;
      m_s1_present <= s1_present;
      m_s1_ppn <= s1_ppn;
      m_s1_size <= s1_size;
      m_s1_pbmt <= s1_leaf[`DZ_PTE_PBMT_HI:`DZ_PTE_PBMT_LO];
      m_s1_perm <= {
        s1_leaf[`DZ_PTE_D],
        s1_leaf[`DZ_PTE_U],
        s1_leaf[`DZ_PTE_X],
        s1_leaf[`DZ_PTE_W],
        s1_leaf[`DZ_PTE_R]
      };
      m_s1_leaf_global <= s_s1_global | s1_leaf[`DZ_PTE_G];
      m_g_present <= g_paged;
      m_g_ppn <= check_granule;
      m_g_size <= check_size;
      m_g_pbmt <= s_pte[`DZ_PTE_PBMT_HI:`DZ_PTE_PBMT_LO];
      m_g_gperm <= {s_pte[`DZ_PTE_D], s_pte[`DZ_PTE_X], s_pte[`DZ_PTE_W], s_pte[`DZ_PTE_R]};
      m_s1wc_fill <= s1wc_fill;
      m_s1wc_level <= s_s1_level;
      m_s1wc_data <= {s_s1_global | s_pte[`DZ_PTE_G], pte_ppn};
      m_gwc_fill <= gwc_fill;
      m_gwc_level <= s_g_level;
      m_gwc_data <= pte_ppn;
      m_ntlb_fill <= ntlb_fill;
      m_vpn <= s_vpn;
      m_s1_tag <= s1_tag;
      m_g_tag <= g_tag;
      m_s1_root <= s1_atp[`DZ_ATP_PPN_HI:`DZ_ATP_PPN_LO];
      m_g_root <= g_root;
      m_s1_sv48 <= s1_sv48;
      m_g_sv48 <= g_sv48;
      m_g_paged <= g_paged;
      m_access <= s_access;
      m_mxr <= mxr;
      m_nofill <= s_nofill;
      m_s1_leaf <= s1_event && pte_usable && check_leaf;
      m_g_table <= g_event && pte_usable && !check_leaf;
      m_g_leaf <= g_event && pte_usable && check_leaf;
    end
  end

endmodule
