// L1 TLB miss slots

`include "dz_defs.vh"

module dz_l1_slots #(
    parameter integer TAG_W = 6,
    parameter integer NUM_SLICES = 4,
    parameter integer SVNAPOT_EN = 1,
    parameter integer STARVE_LIMIT = 8
) (
    input wire clk,
    input wire rst,

    // Accepted request and its lookup result
    input wire                  req_accept,
    input wire                  req_lookup,
    input wire                  lookup_hit,
    input wire [ `DZ_GPA_W-1:0] req_va,
    input wire [ `DZ_ACC_W-1:0] req_access,
    input wire [`DZ_PRIV_W-1:0] req_priv,
    input wire                  req_virt,
    input wire [     TAG_W-1:0] req_tag,
    input wire [`DZ_SNAP_W-1:0] req_snapshot,

    // Current address translation registers, by V
    input wire [`DZ_SNAP_ATP_W-1:0] current_atp_v0,
    input wire [`DZ_SNAP_ATP_W-1:0] current_atp_v1,

    // Ready state
    output wire hold_full,
    output wire any_returned,

    // Returned miss answered this cycle
    output wire                   answer_valid,
    output wire [      TAG_W-1:0] answer_tag,
    output wire [`DZ_FAULT_W-1:0] answer_fault,
    output wire [  `DZ_PPN_W-1:0] answer_ppn,
    output wire [ `DZ_SIZE_W-1:0] answer_size,
    output wire [ `DZ_PBMT_W-1:0] answer_pbmt,
    output wire [  `DZ_GPA_W-1:0] answer_gpa,
    output wire                   answer_implicit,

    // Fill of the answered miss
    output wire                   fill_valid,
    output wire [  `DZ_VPN_W-1:0] fill_vpn,
    output wire [ `DZ_SIZE_W-1:0] fill_size,
    output wire                   fill_virt,
    output wire [ `DZ_ASID_W-1:0] fill_asid,
    output wire [ `DZ_VMID_W-1:0] fill_vmid,
    output wire                   fill_s1bare,
    output wire                   fill_global,
    output wire [  `DZ_PPN_W-1:0] fill_ppn,
    output wire [ `DZ_PBMT_W-1:0] fill_pbmt,
    output wire [ `DZ_PERM_W-1:0] fill_perm,
    output wire [`DZ_GPERM_W-1:0] fill_gperm,
    output wire [ `DZ_SIZE_W-1:0] fill_s1_size,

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
    input wire [NUM_SLICES*`DZ_EPOCH_W-1:0] s_ret_epoch,

    // Phase-2 fence applied this cycle, with the blocks the array compares
    input  wire                        fence_valid,
    input  wire [`DZ_FENCE_TYPE_W-1:0] fence_type,
    input  wire [       `DZ_VPN_W-1:0] fence_first_base,
    input  wire                        fence_two_blocks,
    input  wire                        fence_every_page,
    input  wire [      `DZ_ASID_W-1:0] fence_asid,
    input  wire                        fence_asid_all,
    input  wire [      `DZ_VMID_W-1:0] fence_vmid,
    input  wire                        fence_vmid_all,
    output wire                        fence_starve
);

  localparam integer NUM_SLOTS = 1 << `DZ_SLOT_W;
  localparam integer COUNT_W = $clog2(STARVE_LIMIT + 1);
  localparam integer VA_KEEP_W = `DZ_GPA_W;
  localparam integer SLICE_CODES = 1 << `DZ_SLICE_W;

  // Lag of a recorded fence index behind the fence count
  // The sequencer holds at most eight fences, so a slice is at most eight fences ahead of the L1s.
  // Holding the recorded index at most seven behind keeps every compared difference below half the
  // epoch range.
  localparam integer STREAM_MAX = 8;
  localparam integer NEED_LAG = (1 << (`DZ_EPOCH_W - 1)) - 1 - STREAM_MAX;
  localparam [`DZ_EPOCH_W-1:0] EPOCH_TOP = 1 << (`DZ_EPOCH_W - 1);

  // Page classes an answer is judged in
  // A fence that overlaps a page of one class overlaps the larger page of every class above it,
  // so each class keeps the index of the last fence that overlapped it. The address-space class
  // takes faults, whose page is not known, and every fence of the slot's address space.
  localparam integer PAGE_SIZES = 4;
  localparam integer CLASSES = PAGE_SIZES + 1;
  localparam integer CLASS_W = 3;
  localparam [CLASS_W-1:0] CLASS_BLOCK = 3'd0;
  localparam [CLASS_W-1:0] CLASS_2M = 3'd1;
  localparam [CLASS_W-1:0] CLASS_1G = 3'd2;
  localparam [CLASS_W-1:0] CLASS_512G = 3'd3;
  localparam [CLASS_W-1:0] CLASS_SPACE = 3'd4;
  localparam integer NEEDS_W = CLASSES * `DZ_EPOCH_W;
  localparam integer PAGE_NEED_W = PAGE_SIZES * `DZ_EPOCH_W;

  // The shared helpers read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Epoch at or after another, compared modulo the epoch width
  function automatic epoch_at_or_after;
    input [`DZ_EPOCH_W-1:0] epoch;
    input [`DZ_EPOCH_W-1:0] need;
    begin
      epoch_at_or_after = ((epoch - need) & EPOCH_TOP) == {`DZ_EPOCH_W{1'b0}};
    end
  endfunction

  // Class of an answer, by the page a fence compares
  function automatic [CLASS_W-1:0] class_of;
    input [`DZ_FAULT_W-1:0] fault;
    input [`DZ_SIZE_W-1:0] size;
    begin
      if (fault != `DZ_FAULT_NONE) begin
        class_of = CLASS_SPACE;
      end else begin
        case (size)
          `DZ_SIZE_4K, `DZ_SIZE_64K: class_of = CLASS_BLOCK;
          `DZ_SIZE_2M: class_of = CLASS_2M;
          `DZ_SIZE_1G: class_of = CLASS_1G;
          `DZ_SIZE_512G: class_of = CLASS_512G;
          default: class_of = CLASS_SPACE;
        endcase
      end
    end
  endfunction

  // VPN bits inside the page of a class, at least a 16-page block, the unit of the fence range
  function automatic [`DZ_VPN_W-1:0] class_offset;
    input [CLASS_W-1:0] page_class;
    begin
      case (page_class)
        CLASS_2M: class_offset = 38'h000_0000_01FF;
        CLASS_1G: class_offset = 38'h000_0003_FFFF;
        CLASS_512G: class_offset = 38'h000_07FF_FFFF;
        default: class_offset = 38'h000_0000_000F;
      endcase
    end
  endfunction

  // Fence blocks overlap the page of a class that holds a VPN
  // The second block reaches the page only when the first one is the last block of the page just
  // below it. That page's base comes from the slot's registered address, so no adder sits between
  // the fence descriptor and the compare.
  function automatic fence_reaches;
    input [`DZ_VPN_W-1:0] vpn;
    input [`DZ_VPN_W-1:0] below;
    input [`DZ_VPN_W-1:0] first;
    input two_blocks;
    input [CLASS_W-1:0] page_class;
    reg [`DZ_VPN_W-1:0] offset;
    begin
      offset = class_offset(page_class);
      fence_reaches = (((vpn ^ first) & ~offset) == {`DZ_VPN_W{1'b0}}) ||
          (two_blocks && (((below ^ first) & ~offset) == {`DZ_VPN_W{1'b0}}) &&
           ((first & offset) == (offset & ~38'hF)));
    end
  endfunction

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

  // Request word
  wire [`DZ_SLICE_W-1:0] req_slice;
  wire [      REQ_W-1:0] req_word;

  // Lookup of the last accepted request, resolved in this cycle
  reg                    pend_miss_reg;
  reg                    pend_hold_reg;
  reg  [ `DZ_SLOT_W-1:0] pend_slot_reg;
  reg  [  NUM_SLOTS-1:0] pend_claim;

  // Miss slots
  reg  [            1:0] slot_state_reg    [ 0:NUM_SLOTS-1];
  reg  [            1:0] slot_state        [ 0:NUM_SLOTS-1];
  reg  [            1:0] slot_state_next   [ 0:NUM_SLOTS-1];
  reg  [    COUNT_W-1:0] slot_count_reg    [ 0:NUM_SLOTS-1];
  reg  [    COUNT_W-1:0] slot_count_next   [ 0:NUM_SLOTS-1];
  reg  [  NUM_SLOTS-1:0] slot_fenced_reg;
  reg  [  NUM_SLOTS-1:0] slot_fenced_next;
  reg  [`DZ_EPOCH_W-1:0] slot_need_reg     [ 0:NUM_SLOTS-1];
  reg  [`DZ_EPOCH_W-1:0] slot_need_next    [ 0:NUM_SLOTS-1];
  reg  [ PAGE_SIZES-1:0] page_fenced_reg   [ 0:NUM_SLOTS-1];
  reg  [ PAGE_SIZES-1:0] page_fenced_next  [ 0:NUM_SLOTS-1];
  reg  [PAGE_NEED_W-1:0] page_need_reg     [ 0:NUM_SLOTS-1];
  reg  [PAGE_NEED_W-1:0] page_need_next    [ 0:NUM_SLOTS-1];
  reg  [    CLASSES-1:0] fenced            [ 0:NUM_SLOTS-1];
  reg  [    CLASSES-1:0] fenced_next       [ 0:NUM_SLOTS-1];
  reg  [    NEEDS_W-1:0] class_need        [ 0:NUM_SLOTS-1];
  reg  [    NEEDS_W-1:0] class_need_next   [ 0:NUM_SLOTS-1];
  reg  [    CLASSES-1:0] class_lagging     [ 0:NUM_SLOTS-1];
  reg  [    CLASSES-1:0] class_overlap     [ 0:NUM_SLOTS-1];
  reg  [  `DZ_VPN_W-1:0] page_below        [ 0:NUM_SLOTS-1] [0:PAGE_SIZES-1];
  reg  [    CLASS_W-1:0] arrival_class     [ 0:NUM_SLOTS-1];
  reg  [    CLASS_W-1:0] held_class        [ 0:NUM_SLOTS-1];
  reg  [`DZ_EPOCH_W-1:0] slot_epoch_reg    [ 0:NUM_SLOTS-1];
  reg  [  NUM_SLOTS-1:0] slot_nofill_reg;
  reg  [  NUM_SLOTS-1:0] slot_nofill_next;
  reg  [      REQ_W-1:0] slot_req_reg      [ 0:NUM_SLOTS-1];
  reg  [      RET_W-1:0] slot_ret_reg      [ 0:NUM_SLOTS-1];
  reg  [  NUM_SLOTS-1:0] slot_free;
  reg  [  NUM_SLOTS-1:0] slot_returned;
  reg  [  NUM_SLOTS-1:0] slot_stale;
  reg  [  NUM_SLOTS-1:0] slot_sendable;
  reg  [  NUM_SLOTS-1:0] slot_covered;
  reg  [  NUM_SLOTS-1:0] arrival_fresh;
  reg  [  NUM_SLOTS-1:0] held_covered;
  reg  [  NUM_SLOTS-1:0] held_fresh;

  // Holding register
  reg                    hold_valid_reg;
  reg                    hold_valid_next;
  wire                   hold_valid;
  reg  [      REQ_W-1:0] hold_req_reg;

  // Returns by slot
  reg  [      RET_W-1:0] ret_word          [0:NUM_SLICES-1];
  reg  [  NUM_SLOTS-1:0] ret_arrive;
  reg  [      RET_W-1:0] ret_slot_word     [ 0:NUM_SLOTS-1];
  reg  [`DZ_EPOCH_W-1:0] ret_slot_epoch    [ 0:NUM_SLOTS-1];

  // Slot selection
  wire                   alloc_valid;
  reg                    any_free;
  reg  [ `DZ_SLOT_W-1:0] free_slot;
  wire [      REQ_W-1:0] alloc_req;
  reg  [SLICE_CODES-1:0] credit_free;
  reg                    send_valid;
  reg  [ `DZ_SLOT_W-1:0] send_slot;
  reg  [ `DZ_SLOT_W-1:0] send_index;
  reg  [ `DZ_SLOT_W-1:0] send_pointer_reg;
  reg  [ `DZ_SLOT_W-1:0] send_pointer_next;
  reg                    pick_valid;
  reg  [ `DZ_SLOT_W-1:0] answer_slot;

  // Answered slot
  wire [      REQ_W-1:0] answer_req;
  wire [      RET_W-1:0] answer_ret;
  wire                   answer_ok;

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

  // Starvation flag
  reg  [  NUM_SLOTS-1:0] slot_restart;
  reg                    starve_reg;
  reg                    starve_next;

  // Pick the slice by the hash of the 4 KiB VPN, then pack the request
  assign req_slice = dz_slice_of(req_va[`DZ_GPA_W-1:`DZ_OFFSET_W], NUM_SLICES);
  assign req_word  = {req_va, req_access, req_priv, req_virt, req_tag, req_snapshot, req_slice};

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
      ret_slot_epoch[k] = {`DZ_EPOCH_W{1'b0}};
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (s_ret_valid[s] && (s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W] == k[`DZ_SLOT_W-1:0])) begin
          ret_arrive[k] = 1'b1;
          ret_slot_word[k] = ret_slot_word[k] | ret_word[s];
          ret_slot_epoch[k] = ret_slot_epoch[k] | s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W];
        end
      end
    end
  end

  // Resolve the last lookup into the slot states
  // A request takes its slot or the holding register when it is accepted, and its lookup result
  // is applied one cycle later from a register. Until then the claimed slot reads as waiting, so
  // the hit never reaches the slot state logic in the cycle of the lookup.
  always @* begin : resolve_pending
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      pend_claim[k] = pend_miss_reg && !pend_hold_reg && (pend_slot_reg == k[`DZ_SLOT_W-1:0]);
      slot_state[k] = pend_claim[k] ? SLOT_WAIT : slot_state_reg[k];
    end
  end

  assign hold_valid = hold_valid_reg || (pend_miss_reg && pend_hold_reg);

  // Summarize slot states
  always @* begin : summarize_slots
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_free[k] = slot_state[k] == SLOT_FREE;
      slot_returned[k] = slot_state[k] == SLOT_RETURNED;
      slot_stale[k] = slot_req_reg[k][REQ_SNAP_LO+:`DZ_SNAP_ATP_W] !=
          (slot_req_reg[k][REQ_VIRT] ? current_atp_v1 : current_atp_v0);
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

  // Move the held miss into a free slot
  // Ready is low while the holding register is full, so no new request competes for the slot.
  assign alloc_valid = any_free && hold_valid;

  always @* begin
    hold_valid_next = hold_valid;
    if (alloc_valid) begin
      hold_valid_next = 1'b0;
    end
  end

  assign alloc_req = hold_valid ? hold_req_reg : req_word;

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
      slot_sendable[k] = (slot_state[k] == SLOT_WAIT) &&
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

  // Pick a returned slot to answer, never in a fence cycle, because the fence may restart it
  always @* begin : pick_answer
    integer k;
    pick_valid  = 1'b0;
    answer_slot = {`DZ_SLOT_W{1'b0}};
    for (k = NUM_SLOTS - 1; k >= 0; k = k - 1) begin
      if (slot_returned[k]) begin
        pick_valid  = !fence_valid;
        answer_slot = k[`DZ_SLOT_W-1:0];
      end
    end
  end

  assign answer_valid = pick_valid;

  // Unpack the answered slot
  assign answer_req = slot_req_reg[answer_slot];
  assign answer_ret = slot_ret_reg[answer_slot];
  assign answer_tag = answer_req[REQ_TAG_LO+:TAG_W];
  assign answer_fault = answer_ret[RET_FAULT_LO+:`DZ_FAULT_W];
  assign answer_ok = answer_fault == `DZ_FAULT_NONE;
  assign answer_ppn = answer_ok ? answer_ret[RET_PPN_LO+:`DZ_PPN_W] : {`DZ_PPN_W{1'b0}};
  assign answer_size = answer_ok ? answer_ret[RET_SIZE_LO+:`DZ_SIZE_W] : `DZ_SIZE_4K;
  assign answer_pbmt = answer_ok ? answer_ret[RET_PBMT_LO+:`DZ_PBMT_W] : `DZ_PBMT_PMA;
  assign answer_implicit = (answer_fault == `DZ_FAULT_GUEST) && answer_ret[RET_IMPLICIT];

  // Complete the guest-physical address of an explicit access with its offset
  assign answer_gpa = (answer_fault != `DZ_FAULT_GUEST) ? {`DZ_GPA_W{1'b0}} :
      answer_ret[RET_IMPLICIT] ? answer_ret[RET_GPA_LO+:`DZ_GPA_W] : {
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

  // Unpack the fill
  assign fill_vpn = answer_req[REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W];
  assign fill_virt = answer_req[REQ_VIRT];
  assign fill_asid = answer_req[REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
  assign fill_vmid = answer_req[REQ_SNAP_LO+`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W];
  assign fill_s1bare = fill_virt &&
      (answer_req[REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_BARE);
  assign fill_global = answer_ret[RET_GLOBAL];
  assign fill_ppn = answer_ret[RET_PPN_LO+:`DZ_PPN_W];
  assign fill_pbmt = answer_ret[RET_PBMT_LO+:`DZ_PBMT_W];
  assign fill_perm = answer_ret[RET_PERM_LO+:`DZ_PERM_W];
  assign fill_gperm = answer_ret[RET_GPERM_LO+:`DZ_GPERM_W];
  assign fill_s1_size = answer_ret[RET_S1_SIZE_LO+:`DZ_SIZE_W];

  // Find the slots whose address space the fence covers
  always @* begin : cover_slots
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_covered[k] = fence_valid && dz_fence_space(
        fence_type,
        fence_asid,
        fence_asid_all,
        fence_vmid,
        fence_vmid_all,
        slot_req_reg[k][REQ_VIRT],
        1'b0,
        slot_req_reg[k][REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W],
        slot_req_reg[k][REQ_SNAP_LO+`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W]
      );
    end
  end

  // Find the base of the page below each slot's page, in every class
  always @* begin : find_pages_below
    integer k;
    integer c;
    reg [`DZ_VPN_W-1:0] vpn;
    reg [`DZ_VPN_W-1:0] offset;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      vpn = slot_req_reg[k][REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W];
      for (c = 0; c < PAGE_SIZES; c = c + 1) begin
        offset = class_offset(c[CLASS_W-1:0]);
        page_below[k][c] = (vpn & ~offset) - (offset + 1'b1);
      end
    end
  end

  // Find the page classes the fence overlaps in each covered slot
  // HFENCE.GVMA names guest-physical pages, which the slot does not know, so it covers every
  // class by VMID like a fence of all addresses.
  always @* begin : overlap_pages
    integer k;
    integer c;
    reg wide;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      wide = fence_every_page || (fence_type == `DZ_FENCE_HGVMA);
      for (c = 0; c < PAGE_SIZES; c = c + 1) begin
        class_overlap[k][c] = slot_covered[k] && (wide || fence_reaches(
          slot_req_reg[k][REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W],
          page_below[k][c],
          fence_first_base,
          fence_two_blocks,
          c[CLASS_W-1:0]
        ));
      end
      class_overlap[k][CLASS_SPACE] = slot_covered[k];
    end
  end

  // Gather the recorded fences of every class, the address-space class on top
  always @* begin : gather_classes
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      fenced[k] = {slot_fenced_reg[k], page_fenced_reg[k]};
      class_need[k] = {slot_need_reg[k], page_need_reg[k]};
    end
  end

  // Classify the arriving and the held answer of every slot
  // A V=1 answer is judged at its VS-stage leaf size, the page an address HFENCE.VVMA compares.
  always @* begin : classify_answers
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      arrival_class[k] = class_of(
        ret_slot_word[k][RET_FAULT_LO+:`DZ_FAULT_W],
        slot_req_reg[k][REQ_VIRT] ? ret_slot_word[k][RET_S1_SIZE_LO+:`DZ_SIZE_W] :
            ret_slot_word[k][RET_SIZE_LO+:`DZ_SIZE_W]
      );
      held_class[k] = class_of(
        slot_ret_reg[k][RET_FAULT_LO+:`DZ_FAULT_W],
        slot_req_reg[k][REQ_VIRT] ? slot_ret_reg[k][RET_S1_SIZE_LO+:`DZ_SIZE_W] :
            slot_ret_reg[k][RET_SIZE_LO+:`DZ_SIZE_W]
      );
    end
  end

  // Judge answers against the recorded fence index of their class
  // An answer is fresh when its epoch is at or after the index of every fence applied since the
  // miss was sent that overlaps its page. A fence in this cycle counts with its own index.
  always @* begin : judge_answers
    integer k;
    integer c;
    reg [CLASSES-1:0] after_need;
    reg [`DZ_EPOCH_W-1:0] lag;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      for (c = 0; c < CLASSES; c = c + 1) begin
        after_need[c] = !fenced[k][c] ||
            epoch_at_or_after(ret_slot_epoch[k], class_need[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
        lag = epoch_next - class_need[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W];
        class_lagging[k][c] = fenced[k][c] && (lag > NEED_LAG[`DZ_EPOCH_W-1:0]);
      end
      arrival_fresh[k] = class_overlap[k][arrival_class[k]] ?
          epoch_at_or_after(ret_slot_epoch[k], epoch_next) : after_need[arrival_class[k]];
      held_covered[k] = class_overlap[k][held_class[k]];
      held_fresh[k] = epoch_at_or_after(slot_epoch_reg[k], epoch_next);
    end
  end

  // Advance every slot
  // A fence records its index in every class of a sent slot whose page it overlaps, and restarts
  // a returned slot whose answer predates it and lies in its range. Restarts, not fences, are
  // counted toward the starvation limit.
  always @* begin : advance_slots
    integer k;
    integer c;
    slot_restart = {NUM_SLOTS{1'b0}};
    starve_next  = 1'b0;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_state_next[k] = slot_state[k];
      slot_count_next[k] = slot_count_reg[k];
      slot_nofill_next[k] = slot_nofill_reg[k];
      fenced_next[k] = fenced[k];
      class_need_next[k] = class_need[k];
      if (pend_claim[k]) begin
        slot_count_next[k] = {COUNT_W{1'b0}};
        fenced_next[k] = {CLASSES{1'b0}};
      end
      case (slot_state[k])
        SLOT_FREE: begin
          if (alloc_valid && (free_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k] = SLOT_WAIT;
            slot_count_next[k] = {COUNT_W{1'b0}};
            fenced_next[k] = {CLASSES{1'b0}};
          end
        end
        SLOT_WAIT: begin
          if (send_valid && (send_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k] = SLOT_SENT;
            slot_nofill_next[k] = slot_stale[k];
            fenced_next[k] = {CLASSES{1'b0}};
          end
        end
        SLOT_SENT: begin
          if (ret_arrive[k]) begin
            slot_state_next[k] = arrival_fresh[k] ? SLOT_RETURNED : SLOT_WAIT;
            slot_restart[k]    = !arrival_fresh[k];
            fenced_next[k]     = {CLASSES{1'b0}};
          end else begin
            for (c = 0; c < CLASSES; c = c + 1) begin
              if (class_overlap[k][c]) begin
                fenced_next[k][c] = 1'b1;
                class_need_next[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W] = epoch_next;
              end else if (class_lagging[k][c]) begin
                class_need_next[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W] =
                    epoch_next - NEED_LAG[`DZ_EPOCH_W-1:0];
              end
            end
          end
        end
        default: begin
          if (held_covered[k] && !held_fresh[k]) begin
            slot_state_next[k] = SLOT_WAIT;
            slot_restart[k] = 1'b1;
          end else if (answer_valid && (answer_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k] = SLOT_FREE;
            slot_count_next[k] = {COUNT_W{1'b0}};
          end
        end
      endcase
      if (slot_restart[k] && (slot_count_reg[k] != STARVE_LIMIT[COUNT_W-1:0])) begin
        slot_count_next[k] = slot_count_reg[k] + 1'b1;
      end
      if (slot_count_next[k] == STARVE_LIMIT[COUNT_W-1:0]) begin
        starve_next = 1'b1;
      end
    end
  end

  // Split the fence records into the address-space class and the page classes
  always @* begin : split_classes
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_fenced_next[k] = fenced_next[k][CLASS_SPACE];
      slot_need_next[k]   = class_need_next[k][CLASS_SPACE*`DZ_EPOCH_W+:`DZ_EPOCH_W];
      page_fenced_next[k] = fenced_next[k][PAGE_SIZES-1:0];
      page_need_next[k]   = class_need_next[k][PAGE_NEED_W-1:0];
    end
  end

  // Count applied fences
  // A miss sent in the cycle of a fence already finds every slice past that fence's phase 1,
  // so it carries the count that includes it.
  assign epoch_next = epoch_reg + {{(`DZ_EPOCH_W - 1) {1'b0}}, fence_valid};

  // Registers
  always @(posedge clk) begin : update_registers
    integer k;
    if (rst) begin
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        slot_state_reg[k] <= SLOT_FREE;
        slot_count_reg[k] <= {COUNT_W{1'b0}};
      end
      slot_fenced_reg <= {NUM_SLOTS{1'b0}};
      slot_nofill_reg <= {NUM_SLOTS{1'b0}};
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        page_fenced_reg[k] <= {PAGE_SIZES{1'b0}};
      end
      pend_miss_reg <= 1'b0;
      hold_valid_reg <= 1'b0;
      send_pointer_reg <= {`DZ_SLOT_W{1'b0}};
      miss_valid_reg <= 1'b0;
      epoch_reg <= {`DZ_EPOCH_W{1'b0}};
      starve_reg <= 1'b0;
    end else begin
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        slot_state_reg[k] <= slot_state_next[k];
        slot_count_reg[k] <= slot_count_next[k];
      end
      slot_fenced_reg <= slot_fenced_next;
      slot_nofill_reg <= slot_nofill_next;
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        page_fenced_reg[k] <= page_fenced_next[k];
      end
      pend_miss_reg <= req_lookup && !lookup_hit;
      hold_valid_reg <= hold_valid_next;
      send_pointer_reg <= send_pointer_next;
      miss_valid_reg <= send_valid;
      epoch_reg <= epoch_next;
      starve_reg <= starve_next;
    end

    // Place of the last accepted request
    pend_hold_reg <= !any_free;
    pend_slot_reg <= free_slot;

    // Slot and holding register contents
    // Write them on every acceptance and let the valid bits decide, which keeps the lookup result
    // off these enables.
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      if (any_free && (free_slot == k[`DZ_SLOT_W-1:0]) && (hold_valid || req_accept)) begin
        slot_req_reg[k] <= alloc_req;
      end
      slot_need_reg[k] <= slot_need_next[k];
      page_need_reg[k] <= page_need_next[k];
      if (ret_arrive[k]) begin
        slot_ret_reg[k]   <= ret_slot_word[k];
        slot_epoch_reg[k] <= ret_slot_epoch[k];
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
  end

  // Outputs stay quiet in reset
  assign hold_full = hold_valid;
  assign any_returned = slot_returned != {NUM_SLOTS{1'b0}};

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

  assign fence_starve = !rst && starve_reg;

endmodule
