// Walk context file

`include "dz_defs.vh"

module dz_walk_context #(
    parameter integer MSHR_W = 4,
    parameter integer ORDINAL_W = 5
) (
    input wire clk,
    input wire rst,

    // Walk start
    input wire                  start_fire,
    input wire [           1:0] start_index,
    input wire [    MSHR_W-1:0] start_mshr,
    input wire [ `DZ_VPN_W-1:0] start_vpn,
    input wire [ `DZ_ACC_W-1:0] start_access,
    input wire [`DZ_PRIV_W-1:0] start_priv,
    input wire                  start_virt,
    input wire [`DZ_SNAP_W-1:0] start_ctx,
    input wire                  start_nofill,

    // Phases
    output reg [3:0] idle,
    output reg [3:0] queued,
    output reg [3:0] reading,
    output reg [3:0] updating,
    output reg [3:0] finished,

    // Step entry and the context it reads
    input  wire                          step_select,
    input  wire [                   1:0] step_index,
    input  wire [                   1:0] step_pick,
    input  wire                          read_bypass,
    output wire [  `DZ_WALK_EVENT_W-1:0] pick_event,
    output wire [          `DZ_XLEN-1:0] pick_pte,
    output wire                          pick_err,
    output wire                          pick_gstage,
    output wire [         `DZ_VPN_W-1:0] pick_vpn,
    output wire [         `DZ_ACC_W-1:0] pick_access,
    output wire [        `DZ_PRIV_W-1:0] pick_priv,
    output wire                          pick_virt,
    output wire                          pick_nofill,
    output wire [        `DZ_SNAP_W-1:0] pick_snapshot,
    output wire [       `DZ_LEVEL_W-1:0] pick_s1_level,
    output wire [          `DZ_XLEN-1:0] pick_s1_pte,
    output wire [          `DZ_PA_W-1:0] pick_s1_addr,
    output wire                          pick_s1_global,
    output wire [       `DZ_LEVEL_W-1:0] pick_g_level,
    output wire [         `DZ_GPA_W-1:0] pick_g_gpa,
    output wire [`DZ_WALK_PURPOSE_W-1:0] pick_g_purpose,
    output wire [          `DZ_PA_W-1:0] pick_addr,

    // Step result
    input wire                          step_valid,
    input wire [                   1:0] step_ctx,
    input wire                          step_marked,
    input wire [ `DZ_WALK_ACTION_W-1:0] step_action,
    input wire                          step_gstage,
    input wire [          `DZ_PA_W-1:0] step_addr,
    input wire [          `DZ_XLEN-1:0] step_compare,
    input wire [          `DZ_XLEN-1:0] step_swap,
    input wire [         `DZ_GPA_W-1:0] step_gpa,
    input wire [`DZ_WALK_PURPOSE_W-1:0] step_purpose,
    input wire [       `DZ_LEVEL_W-1:0] step_s1_level,
    input wire [          `DZ_XLEN-1:0] step_s1_pte,
    input wire [          `DZ_PA_W-1:0] step_s1_addr,
    input wire                          step_s1_global,
    input wire [       `DZ_LEVEL_W-1:0] step_g_level,
    input wire [       `DZ_FAULT_W-1:0] step_fault,
    input wire [         `DZ_GPA_W-1:0] step_fault_gpa,
    input wire                          step_implicit,
    input wire                          step_fill,
    input wire                          step_nofill,
    input wire                          step_g_paged,
    input wire                          step_s1_leaf,

    // Walk cache results
    input wire [`DZ_LEVEL_W-1:0] start_level,
    input wire [   `DZ_PA_W-1:0] start_addr,
    input wire                   start_global,
    input wire                   ntlb_use,
    input wire [   `DZ_PA_W-1:0] ntlb_addr,
    input wire [`DZ_LEVEL_W-1:0] g_walk_level,
    input wire [   `DZ_PA_W-1:0] g_walk_addr,
    input wire [  `DZ_PPN_W-1:0] final_ppn,
    input wire [ `DZ_SIZE_W-1:0] final_size,
    input wire [ `DZ_PBMT_W-1:0] final_pbmt,
    input wire [ `DZ_PERM_W-1:0] final_perm,
    input wire [`DZ_GPERM_W-1:0] final_gperm,
    input wire                   final_global,
    input wire [ `DZ_SIZE_W-1:0] final_s1_size,

    // Reads and atomics issued
    input  wire                read_fire,
    input  wire [         1:0] read_index,
    output wire [`DZ_PA_W-1:0] read_addr,
    input  wire                atomic_fire,
    input  wire [         1:0] atomic_index,
    input  wire [         3:0] atomic_held,
    output wire [`DZ_PA_W-1:0] atomic_addr,
    output wire [`DZ_XLEN-1:0] atomic_compare,
    output wire [`DZ_XLEN-1:0] atomic_swap,

    // Read and atomic responses
    input  wire                    s_rdrsp_valid,
    input  wire [`DZ_AXI_ID_W-1:0] s_rdrsp_id,
    input  wire [    `DZ_XLEN-1:0] s_rdrsp_data,
    input  wire                    s_rdrsp_err,
    input  wire                    s_amorsp_valid,
    input  wire [`DZ_AXI_ID_W-1:0] s_amorsp_id,
    input  wire [    `DZ_XLEN-1:0] s_amorsp_data,
    input  wire                    s_amorsp_err,
    output wire                    atomic_lost,

    // Fence marks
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
    input  wire [       ORDINAL_W-1:0] mark_count,
    input  wire [       ORDINAL_W-1:0] settle_count,
    input  wire [                 3:0] gpa_hit,
    input  wire [                 3:0] gpa_cover,
    output reg  [                 3:0] mark_hit,
    output wire [                 3:0] marked,
    output reg                         settle_blocked,

    // Held completion
    input  wire                   done_fire,
    input  wire [            1:0] done_index,
    output wire [     MSHR_W-1:0] done_mshr,
    output wire [`DZ_FAULT_W-1:0] done_fault,
    output wire [  `DZ_GPA_W-1:0] done_gpa,
    output wire                   done_implicit,
    output wire                   done_fill,
    output wire [  `DZ_PPN_W-1:0] done_ppn,
    output wire [ `DZ_SIZE_W-1:0] done_size,
    output wire [ `DZ_PBMT_W-1:0] done_pbmt,
    output wire                   done_global,
    output wire [ `DZ_PERM_W-1:0] done_perm,
    output wire [`DZ_GPERM_W-1:0] done_gperm,
    output wire [ `DZ_SIZE_W-1:0] done_s1_size
);

  localparam integer CONTEXTS = 4;

  // Context phases
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_QUEUED = 3'd1;
  localparam [2:0] PHASE_STEP = 3'd2;
  localparam [2:0] PHASE_READ = 3'd3;
  localparam [2:0] PHASE_READ_WAIT = 3'd4;
  localparam [2:0] PHASE_ATOMIC = 3'd5;
  localparam [2:0] PHASE_ATOMIC_WAIT = 3'd6;
  localparam [2:0] PHASE_DONE = 3'd7;

  // The shared functions read only some of their inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;

  // Context state
  reg [2:0] phase_reg[0:CONTEXTS-1];
  reg [2:0] phase_next[0:CONTEXTS-1];
  reg [`DZ_WALK_EVENT_W-1:0] event_reg[0:CONTEXTS-1];
  reg [`DZ_WALK_EVENT_W-1:0] event_next[0:CONTEXTS-1];
  reg marked_reg[0:CONTEXTS-1];
  reg marked_next[0:CONTEXTS-1];
  reg covered_reg[0:CONTEXTS-1];
  reg covered_next[0:CONTEXTS-1];
  reg [ORDINAL_W-1:0] ordinal_reg[0:CONTEXTS-1];
  reg [ORDINAL_W-1:0] ordinal_next[0:CONTEXTS-1];
  reg s1_wait_reg[0:CONTEXTS-1];
  reg s1_wait_next[0:CONTEXTS-1];
  reg leaf_known_reg[0:CONTEXTS-1];
  reg leaf_known_next[0:CONTEXTS-1];
  reg leaf_hit_reg[0:CONTEXTS-1];
  reg leaf_hit_next[0:CONTEXTS-1];

  // Walk request
  reg [MSHR_W-1:0] mshr_reg[0:CONTEXTS-1];
  reg [`DZ_VPN_W-1:0] vpn_reg[0:CONTEXTS-1];
  reg [`DZ_ACC_W-1:0] access_reg[0:CONTEXTS-1];
  reg [`DZ_PRIV_W-1:0] priv_reg[0:CONTEXTS-1];
  reg virt_reg[0:CONTEXTS-1];
  reg nofill_reg[0:CONTEXTS-1];
  reg [`DZ_SNAP_W-1:0] snapshot_reg[0:CONTEXTS-1];

  // Walk position
  reg [`DZ_XLEN-1:0] pte_reg[0:CONTEXTS-1];
  reg [`DZ_XLEN-1:0] pte_next[0:CONTEXTS-1];
  reg err_reg[0:CONTEXTS-1];
  reg err_next[0:CONTEXTS-1];
  reg gstage_reg[0:CONTEXTS-1];
  reg gstage_next[0:CONTEXTS-1];
  reg [`DZ_LEVEL_W-1:0] s1_level_reg[0:CONTEXTS-1];
  reg [`DZ_LEVEL_W-1:0] s1_level_next[0:CONTEXTS-1];
  reg [`DZ_XLEN-1:0] s1_pte_reg[0:CONTEXTS-1];
  reg [`DZ_XLEN-1:0] s1_pte_next[0:CONTEXTS-1];
  reg [`DZ_PA_W-1:0] s1_addr_reg[0:CONTEXTS-1];
  reg [`DZ_PA_W-1:0] s1_addr_next[0:CONTEXTS-1];
  reg s1_global_reg[0:CONTEXTS-1];
  reg s1_global_next[0:CONTEXTS-1];
  reg [`DZ_LEVEL_W-1:0] g_level_reg[0:CONTEXTS-1];
  reg [`DZ_LEVEL_W-1:0] g_level_next[0:CONTEXTS-1];
  reg [`DZ_GPA_W-1:0] g_gpa_reg[0:CONTEXTS-1];
  reg [`DZ_GPA_W-1:0] g_gpa_next[0:CONTEXTS-1];
  reg [`DZ_WALK_PURPOSE_W-1:0] g_purpose_reg[0:CONTEXTS-1];
  reg [`DZ_WALK_PURPOSE_W-1:0] g_purpose_next[0:CONTEXTS-1];
  reg [`DZ_PA_W-1:0] addr_reg[0:CONTEXTS-1];
  reg [`DZ_PA_W-1:0] addr_next[0:CONTEXTS-1];
  reg [`DZ_XLEN-1:0] compare_reg[0:CONTEXTS-1];
  reg [`DZ_XLEN-1:0] compare_next[0:CONTEXTS-1];
  reg [`DZ_XLEN-1:0] swap_reg[0:CONTEXTS-1];
  reg [`DZ_XLEN-1:0] swap_next[0:CONTEXTS-1];

  // Phase flags
  // A marked walk issues no new atomic. One already presented stays until accepted, because a
  // request holds until its handshake.
  reg [CONTEXTS-1:0] atomic_busy;
  reg [CONTEXTS-1:0] atomic_dropped;
  always @* begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      idle[i] = (phase_reg[i] == PHASE_IDLE);
      queued[i] = (phase_reg[i] == PHASE_QUEUED);
      reading[i] = (phase_reg[i] == PHASE_READ);
      atomic_dropped[i] = (phase_reg[i] == PHASE_ATOMIC) && marked_reg[i] && !atomic_held[i];
      updating[i] = (phase_reg[i] == PHASE_ATOMIC) && !atomic_dropped[i];
      finished[i] = (phase_reg[i] == PHASE_DONE);
      atomic_busy[i] = (phase_reg[i] == PHASE_ATOMIC) || (phase_reg[i] == PHASE_ATOMIC_WAIT);
    end
  end

  // Read the context a step takes
  assign pick_event = event_reg[step_pick];
  assign pick_pte = pte_reg[step_pick];
  assign pick_err = err_reg[step_pick];
  assign pick_gstage = gstage_reg[step_pick];
  assign pick_vpn = vpn_reg[step_pick];
  assign pick_access = access_reg[step_pick];
  assign pick_priv = priv_reg[step_pick];
  assign pick_virt = virt_reg[step_pick];
  assign pick_nofill = nofill_reg[step_pick];
  assign pick_snapshot = snapshot_reg[step_pick];
  assign pick_s1_level = s1_level_reg[step_pick];
  assign pick_s1_pte = s1_pte_reg[step_pick];
  assign pick_s1_addr = s1_addr_reg[step_pick];
  assign pick_s1_global = s1_global_reg[step_pick];
  assign pick_g_level = g_level_reg[step_pick];
  assign pick_g_gpa = g_gpa_reg[step_pick];
  assign pick_g_purpose = g_purpose_reg[step_pick];
  assign pick_addr = addr_reg[step_pick];

  // Read the contexts that issue
  assign read_addr = addr_reg[read_index];
  assign atomic_addr = addr_reg[atomic_index];
  assign atomic_compare = compare_reg[atomic_index];
  assign atomic_swap = swap_reg[atomic_index];

  // Held results
  reg finish_valid;
  reg [`DZ_FAULT_W-1:0] finish_fault;
  reg finish_fill;
  wire [CONTEXTS-1:0] faulted;
  wire [CONTEXTS*`DZ_SIZE_W-1:0] held_size;
  wire [CONTEXTS*`DZ_SIZE_W-1:0] held_s1_size;

  dz_walk_result #(
      .CONTEXTS(CONTEXTS)
  ) u_result (
      .clk           (clk),
      .write_valid   (finish_valid),
      .write_index   (step_ctx),
      .write_fault   (finish_fault),
      .write_gpa     (step_fault_gpa),
      .write_implicit(step_implicit),
      .write_fill    (finish_fill),
      .write_ppn     (final_ppn),
      .write_size    (final_size),
      .write_pbmt    (final_pbmt),
      .write_global  (final_global),
      .write_perm    (final_perm),
      .write_gperm   (final_gperm),
      .write_s1_size (final_s1_size),
      .done_index    (done_index),
      .done_fault    (done_fault),
      .done_gpa      (done_gpa),
      .done_implicit (done_implicit),
      .done_fill     (done_fill),
      .done_ppn      (done_ppn),
      .done_size     (done_size),
      .done_pbmt     (done_pbmt),
      .done_global   (done_global),
      .done_perm     (done_perm),
      .done_gperm    (done_gperm),
      .done_s1_size  (done_s1_size),
      .faulted       (faulted),
      .held_size     (held_size),
      .held_s1_size  (held_s1_size)
  );

  // Compare each walk's page with the fence's two 16-page blocks
  // The page is the one the outstanding stage-1 read returns if it is a leaf, the leaf once it is
  // known, or the completed page.
  reg [`DZ_SIZE_W-1:0] page_size;
  reg [  CONTEXTS-1:0] page_hit;
  always @* begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      page_size = dz_level_size(s1_level_reg[i], 1'b0);
      if (phase_reg[i] == PHASE_DONE)
        page_size = virt_reg[i] ? held_s1_size[i*`DZ_SIZE_W+:`DZ_SIZE_W] :
            held_size[i*`DZ_SIZE_W+:`DZ_SIZE_W];
      page_hit[i] = dz_block_meets(vpn_reg[i], dz_block_span(page_size), s_mark_first, s_mark_last);
    end
  end

  // Match fence marks per context
  // An address SFENCE.VMA or HFENCE.VVMA orders leaf PTEs only, so it marks a walk by the stage-1
  // leaf it has read, and one that enters during a stage-1 read is held until the PTE is checked.
  // An address HFENCE.GVMA marks a walk by the guest-physical pages it has translated.
  reg [`DZ_ASID_W-1:0] context_asid;
  reg [`DZ_VMID_W-1:0] context_vmid;
  reg [`DZ_MODE_W-1:0] context_s1_mode;
  reg [`DZ_MODE_W-1:0] context_g_mode;
  reg context_s1_paged;
  reg context_g_paged;
  reg [CONTEXTS-1:0] space_hit;
  reg [CONTEXTS-1:0] leaf_rule;
  reg [CONTEXTS-1:0] fence_hit;
  reg [CONTEXTS-1:0] leaf_record;
  reg [CONTEXTS-1:0] leaf_return;
  reg [CONTEXTS-1:0] leaf_exact;
  reg [CONTEXTS-1:0] leaf_cover;
  reg [CONTEXTS-1:0] cover_hit;
  wire mark_gvma = (s_mark_type == `DZ_FENCE_HGVMA);
  wire step_final = step_s1_leaf || (step_fault != `DZ_FAULT_NONE);
  always @* begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      context_asid = snapshot_reg[i][`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO];
      context_vmid = snapshot_reg[i][`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO];
      context_s1_mode = snapshot_reg[i][`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_HI:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO];
      context_g_mode = snapshot_reg[i][`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO];
      context_s1_paged = (context_s1_mode == `DZ_MODE_SV39) ||
          (context_s1_mode == `DZ_MODE_SV48) || (context_s1_mode == `DZ_MODE_SV57);
      context_g_paged = virt_reg[i] && ((context_g_mode == `DZ_MODE_SV39) ||
          (context_g_mode == `DZ_MODE_SV48) || (context_g_mode == `DZ_MODE_SV57));
      space_hit[i] = s_mark_valid && !idle[i] && dz_fence_space(
        s_mark_type,
        s_mark_asid,
        s_mark_asid_all,
        s_mark_vmid,
        s_mark_vmid_all,
        virt_reg[i],
        1'b0,
        context_asid,
        context_vmid
      );

      // Mark a completed fault, or a walk with no stage-1 walk, by address space
      if (phase_reg[i] == PHASE_DONE) begin
        leaf_rule[i] = faulted[i] || page_hit[i];
      end else begin
        leaf_rule[i] = !context_s1_paged || (leaf_known_reg[i] && page_hit[i]);
      end
      fence_hit[i] = space_hit[i] &&
          (!s_mark_address || (mark_gvma ? (!context_g_paged || gpa_hit[i]) : leaf_rule[i]));

      // Hold an address fence that enters during a stage-1 read until the PTE is checked
      leaf_record[i] = space_hit[i] && s_mark_address && !mark_gvma && s1_wait_reg[i] &&
          page_hit[i];
      leaf_return[i] = step_valid && (step_ctx == i[1:0]) && s1_wait_reg[i] &&
          (leaf_hit_reg[i] || leaf_record[i]) && step_final;
      mark_hit[i] = fence_hit[i] || leaf_return[i];

      // Cover a walk with an atomic in flight by its known leaf at the leaf's size
      // A 4 KiB leaf is compared by page, every larger leaf by its blocks. The walk's own page
      // stands for its leaf.
      leaf_exact[i] = (s1_level_reg[i] == {`DZ_LEVEL_W{1'b0}}) && !s1_pte_reg[i][`DZ_PTE_N];
      leaf_cover[i] = leaf_exact[i] ?
          (((vpn_reg[i][`DZ_VPN_W-1:4] == s_mark_first) && s_mark_pages[{1'b0, vpn_reg[i][3:0]}]) ||
           ((vpn_reg[i][`DZ_VPN_W-1:4] == s_mark_last) && s_mark_pages[{1'b1, vpn_reg[i][3:0]}])) :
          page_hit[i];
      cover_hit[i] = fence_hit[i] && atomic_busy[i] && (!s_mark_address ||
          (mark_gvma ? (!context_g_paged || gpa_cover[i]) :
           (!context_s1_paged || (leaf_known_reg[i] && leaf_cover[i]))));
    end
  end

  genvar g;
  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : gen_marked
      assign marked[g] = marked_reg[g];
    end
  endgenerate

  // Read the held completion
  assign done_mshr = mshr_reg[done_index];

  // Settle fences in order once the atomics they cover have returned
  reg [ORDINAL_W-1:0] ordinal_distance;
  always @* begin
    settle_blocked = 1'b0;
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      ordinal_distance = settle_count - ordinal_reg[i];
      if (covered_reg[i] && atomic_busy[i] && !ordinal_distance[ORDINAL_W-1]) settle_blocked = 1'b1;
    end
  end

  // Start a stage-1 PTE read, which holds the address fences that enter until it is checked
  task automatic stage1_read;
    input [1:0] index;
    begin
      s1_wait_next[index] = 1'b1;
      leaf_known_next[index] = 1'b0;
    end
  endtask

  // Record a completion in its context
  task automatic finish;
    input [1:0] index;
    input [`DZ_FAULT_W-1:0] fault;
    input fill;
    input nofill;
    begin
      phase_next[index] = PHASE_DONE;
      finish_valid = 1'b1;
      finish_fault = fault;
      finish_fill = fill && !nofill;
    end
  endtask

  // Capture atomic outcome: a lost compare is checked again as a fresh PTE
  assign atomic_lost = s_amorsp_valid && !s_amorsp_err && (s_amorsp_data != compare_reg[s_amorsp_id]);

  // Next context state
  always @* begin
    finish_valid = 1'b0;
    finish_fault = `DZ_FAULT_NONE;
    finish_fill  = 1'b0;
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      phase_next[i] = phase_reg[i];
      event_next[i] = event_reg[i];
      marked_next[i] = marked_reg[i];
      covered_next[i] = covered_reg[i];
      ordinal_next[i] = ordinal_reg[i];
      s1_wait_next[i] = s1_wait_reg[i];
      leaf_known_next[i] = leaf_known_reg[i];
      leaf_hit_next[i] = leaf_hit_reg[i];
      pte_next[i] = pte_reg[i];
      err_next[i] = err_reg[i];
      gstage_next[i] = gstage_reg[i];
      s1_level_next[i] = s1_level_reg[i];
      s1_pte_next[i] = s1_pte_reg[i];
      s1_addr_next[i] = s1_addr_reg[i];
      s1_global_next[i] = s1_global_reg[i];
      g_level_next[i] = g_level_reg[i];
      g_gpa_next[i] = g_gpa_reg[i];
      g_purpose_next[i] = g_purpose_reg[i];
      addr_next[i] = addr_reg[i];
      compare_next[i] = compare_reg[i];
      swap_next[i] = swap_reg[i];

      // Accept a new walk
      if (start_fire && (start_index == i[1:0])) begin
        phase_next[i] = PHASE_QUEUED;
        event_next[i] = `DZ_WALK_EVENT_START;
        marked_next[i] = 1'b0;
        covered_next[i] = 1'b0;
        s1_wait_next[i] = 1'b0;
        leaf_known_next[i] = 1'b0;
        leaf_hit_next[i] = 1'b0;
        s1_global_next[i] = 1'b0;
      end

      // Enter step stage
      if (step_select && (step_index == i[1:0])) phase_next[i] = PHASE_STEP;

      // Apply step result
      if (step_valid && (step_ctx == i[1:0])) begin
        s1_level_next[i] = step_s1_level;
        s1_pte_next[i] = step_s1_pte;
        s1_addr_next[i] = step_s1_addr;
        s1_global_next[i] = step_s1_global;
        g_level_next[i] = step_g_level;
        s1_wait_next[i] = 1'b0;
        leaf_hit_next[i] = 1'b0;
        if (step_s1_leaf) leaf_known_next[i] = 1'b1;
        if (step_marked) begin
          finish(i[1:0], step_fault, 1'b0, step_nofill);
        end else begin
          case (step_action)
            `DZ_WALK_ACTION_READ: begin
              phase_next[i]  = PHASE_READ;
              gstage_next[i] = step_gstage;
              addr_next[i]   = step_addr;
              if (!step_gstage) stage1_read(i[1:0]);
            end
            `DZ_WALK_ACTION_ATOMIC: begin
              phase_next[i] = PHASE_ATOMIC;
              gstage_next[i] = step_gstage;
              addr_next[i] = step_addr;
              compare_next[i] = step_compare;
              swap_next[i] = step_swap;
            end
            `DZ_WALK_ACTION_S1_START: begin
              s1_level_next[i]  = start_level;
              s1_addr_next[i]   = start_addr;
              s1_global_next[i] = start_global;
              if (step_g_paged) begin
                phase_next[i] = PHASE_QUEUED;
                event_next[i] = `DZ_WALK_EVENT_TRANSLATE;
                g_gpa_next[i] = {{(`DZ_GPA_W - `DZ_PA_W) {1'b0}}, start_addr};
                g_purpose_next[i] = `DZ_WALK_PURPOSE_PTE;
              end else begin
                phase_next[i]  = PHASE_READ;
                gstage_next[i] = 1'b0;
                addr_next[i]   = start_addr;
                stage1_read(i[1:0]);
              end
            end
            `DZ_WALK_ACTION_TRANSLATE: begin
              g_gpa_next[i] = step_gpa;
              g_purpose_next[i] = step_purpose;
              if (ntlb_use) begin
                gstage_next[i] = 1'b0;
                addr_next[i]   = ntlb_addr;
                if (step_purpose == `DZ_WALK_PURPOSE_PTE) begin
                  phase_next[i] = PHASE_READ;
                  stage1_read(i[1:0]);
                end else if (step_purpose == `DZ_WALK_PURPOSE_UPDATE) begin
                  phase_next[i] = PHASE_ATOMIC;
                  compare_next[i] = step_compare;
                  swap_next[i] = step_swap;
                end else begin
                  finish(i[1:0], `DZ_FAULT_NONE, 1'b1, step_nofill);
                end
              end else begin
                phase_next[i] = PHASE_READ;
                gstage_next[i] = 1'b1;
                g_level_next[i] = g_walk_level;
                addr_next[i] = g_walk_addr;
              end
            end
            default: begin
              finish(i[1:0], step_fault, step_fill, step_nofill);
            end
          endcase
        end
      end

      // Issue read or atomic
      if (read_fire && (read_index == i[1:0])) phase_next[i] = PHASE_READ_WAIT;
      if (atomic_fire && (atomic_index == i[1:0])) phase_next[i] = PHASE_ATOMIC_WAIT;

      // Restart a marked walk whose atomic was never presented
      if (atomic_dropped[i]) phase_next[i] = PHASE_QUEUED;

      // Capture PTE data
      if (s_rdrsp_valid && (s_rdrsp_id == i[1:0])) begin
        phase_next[i] = read_bypass ? PHASE_STEP : PHASE_QUEUED;
        event_next[i] = `DZ_WALK_EVENT_PTE;
        pte_next[i]   = s_rdrsp_data;
        err_next[i]   = s_rdrsp_err;
      end
      if (s_amorsp_valid && (s_amorsp_id == i[1:0])) begin
        phase_next[i] = PHASE_QUEUED;
        event_next[i] = `DZ_WALK_EVENT_PTE;
        pte_next[i]   = (s_amorsp_err || atomic_lost) ? s_amorsp_data : swap_reg[i];
        err_next[i]   = s_amorsp_err;
      end

      // Hold the first address fence that enters during a stage-1 read
      if (leaf_record[i] && !leaf_hit_reg[i] && !(step_valid && (step_ctx == i[1:0]))) begin
        leaf_hit_next[i] = 1'b1;
      end

      // Record the first fence that marks the walk, and the first that covers its atomic
      if (mark_hit[i]) marked_next[i] = 1'b1;
      if (cover_hit[i] && !covered_reg[i]) begin
        covered_next[i] = 1'b1;
        ordinal_next[i] = mark_count;
      end

      // Release completion
      if (done_fire && (done_index == i[1:0])) begin
        phase_next[i]   = PHASE_IDLE;
        marked_next[i]  = 1'b0;
        covered_next[i] = 1'b0;
      end
    end
  end

  // Capture the walk request, which holds until the walk is released
  always @(posedge clk) begin
    if (start_fire) begin
      mshr_reg[start_index] <= start_mshr;
      vpn_reg[start_index] <= start_vpn;
      access_reg[start_index] <= start_access;
      priv_reg[start_index] <= start_priv;
      virt_reg[start_index] <= start_virt;
      nofill_reg[start_index] <= start_nofill;
      snapshot_reg[start_index] <= start_ctx;
    end
  end

  // Registers
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        phase_reg[i] <= PHASE_IDLE;
        event_reg[i] <= `DZ_WALK_EVENT_START;
        marked_reg[i] <= 1'b0;
        covered_reg[i] <= 1'b0;
        s1_wait_reg[i] <= 1'b0;
        leaf_known_reg[i] <= 1'b0;
        leaf_hit_reg[i] <= 1'b0;
      end
    end else begin
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        phase_reg[i] <= phase_next[i];
        event_reg[i] <= event_next[i];
        marked_reg[i] <= marked_next[i];
        covered_reg[i] <= covered_next[i];
        s1_wait_reg[i] <= s1_wait_next[i];
        leaf_known_reg[i] <= leaf_known_next[i];
        leaf_hit_reg[i] <= leaf_hit_next[i];
      end
    end
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      ordinal_reg[i] <= ordinal_next[i];
      pte_reg[i] <= pte_next[i];
      err_reg[i] <= err_next[i];
      gstage_reg[i] <= gstage_next[i];
      s1_level_reg[i] <= s1_level_next[i];
      s1_pte_reg[i] <= s1_pte_next[i];
      s1_addr_reg[i] <= s1_addr_next[i];
      s1_global_reg[i] <= s1_global_next[i];
      g_level_reg[i] <= g_level_next[i];
      g_gpa_reg[i] <= g_gpa_next[i];
      g_purpose_reg[i] <= g_purpose_next[i];
      addr_reg[i] <= addr_next[i];
      compare_reg[i] <= compare_next[i];
      swap_reg[i] <= swap_next[i];
    end
  end

endmodule
