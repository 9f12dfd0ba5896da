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
    output wire hold_open,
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

  // Widths of the slot fields a fence compares, one field per slot
  localparam integer ASIDS_W = NUM_SLOTS * `DZ_ASID_W;
  localparam integer VMIDS_W = NUM_SLOTS * `DZ_VMID_W;
  localparam integer VPNS_W = NUM_SLOTS * `DZ_VPN_W;
  localparam integer SIZES_W = NUM_SLOTS * `DZ_SIZE_W;
  localparam integer EPOCHS_W = NUM_SLOTS * `DZ_EPOCH_W;

  // The shared helpers read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WAIT = 2'd1;
  localparam [1:0] SLOT_SENT = 2'd2;
  localparam [1:0] SLOT_RETURNED = 2'd3;

  // Probe states of the held miss
  localparam [1:0] PROBE_IDLE = 2'd0;
  localparam [1:0] PROBE_OUT = 2'd1;
  localparam [1:0] PROBE_BACK = 2'd2;
  localparam [1:0] PROBE_DONE = 2'd3;

  // Miss request word: {va[58:0], access, priv, virt, tag, snapshot, slice}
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
  reg  [            1:0] slot_state_reg      [ 0:NUM_SLOTS-1];
  reg  [            1:0] slot_state          [ 0:NUM_SLOTS-1];
  reg  [            1:0] slot_state_next     [ 0:NUM_SLOTS-1];
  reg  [    COUNT_W-1:0] slot_count_reg      [ 0:NUM_SLOTS-1];
  reg  [    COUNT_W-1:0] slot_count_next     [ 0:NUM_SLOTS-1];
  reg  [`DZ_EPOCH_W-1:0] slot_epoch_reg      [ 0:NUM_SLOTS-1];
  reg  [  NUM_SLOTS-1:0] slot_nofill_reg;
  reg  [  NUM_SLOTS-1:0] slot_nofill_next;
  reg  [      REQ_W-1:0] slot_req_reg        [ 0:NUM_SLOTS-1];
  reg  [      RET_W-1:0] slot_ret_reg        [ 0:NUM_SLOTS-1];
  reg  [  NUM_SLOTS-1:0] slot_free;
  reg  [  NUM_SLOTS-1:0] slot_returned;
  reg  [  NUM_SLOTS-1:0] slot_stale;
  reg  [  NUM_SLOTS-1:0] slot_sendable;

  // Slot fields and answers that fences are judged against
  reg  [  NUM_SLOTS-1:0] slot_virt;
  reg  [    ASIDS_W-1:0] slot_asid;
  reg  [    VMIDS_W-1:0] slot_vmid;
  reg  [     VPNS_W-1:0] slot_vpn;
  reg  [  NUM_SLOTS-1:0] record_clear;
  reg  [  NUM_SLOTS-1:0] record_open;
  reg  [  NUM_SLOTS-1:0] arrival_fault;
  reg  [    SIZES_W-1:0] arrival_size;
  reg  [   EPOCHS_W-1:0] arrival_epoch;
  reg  [  NUM_SLOTS-1:0] held_fault;
  reg  [    SIZES_W-1:0] held_size;
  reg  [   EPOCHS_W-1:0] held_epoch;
  wire [  NUM_SLOTS-1:0] arrival_fresh;
  wire [  NUM_SLOTS-1:0] held_covered;
  wire [  NUM_SLOTS-1:0] held_fresh;

  // Holding register
  reg                    hold_valid_reg;
  reg                    hold_valid_next;
  wire                   hold_valid;
  reg  [      REQ_W-1:0] hold_req_reg;
  wire                   hold_stale;
  wire                   hold_movable;

  // Probe of the held miss and its answer
  reg  [            1:0] probe_state_reg;
  reg  [            1:0] probe_state_next;
  reg                    probe_nofill_reg;
  reg  [      RET_W-1:0] probe_ret_reg;
  reg  [`DZ_EPOCH_W-1:0] probe_epoch_reg;
  wire                   probe_ready;
  wire                   probe_send;
  reg                    probe_arrive;
  reg                    probe_absent;
  reg  [      RET_W-1:0] probe_ret_word;
  reg  [`DZ_EPOCH_W-1:0] probe_ret_epoch;
  wire                   probe_record_clear;
  wire                   probe_record_open;
  wire                   probe_arrival_fault;
  wire [ `DZ_SIZE_W-1:0] probe_arrival_size;
  wire                   probe_held_fault;
  wire [ `DZ_SIZE_W-1:0] probe_held_size;
  wire                   probe_arrival_fresh;
  wire                   probe_held_covered;
  wire                   probe_held_fresh;

  // Fence count of the probe's own record, equal to the slots' count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DZ_EPOCH_W-1:0] probe_epoch_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // Returns by slot
  reg  [      RET_W-1:0] ret_word            [0:NUM_SLICES-1];
  reg  [  NUM_SLOTS-1:0] ret_arrive;
  reg  [      RET_W-1:0] ret_slot_word       [ 0:NUM_SLOTS-1];
  reg  [`DZ_EPOCH_W-1:0] ret_slot_epoch      [ 0:NUM_SLOTS-1];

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
  reg                    pick_first;
  reg                    pick_valid;
  reg  [ `DZ_SLOT_W-1:0] answer_slot;
  wire [  NUM_SLOTS-1:0] slot_restart_held;
  wire                   probe_restart_held;
  wire                   answer_hold_first;
  wire                   answer_hold;

  // Answered slot or holding register
  wire [      REQ_W-1:0] answer_req;
  wire [      RET_W-1:0] answer_ret;
  wire                   answer_ok;
  wire                   answer_nofill;

  // Miss register source
  wire [      REQ_W-1:0] send_req;
  wire                   send_stale;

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
  reg                    miss_probe_reg;

  // Phase-2 fences applied, including this cycle's fence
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
        if (s_ret_valid[s] && !s_ret_probe[s] &&
            (s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W] == k[`DZ_SLOT_W-1:0])) begin
          ret_arrive[k] = 1'b1;
          ret_slot_word[k] = ret_slot_word[k] | ret_word[s];
          ret_slot_epoch[k] = ret_slot_epoch[k] | s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W];
        end
      end
    end
  end

  // Steer the probe answer to the holding register
  always @* begin : steer_probe
    integer s;
    probe_arrive = 1'b0;
    probe_absent = 1'b0;
    probe_ret_word = {RET_W{1'b0}};
    probe_ret_epoch = {`DZ_EPOCH_W{1'b0}};
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (s_ret_valid[s] && s_ret_probe[s]) begin
        probe_arrive = 1'b1;
        probe_absent = probe_absent | s_ret_absent[s];
        probe_ret_word = probe_ret_word | ret_word[s];
        probe_ret_epoch = probe_ret_epoch | s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W];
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

  assign hold_stale = hold_req_reg[REQ_SNAP_LO+:`DZ_SNAP_ATP_W] !=
      (hold_req_reg[REQ_VIRT] ? current_atp_v1 : current_atp_v0);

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
  // A held miss whose probe is out or whose probe answer waits stays in the holding register. Ready
  // is low while the holding register is full, so no new request competes for the slot, except while
  // the probe is out, when a new request may take it.
  assign hold_movable = (probe_state_reg == PROBE_IDLE) || (probe_state_reg == PROBE_DONE);
  assign alloc_valid = any_free && hold_valid && hold_movable;

  assign alloc_req = alloc_valid ? hold_req_reg : req_word;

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

  // Send the held miss as a probe once, only when every slot is taken
  // The probe takes the miss register only in a cycle in which no waiting slot can be sent, so it
  // never delays a slot, and the slots' round robin is left as it is.
  assign probe_ready = hold_valid && (probe_state_reg == PROBE_IDLE) && !any_free &&
      credit_free[hold_req_reg[REQ_SLICE_LO+:`DZ_SLICE_W]];
  assign probe_send = probe_ready && !send_valid;

  // Pick the first returned slot to answer
  // The choice reads registered state only, so the fence compare never reaches the answer mux.
  // A fence that restarts the chosen slot cancels the answer for this cycle, and the slot is sent
  // again. Every other fence leaves the answer and its fill in place.
  always @* begin : pick_answer
    integer k;
    pick_first  = 1'b0;
    answer_slot = {`DZ_SLOT_W{1'b0}};
    for (k = NUM_SLOTS - 1; k >= 0; k = k - 1) begin
      if (slot_returned[k]) begin
        pick_first  = 1'b1;
        answer_slot = k[`DZ_SLOT_W-1:0];
      end
    end
    pick_valid = pick_first && !slot_restart_held[answer_slot];
  end

  // Find the returned slots and the probe answer that this cycle's fence restarts
  assign slot_restart_held = held_covered & ~held_fresh;
  assign probe_restart_held = probe_held_covered && !probe_held_fresh;

  // Answer the probe after every returned slot, unless this cycle's fence restarts it
  assign answer_hold_first = (probe_state_reg == PROBE_BACK) &&
      (slot_returned == {NUM_SLOTS{1'b0}});
  assign answer_hold = answer_hold_first && !probe_restart_held;
  assign answer_valid = pick_valid || answer_hold;

  // Unpack the answered slot or holding register
  assign answer_req = answer_hold_first ? hold_req_reg : slot_req_reg[answer_slot];
  assign answer_ret = answer_hold_first ? probe_ret_reg : slot_ret_reg[answer_slot];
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
  // A probe answer also stays out of the array when the context changed while the probe was out.
  assign answer_nofill = answer_hold_first ? (probe_nofill_reg || hold_stale) :
      slot_nofill_reg[answer_slot];
  assign fill_valid = answer_valid && answer_ok && answer_ret[RET_FILL] && !answer_nofill;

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

  // Unpack the slot fields a fence compares
  always @* begin : unpack_slots
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_virt[k] = slot_req_reg[k][REQ_VIRT];
      slot_asid[k*`DZ_ASID_W+:`DZ_ASID_W] =
          slot_req_reg[k][REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
      slot_vmid[k*`DZ_VMID_W+:`DZ_VMID_W] =
          slot_req_reg[k][REQ_SNAP_LO+`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W];
      slot_vpn[k*`DZ_VPN_W+:`DZ_VPN_W] = slot_req_reg[k][REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W];
    end
  end

  // Unpack the arriving and the held answer of every slot
  // A V=1 answer is judged at its VS-stage leaf size, the page an address HFENCE.VVMA compares.
  always @* begin : unpack_answers
    integer k;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      arrival_fault[k] = ret_slot_word[k][RET_FAULT_LO+:`DZ_FAULT_W] != `DZ_FAULT_NONE;
      arrival_size[k*`DZ_SIZE_W+:`DZ_SIZE_W] =
        slot_req_reg[k][REQ_VIRT] ? ret_slot_word[k][RET_S1_SIZE_LO+:`DZ_SIZE_W] :
            ret_slot_word[k][RET_SIZE_LO+:`DZ_SIZE_W];
      arrival_epoch[k*`DZ_EPOCH_W+:`DZ_EPOCH_W] = ret_slot_epoch[k];
      held_fault[k] = slot_ret_reg[k][RET_FAULT_LO+:`DZ_FAULT_W] != `DZ_FAULT_NONE;
      held_size[k*`DZ_SIZE_W+:`DZ_SIZE_W] =
        slot_req_reg[k][REQ_VIRT] ? slot_ret_reg[k][RET_S1_SIZE_LO+:`DZ_SIZE_W] :
            slot_ret_reg[k][RET_SIZE_LO+:`DZ_SIZE_W];
      held_epoch[k*`DZ_EPOCH_W+:`DZ_EPOCH_W] = slot_epoch_reg[k];
    end
  end

  // Judge answers against the fences applied since their miss was sent
  dz_l1_slot_fence #(
      .NUM_SLOTS(NUM_SLOTS)
  ) fences (
      .clk(clk),
      .rst(rst),
      .fence_valid(fence_valid),
      .fence_type(fence_type),
      .fence_first_base(fence_first_base),
      .fence_two_blocks(fence_two_blocks),
      .fence_every_page(fence_every_page),
      .fence_asid(fence_asid),
      .fence_asid_all(fence_asid_all),
      .fence_vmid(fence_vmid),
      .fence_vmid_all(fence_vmid_all),
      .slot_virt(slot_virt),
      .slot_asid(slot_asid),
      .slot_vmid(slot_vmid),
      .slot_vpn(slot_vpn),
      .record_clear(record_clear),
      .record_open(record_open),
      .arrival_fault(arrival_fault),
      .arrival_size(arrival_size),
      .arrival_epoch(arrival_epoch),
      .held_fault(held_fault),
      .held_size(held_size),
      .held_epoch(held_epoch),
      .arrival_fresh(arrival_fresh),
      .held_covered(held_covered),
      .held_fresh(held_fresh),
      .epoch_next(epoch_next)
  );

  // Unpack the arriving and the held probe answer
  assign probe_arrival_fault = probe_ret_word[RET_FAULT_LO+:`DZ_FAULT_W] != `DZ_FAULT_NONE;
  assign probe_arrival_size = hold_req_reg[REQ_VIRT] ?
      probe_ret_word[RET_S1_SIZE_LO+:`DZ_SIZE_W] : probe_ret_word[RET_SIZE_LO+:`DZ_SIZE_W];
  assign probe_held_fault = probe_ret_reg[RET_FAULT_LO+:`DZ_FAULT_W] != `DZ_FAULT_NONE;
  assign probe_held_size = hold_req_reg[REQ_VIRT] ?
      probe_ret_reg[RET_S1_SIZE_LO+:`DZ_SIZE_W] : probe_ret_reg[RET_SIZE_LO+:`DZ_SIZE_W];
  assign probe_record_clear = probe_send;
  assign probe_record_open = (probe_state_reg == PROBE_OUT) && !probe_arrive;

  // Judge the probe answer like a slot's
  dz_l1_slot_fence #(
      .NUM_SLOTS(1)
  ) probe_fences (
      .clk(clk),
      .rst(rst),
      .fence_valid(fence_valid),
      .fence_type(fence_type),
      .fence_first_base(fence_first_base),
      .fence_two_blocks(fence_two_blocks),
      .fence_every_page(fence_every_page),
      .fence_asid(fence_asid),
      .fence_asid_all(fence_asid_all),
      .fence_vmid(fence_vmid),
      .fence_vmid_all(fence_vmid_all),
      .slot_virt(hold_req_reg[REQ_VIRT]),
      .slot_asid(hold_req_reg[REQ_SNAP_LO+`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W]),
      .slot_vmid(hold_req_reg[REQ_SNAP_LO+`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W]),
      .slot_vpn(hold_req_reg[REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W]),
      .record_clear(probe_record_clear),
      .record_open(probe_record_open),
      .arrival_fault(probe_arrival_fault),
      .arrival_size(probe_arrival_size),
      .arrival_epoch(probe_ret_epoch),
      .held_fault(probe_held_fault),
      .held_size(probe_held_size),
      .held_epoch(probe_epoch_reg),
      .arrival_fresh(probe_arrival_fresh),
      .held_covered(probe_held_covered),
      .held_fresh(probe_held_fresh),
      .epoch_next(probe_epoch_next)
  );

  // Advance the holding register and its probe
  // An absent answer, or one that a fence makes stale, leaves the held miss to wait for a slot
  // like any held miss, and it never probes again.
  always @* begin : advance_hold
    hold_valid_next  = hold_valid;
    probe_state_next = probe_state_reg;
    case (probe_state_reg)
      PROBE_OUT: begin
        if (probe_arrive) begin
          probe_state_next = (probe_absent || !probe_arrival_fresh) ? PROBE_DONE : PROBE_BACK;
        end
      end
      PROBE_BACK: begin
        if (probe_restart_held) begin
          probe_state_next = PROBE_DONE;
        end else if (answer_hold) begin
          hold_valid_next  = 1'b0;
          probe_state_next = PROBE_IDLE;
        end
      end
      default: begin
        if (alloc_valid) begin
          hold_valid_next  = 1'b0;
          probe_state_next = PROBE_IDLE;
        end else if (probe_send) begin
          probe_state_next = PROBE_OUT;
        end
      end
    endcase
  end

  // Advance every slot
  // A fence restarts a returned slot whose answer predates it and lies in its range. Restarts, not
  // fences, are counted toward the starvation limit.
  always @* begin : advance_slots
    integer k;
    slot_restart = {NUM_SLOTS{1'b0}};
    starve_next  = 1'b0;
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      slot_state_next[k] = slot_state[k];
      slot_count_next[k] = slot_count_reg[k];
      slot_nofill_next[k] = slot_nofill_reg[k];
      record_clear[k] = pend_claim[k];
      record_open[k] = 1'b0;
      if (pend_claim[k]) begin
        slot_count_next[k] = {COUNT_W{1'b0}};
      end
      case (slot_state[k])
        SLOT_FREE: begin
          if (alloc_valid && (free_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k] = SLOT_WAIT;
            slot_count_next[k] = {COUNT_W{1'b0}};
            record_clear[k] = 1'b1;
          end
        end
        SLOT_WAIT: begin
          if (send_valid && (send_slot == k[`DZ_SLOT_W-1:0])) begin
            slot_state_next[k] = SLOT_SENT;
            slot_nofill_next[k] = slot_stale[k];
            record_clear[k] = 1'b1;
          end
        end
        SLOT_SENT: begin
          if (ret_arrive[k]) begin
            slot_state_next[k] = arrival_fresh[k] ? SLOT_RETURNED : SLOT_WAIT;
            slot_restart[k]    = !arrival_fresh[k];
            record_clear[k]    = 1'b1;
          end else begin
            record_open[k] = 1'b1;
          end
        end
        default: begin
          if (slot_restart_held[k]) begin
            slot_state_next[k] = SLOT_WAIT;
            slot_restart[k] = 1'b1;
          end else if (pick_valid && (answer_slot == k[`DZ_SLOT_W-1:0])) begin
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

  // Registers
  always @(posedge clk) begin : update_registers
    integer k;
    if (rst) begin
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        slot_state_reg[k] <= SLOT_FREE;
        slot_count_reg[k] <= {COUNT_W{1'b0}};
      end
      slot_nofill_reg <= {NUM_SLOTS{1'b0}};
      pend_miss_reg <= 1'b0;
      hold_valid_reg <= 1'b0;
      probe_state_reg <= PROBE_IDLE;
      send_pointer_reg <= {`DZ_SLOT_W{1'b0}};
      miss_valid_reg <= 1'b0;
      miss_probe_reg <= 1'b0;
      starve_reg <= 1'b0;
    end else begin
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        slot_state_reg[k] <= slot_state_next[k];
        slot_count_reg[k] <= slot_count_next[k];
      end
      slot_nofill_reg <= slot_nofill_next;
      pend_miss_reg <= req_lookup && !lookup_hit;
      hold_valid_reg <= hold_valid_next;
      probe_state_reg <= probe_state_next;
      send_pointer_reg <= send_pointer_next;
      miss_valid_reg <= send_valid || probe_send;
      if (send_valid || probe_send) begin
        miss_probe_reg <= !send_valid;
      end
      starve_reg <= starve_next;
    end

    // Place of the last accepted request
    pend_hold_reg <= !any_free;
    pend_slot_reg <= free_slot;

    // Slot and holding register contents
    // Write them on every acceptance and let the valid bits decide, which keeps the lookup result
    // off these enables.
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      if (any_free && (free_slot == k[`DZ_SLOT_W-1:0]) && (alloc_valid || req_accept)) begin
        slot_req_reg[k] <= alloc_req;
      end
      if (ret_arrive[k]) begin
        slot_ret_reg[k]   <= ret_slot_word[k];
        slot_epoch_reg[k] <= ret_slot_epoch[k];
      end
    end
    if (req_accept && !any_free) begin
      hold_req_reg <= req_word;
    end
    if (probe_send) begin
      probe_nofill_reg <= hold_stale;
    end
    if (probe_arrive) begin
      probe_ret_reg   <= probe_ret_word;
      probe_epoch_reg <= probe_ret_epoch;
    end

    // Miss register contents
    if (send_valid || probe_send) begin
      miss_slot_reg   <= send_valid ? send_slot : {`DZ_SLOT_W{1'b0}};
      miss_slice_reg  <= send_req[REQ_SLICE_LO+:`DZ_SLICE_W];
      miss_vpn_reg    <= send_req[REQ_VA_LO+`DZ_OFFSET_W+:`DZ_VPN_W];
      miss_access_reg <= send_req[REQ_ACCESS_LO+:`DZ_ACC_W];
      miss_priv_reg   <= send_req[REQ_PRIV_LO+:`DZ_PRIV_W];
      miss_virt_reg   <= send_req[REQ_VIRT];
      miss_ctx_reg    <= send_req[REQ_SNAP_LO+:`DZ_SNAP_W];
      miss_nofill_reg <= send_stale;
      miss_epoch_reg  <= epoch_next;
    end
  end

  // Pick the miss register source
  assign send_req = send_valid ? slot_req_reg[send_slot] : hold_req_reg;
  assign send_stale = send_valid ? slot_stale[send_slot] : hold_stale;

  // Outputs stay quiet in reset
  // A free slot opens the request port while the held miss waits for its probe, because the held
  // miss cannot take that slot. A probe answer waiting to be picked closes it like a returned slot.
  assign hold_full = hold_valid;
  assign hold_open = (probe_state_reg == PROBE_OUT) && any_free;
  assign any_returned = (slot_returned != {NUM_SLOTS{1'b0}}) || (probe_state_reg == PROBE_BACK);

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
  assign m_miss_probe = miss_probe_reg;

  assign fence_starve = !rst && starve_reg;

endmodule
