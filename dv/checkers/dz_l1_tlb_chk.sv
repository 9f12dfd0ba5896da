// L1 TLB checker

`include "dz_defs.vh"

module dz_l1_tlb_chk #(
    parameter integer ENTRIES = 48,
    parameter integer TAG_W = 6,
    parameter integer NUM_SLICES = 4,
    parameter integer SVNAPOT_EN = 1,
    parameter integer STARVE_LIMIT = 8,

    // Request word of a slot and the holding register, packed as the slots pack it
    localparam integer REQ_TAG_LO = `DZ_SLICE_W + `DZ_SNAP_W,
    localparam integer REQ_W = REQ_TAG_LO + TAG_W + 1 + `DZ_PRIV_W + `DZ_ACC_W + `DZ_GPA_W
) (
    input wire clk,
    input wire rst,

    input wire             s_req_valid,
    input wire             s_req_ready,
    input wire [TAG_W-1:0] s_req_tag,
    input wire             m_rsp_valid,
    input wire [TAG_W-1:0] m_rsp_tag,

    input wire                   m_miss_valid,
    input wire [`DZ_SLICE_W-1:0] m_miss_slice,
    input wire [ `DZ_SLOT_W-1:0] m_miss_slot,
    input wire [  `DZ_VPN_W-1:0] m_miss_vpn,
    input wire                   m_miss_virt,
    input wire [ `DZ_SNAP_W-1:0] m_miss_ctx,
    input wire [`DZ_EPOCH_W-1:0] m_miss_epoch,
    input wire                   m_miss_probe,
    input wire [ NUM_SLICES-1:0] m_miss_credit,

    input wire [            NUM_SLICES-1:0] s_ret_valid,
    input wire [ NUM_SLICES*`DZ_SLOT_W-1:0] s_ret_slot,
    input wire [NUM_SLICES*`DZ_FAULT_W-1:0] s_ret_fault,
    input wire [ NUM_SLICES*`DZ_SIZE_W-1:0] s_ret_size,
    input wire [ NUM_SLICES*`DZ_SIZE_W-1:0] s_ret_s1_size,
    input wire [NUM_SLICES*`DZ_EPOCH_W-1:0] s_ret_epoch,
    input wire [            NUM_SLICES-1:0] s_ret_probe,
    input wire [            NUM_SLICES-1:0] s_ret_absent,

    input wire                         fence_valid,
    input wire [ `DZ_FENCE_TYPE_W-1:0] fence_type,
    input wire [        `DZ_VPN_W-1:0] fence_vpn,
    input wire                         fence_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] fence_range,
    input wire [       `DZ_ASID_W-1:0] fence_asid,
    input wire                         fence_asid_all,
    input wire [       `DZ_VMID_W-1:0] fence_vmid,
    input wire                         fence_vmid_all,
    input wire                         fence_ack,
    input wire                         fence_starve,
    input wire                         event_lookup,
    input wire                         event_hit,

    // Internal state
    input wire                  req_accept,
    input wire                  req_lookup,
    input wire [   ENTRIES-1:0] lookup_match,
    input wire                  answer_valid,
    input wire [           1:0] answer_slot,
    input wire                  answer_hold,
    input wire                  fill_valid,
    input wire [ `DZ_VPN_W-1:0] fill_vpn,
    input wire [`DZ_SIZE_W-1:0] fill_size,
    input wire                  fill_virt,
    input wire [`DZ_ASID_W-1:0] fill_asid,
    input wire [`DZ_VMID_W-1:0] fill_vmid,
    input wire                  fill_s1bare,
    input wire                  fill_global,
    input wire [   ENTRIES-1:0] fill_slot,
    input wire [   ENTRIES-1:0] entry_valid_next,
    input wire                  hold_full,
    input wire                  hold_valid_reg,
    input wire [           1:0] probe_state_reg,
    input wire [           1:0] probe_state_next,
    input wire [     REQ_W-1:0] hold_req,
    input wire [     REQ_W-1:0] slot_req        [4],
    input wire [           1:0] slot_state_reg  [4],
    input wire [           1:0] slot_state_next [4],
    input wire [           3:0] slot_covered,
    input wire [           5:0] slot_fenced     [4],
    input wire [          29:0] slot_need       [4],
    input wire                  pend_miss_reg,
    input wire                  pend_hold_reg,
    input wire [           1:0] pend_slot_reg,

    // Entry array
    input wire [   ENTRIES-1:0] entry_valid,
    input wire [   ENTRIES-1:0] entry_virt,
    input wire [   ENTRIES-1:0] entry_global,
    input wire [   ENTRIES-1:0] entry_s1bare,
    input wire [ `DZ_VPN_W-1:0] entry_vpn   [ENTRIES],
    input wire [`DZ_SIZE_W-1:0] entry_size  [ENTRIES],
    input wire [`DZ_SIZE_W-1:0] entry_s1_size[ENTRIES],
    input wire [`DZ_ASID_W-1:0] entry_asid  [ENTRIES],
    input wire [`DZ_VMID_W-1:0] entry_vmid  [ENTRIES]
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_WAIT = 2'd1;
  localparam logic [1:0] SLOT_SENT = 2'd2;
  localparam logic [1:0] SLOT_RETURNED = 2'd3;
  localparam integer TAGS = 1 << TAG_W;
  localparam integer SLOTS = 4;
  localparam integer HOLD = SLOTS;
  localparam logic [1:0] PROBE_IDLE = 2'd0;
  localparam logic [1:0] PROBE_OUT = 2'd1;
  localparam logic [1:0] PROBE_BACK = 2'd2;
  localparam logic [1:0] PROBE_DONE = 2'd3;
  localparam integer EPOCHS = 1 << `DZ_EPOCH_W;
  localparam integer HALF = EPOCHS / 2;
  localparam integer STREAM_MAX = 8;
  localparam integer CLASSES = 6;
  localparam longint unsigned PAGE_SPACE = 64'd1 << `DZ_VPN_W;
  localparam integer FENCE_LOG = 64;

  // Fence as this L1 applied it, with its index in the stream
  typedef struct packed {
    logic [`DZ_FENCE_TYPE_W-1:0]  kind;
    logic [`DZ_VPN_W-1:0]         vpn;
    logic                         addr_all;
    logic [`DZ_FENCE_RANGE_W-1:0] range;
    logic [`DZ_ASID_W-1:0]        asid;
    logic                         asid_all;
    logic [`DZ_VMID_W-1:0]        vmid;
    logic                         vmid_all;
    longint                       index;
  } fence_rec_t;

  bit     [       TAGS-1:0] tag_open;
  logic   [            3:0] credit_any;
  logic                     returns_ok;
  logic                     entries_ok;

  // Fence stream as this L1 sees it, counted without wrap
  longint                   fence_count;
  longint                   fence_index;
  longint                   send_epoch        [SLOTS+1];
  longint                   send_index        [SLOTS+1];
  logic                     slot_virt         [SLOTS+1];
  logic   [ `DZ_ASID_W-1:0] slot_asid         [SLOTS+1];
  logic   [ `DZ_VMID_W-1:0] slot_vmid         [SLOTS+1];
  logic   [  `DZ_VPN_W-1:0] slot_vpn          [SLOTS+1];
  bit     [        SLOTS:0] slot_live;
  int                       probes_out;
  int                       probe_returns;
  logic                     slots_taken;
  logic                     probe_fall_ok;
  logic                     held_tag_alone;
  logic                     slot_returned;
  longint                   answer_epoch      [SLOTS+1];
  logic   [`DZ_FAULT_W-1:0] answer_fault      [SLOTS+1];
  logic   [ `DZ_SIZE_W-1:0] answer_size       [SLOTS+1];
  logic   [ `DZ_SIZE_W-1:0] answer_leaf       [SLOTS+1];
  int                       restarts          [  SLOTS];
  logic                     epochs_ok;
  logic                     window_ok;
  logic                     answer_ok;
  logic                     restart_ok;
  logic                     log_ok;
  logic                     starve_ok;
  logic   [ `DZ_ASID_W-1:0] miss_asid;
  logic   [ `DZ_VMID_W-1:0] miss_vmid;
  logic   [    ENTRIES-1:0] valid_after_reg;
  logic   [    ENTRIES-1:0] apart_reg;
  logic                     fence_one_page;
  logic                     answer_fenced_now;
  logic                     answer_released;

  // Address space covered by a fence, restated apart from the RTL
  function automatic logic space_of(fence_rec_t f, logic virt, logic [`DZ_ASID_W-1:0] asid,
                                    logic [`DZ_VMID_W-1:0] vmid);
    case (f.kind)
      `DZ_FENCE_SFENCE: return !virt && (f.asid_all || (asid == f.asid));
      `DZ_FENCE_HVVMA: return virt && (vmid == f.vmid) && (f.asid_all || (asid == f.asid));
      `DZ_FENCE_HGVMA: return virt && (f.vmid_all || (vmid == f.vmid));
      default: return 1'b0;
    endcase
  endfunction

  // Fences applied, the last ones kept for the restart checks
  fence_rec_t fences[$];
  fence_rec_t fence_now;

  // Fence range reaches the page of a slot's answer, restated apart from the RTL
  // The range is widened to the aligned 16-page blocks that hold its first and last page. A V=1
  // answer is compared at its VS-stage leaf size. HFENCE.GVMA, a fence of all addresses or of
  // more than 16 pages, and any fence against a fault reach every page of the address space.
  function automatic logic reaches_page(fence_rec_t f, logic virt, logic [`DZ_ASID_W-1:0] asid,
                                        logic [`DZ_VMID_W-1:0] vmid, logic [`DZ_VPN_W-1:0] vpn,
                                        logic [`DZ_FAULT_W-1:0] fault, logic [`DZ_SIZE_W-1:0] size,
                                        logic [`DZ_SIZE_W-1:0] s1_size);
    longint unsigned offset;
    longint unsigned first;
    longint unsigned last;
    longint unsigned base;
    if (!space_of(f, virt, asid, vmid)) return 1'b0;
    if ((f.kind == `DZ_FENCE_HGVMA) || f.addr_all || (f.range > `DZ_FENCE_RANGE_MAX) ||
        (fault != `DZ_FAULT_NONE)) begin
      return 1'b1;
    end
    case (virt ? s1_size : size)
      `DZ_SIZE_4K: offset = 0;
      `DZ_SIZE_64K: offset = 64'hF;
      `DZ_SIZE_2M: offset = 64'h1FF;
      `DZ_SIZE_1G: offset = 64'h3_FFFF;
      `DZ_SIZE_512G: offset = 64'h7FF_FFFF;
      `DZ_SIZE_256T: offset = 64'hF_FFFF_FFFF;
      default: return 1'b1;
    endcase
    // The last page wraps past the top of the page space to page 0
    first = longint'(f.vpn) & ~64'hF;
    last = ((longint'(f.vpn) + ((f.range == 0) ? 0 : longint'(f.range) - 1)) % PAGE_SPACE) & ~64'hF;
    base = longint'(vpn) & ~offset;
    return ((first <= (base | offset)) && ((first | 64'hF) >= base)) ||
        ((last <= (base | offset)) && ((last | 64'hF) >= base));
  endfunction

  // A fence applied since the send that reaches the answer's page and postdates its epoch
  // The log, the fence of this cycle and the slot's page come in as arguments, so that the
  // always_comb blocks that call this wake on every one of them.
  function automatic logic outdated(
      fence_rec_t log[$], logic now_valid, fence_rec_t now, logic virt, logic [`DZ_ASID_W-1:0] asid,
      logic [`DZ_VMID_W-1:0] vmid, logic [`DZ_VPN_W-1:0] vpn, longint epoch, longint since,
      logic [`DZ_FAULT_W-1:0] fault, logic [`DZ_SIZE_W-1:0] size, logic [`DZ_SIZE_W-1:0] s1_size);
    foreach (log[i]) begin
      if ((log[i].index > since) && (log[i].index > epoch) && reaches_page(
              log[i], virt, asid, vmid, vpn, fault, size, s1_size
          )) begin
        return 1'b1;
      end
    end
    return now_valid && (now.index > epoch) && reaches_page(
        now, virt, asid, vmid, vpn, fault, size, s1_size
    );
  endfunction

  // Recorded index without wrap: the latest count that equals it modulo the range
  function automatic longint unwrap_need(longint index, logic [`DZ_EPOCH_W-1:0] need);
    return index - longint'((index[`DZ_EPOCH_W-1:0] - need) & (EPOCHS - 1));
  endfunction

  // Answer epoch without wrap: the latest count no further ahead of this L1 than the stream holds
  // An answer is stamped in the cycle it leaves its slice, so it is never a whole range behind,
  // however many fences passed while its miss waited.
  function automatic longint unwrap_answer(longint count, logic [`DZ_EPOCH_W-1:0] epoch);
    longint anchor;
    anchor = count + STREAM_MAX;
    return anchor - longint'((anchor[`DZ_EPOCH_W-1:0] - epoch) & (EPOCHS - 1));
  endfunction

  function automatic logic within_half(longint a, longint b);
    return (a - b < HALF) && (b - a < HALF);
  endfunction

  assign fence_index = fence_count + longint'(fence_valid);
  assign fence_now = '{
          kind: fence_type,
          vpn: fence_vpn,
          addr_all: fence_addr_all,
          range: fence_range,
          asid: fence_asid,
          asid_all: fence_asid_all,
          vmid: fence_vmid,
          vmid_all: fence_vmid_all,
          index: fence_index
      };
  assign miss_asid = m_miss_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
  assign miss_vmid = m_miss_ctx[`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W];

  // Check every epoch compare of the slots, and the window of every answer epoch
  always_comb begin
    int k;
    longint epoch;
    epochs_ok = 1'b1;
    window_ok = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (s_ret_valid[s] && s_ret_probe[s]) begin
        epoch = unwrap_answer(fence_count, s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
        if (!s_ret_absent[s] && (epoch < send_epoch[HOLD])) window_ok = 1'b0;
      end else if (s_ret_valid[s]) begin
        k = int'(s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]);
        epoch = unwrap_answer(fence_count, s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
        if (epoch < send_epoch[k]) window_ok = 1'b0;
        if (slot_covered[k] && !within_half(epoch, fence_index)) epochs_ok = 1'b0;
        for (int c = 0; c < CLASSES; c++) begin
          if (slot_fenced[k][c] && !within_half(
                  epoch, unwrap_need(fence_index, slot_need[k][c*`DZ_EPOCH_W+:`DZ_EPOCH_W])
              )) begin
            epochs_ok = 1'b0;
          end
        end
      end
    end
    for (k = 0; k < SLOTS; k++) begin
      if ((slot_state_reg[k] == SLOT_RETURNED) && slot_covered[k] && !within_half(
              answer_epoch[k], fence_index
          )) begin
        epochs_ok = 1'b0;
      end
    end
  end

  // Check that the log holds every fence after an epoch and a send
  function automatic logic log_holds(fence_rec_t log[$], longint epoch, longint since);
    return (log.size() < FENCE_LOG) || (log[0].index <= ((epoch > since) ? epoch : since) + 1);
  endfunction

  // Check that an answer is at or after every fence since its send that reaches its page, and
  // that every restart has such a fence behind it
  // A slot restarts when its answer arrives or when a fence finds it held, never otherwise.
  always_comb begin
    int k;
    longint epoch;
    answer_ok  = 1'b1;
    restart_ok = 1'b1;
    log_ok     = 1'b1;
    if (answer_valid) begin
      k = answer_hold ? HOLD : int'(answer_slot);
      answer_ok = !outdated(
        fences,
        fence_valid,
        fence_now,
        slot_virt[k],
        slot_asid[k],
        slot_vmid[k],
        slot_vpn[k],
        answer_epoch[k],
        send_index[k],
        answer_fault[k],
        answer_size[k],
        answer_leaf[k]
      );
      log_ok = log_ok && log_holds(fences, answer_epoch[k], send_index[k]);
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (s_ret_valid[s] && !s_ret_probe[s]) begin
        k = int'(s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]);
        epoch = unwrap_answer(fence_count, s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
        if ((slot_state_next[k] == SLOT_WAIT) && !outdated(
                fences,
                fence_valid,
                fence_now,
                slot_virt[k],
                slot_asid[k],
                slot_vmid[k],
                slot_vpn[k],
                epoch,
                send_index[k],
                s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W],
                s_ret_size[s*`DZ_SIZE_W+:`DZ_SIZE_W],
                s_ret_s1_size[s*`DZ_SIZE_W+:`DZ_SIZE_W]
            )) begin
          restart_ok = 1'b0;
        end
        log_ok = log_ok && log_holds(fences, epoch, send_index[k]);
      end
    end
    for (k = 0; k < SLOTS; k++) begin
      if ((slot_state_reg[k] == SLOT_RETURNED) && (slot_state_next[k] == SLOT_WAIT)) begin
        if (!outdated(
                fences,
                fence_valid,
                fence_now,
                slot_virt[k],
                slot_asid[k],
                slot_vmid[k],
                slot_vpn[k],
                answer_epoch[k],
                send_index[k],
                answer_fault[k],
                answer_size[k],
                answer_leaf[k]
            )) begin
          restart_ok = 1'b0;
        end
        log_ok = log_ok && log_holds(fences, answer_epoch[k], send_index[k]);
      end
    end
  end

  // Find an answer that this cycle's fence reaches and that predates it
  // Such an answer is restarted by the fence, so it must be neither answered nor filled.
  always_comb begin
    int k;
    answer_fenced_now = 1'b0;
    answer_released   = 1'b1;
    if (answer_valid) begin
      k = answer_hold ? HOLD : int'(answer_slot);
      answer_fenced_now = fence_valid && (fence_index > answer_epoch[k]) && reaches_page(
        fence_now,
        slot_virt[k],
        slot_asid[k],
        slot_vmid[k],
        slot_vpn[k],
        answer_fault[k],
        answer_size[k],
        answer_leaf[k]
      );
      answer_released = answer_hold ? (probe_state_next == PROBE_IDLE) :
          (slot_state_next[answer_slot] == SLOT_FREE);
    end
  end

  // Check that a probe answer falls back only when absent or outdated by a fence
  always_comb begin
    longint epoch;
    probe_fall_ok = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (s_ret_valid[s] && s_ret_probe[s]) begin
        epoch = unwrap_answer(fence_count, s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
        if ((probe_state_next == PROBE_DONE) && !s_ret_absent[s] && !outdated(
                fences,
                fence_valid,
                fence_now,
                slot_virt[HOLD],
                slot_asid[HOLD],
                slot_vmid[HOLD],
                slot_vpn[HOLD],
                epoch,
                send_index[HOLD],
                s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W],
                s_ret_size[s*`DZ_SIZE_W+:`DZ_SIZE_W],
                s_ret_s1_size[s*`DZ_SIZE_W+:`DZ_SIZE_W]
            )) begin
          probe_fall_ok = 1'b0;
        end
        if ((probe_state_next == PROBE_BACK) && s_ret_absent[s]) probe_fall_ok = 1'b0;
      end
    end
    if ((probe_state_reg == PROBE_BACK) && (probe_state_next == PROBE_DONE) && !outdated(
            fences,
            fence_valid,
            fence_now,
            slot_virt[HOLD],
            slot_asid[HOLD],
            slot_vmid[HOLD],
            slot_vpn[HOLD],
            answer_epoch[HOLD],
            send_index[HOLD],
            answer_fault[HOLD],
            answer_size[HOLD],
            answer_leaf[HOLD]
        )) begin
      probe_fall_ok = 1'b0;
    end
  end

  // Find whether every slot was taken, restated from the slot states and the pending claim
  always_comb begin
    slots_taken = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      if ((slot_state_reg[k] == SLOT_FREE) &&
          !(pend_miss_reg && !pend_hold_reg && (int'(pend_slot_reg) == k))) begin
        slots_taken = 1'b0;
      end
    end
  end

  // Find the held request's tag in no occupied slot, so that it cannot be answered twice
  always_comb begin
    held_tag_alone = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      if ((slot_state_reg[k] != SLOT_FREE) &&
          (slot_req[k][REQ_TAG_LO+:TAG_W] == hold_req[REQ_TAG_LO+:TAG_W])) begin
        held_tag_alone = 1'b0;
      end
    end
  end

  // Find a slot holding an answer to pick
  always_comb begin
    slot_returned = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_state_reg[k] == SLOT_RETURNED) slot_returned = 1'b1;
    end
  end

  // Count probe answers in this cycle
  always_comb begin
    probe_returns = $countones(s_ret_valid & s_ret_probe);
  end

  // Check that a raised flag has a slot with the restarts behind it
  always_comb begin
    starve_ok = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (restarts[k] >= STARVE_LIMIT) starve_ok = 1'b1;
    end
  end

  // Track sends, answer epochs, covering fences and restarts
  always @(posedge clk) begin
    if (rst) begin
      fence_count <= 0;
      slot_live   <= '0;
      probes_out  <= 0;
      fences.delete();
      for (int k = 0; k < SLOTS; k++) restarts[k] <= 0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if ((slot_state_reg[k] == SLOT_SENT || slot_state_reg[k] == SLOT_RETURNED) &&
            (slot_state_next[k] == SLOT_WAIT)) begin
          restarts[k] <= restarts[k] + 1;
        end else if (slot_state_reg[k] == SLOT_FREE) begin
          restarts[k] <= 0;
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (s_ret_valid[s] && s_ret_probe[s]) begin
          answer_epoch[HOLD] <= unwrap_answer(fence_count, s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
          answer_fault[HOLD] <= s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W];
          answer_size[HOLD] <= s_ret_size[s*`DZ_SIZE_W+:`DZ_SIZE_W];
          answer_leaf[HOLD] <= s_ret_s1_size[s*`DZ_SIZE_W+:`DZ_SIZE_W];
        end else if (s_ret_valid[s]) begin
          answer_epoch[s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]] <= unwrap_answer(
              fence_count, s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W]
          );
          answer_fault[s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]] <=
              s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W];
          answer_size[s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]] <= s_ret_size[s*`DZ_SIZE_W+:`DZ_SIZE_W];
          answer_leaf[s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]] <=
              s_ret_s1_size[s*`DZ_SIZE_W+:`DZ_SIZE_W];
        end
      end
      if (answer_valid) slot_live[answer_hold?HOLD : int'(answer_slot)] <= 1'b0;
      if (m_miss_valid) begin
        automatic int e = m_miss_probe ? HOLD : int'(m_miss_slot);
        slot_live[e]  <= 1'b1;
        send_index[e] <= fence_index;
        slot_vpn[e]   <= m_miss_vpn;
        send_epoch[e] <= fence_count;
        slot_virt[e]  <= m_miss_virt;
        slot_asid[e]  <= miss_asid;
        slot_vmid[e]  <= miss_vmid;
      end
      probes_out <= probes_out + int'(m_miss_valid && m_miss_probe) - probe_returns;
      if (fence_valid) begin
        fences.push_back(fence_now);
        if (fences.size() > FENCE_LOG) fences.pop_front();
      end
      fence_count <= fence_index;
    end
  end

  // VPN bits inside a page of the given size
  function automatic logic [35:0] page_mask(input logic [`DZ_SIZE_W-1:0] size);
    case (size)
      `DZ_SIZE_64K: return (SVNAPOT_EN != 0) ? 36'h0_0000_000F : 36'h0;
      `DZ_SIZE_2M: return 36'h0_0000_01FF;
      `DZ_SIZE_1G: return 36'h0_0003_FFFF;
      `DZ_SIZE_512G: return 36'h0_07FF_FFFF;
      `DZ_SIZE_256T: return 36'hF_FFFF_FFFF;
      default: return 36'h0;
    endcase
  endfunction

  assign credit_any = 4'(m_miss_credit);

  // Entry page at the size a fence compares: the VS-stage leaf for HFENCE.VVMA
  function automatic longint unsigned entry_offset(int i);
    return longint'(page_mask((fence_type == `DZ_FENCE_HVVMA) ? entry_s1_size[i] : entry_size[i]));
  endfunction

  // Entry a fence must clear by the L1 rule, restated apart from the RTL
  // A single page is matched exactly at the entry's size. A range of 2 to 16 pages is widened to
  // the aligned 16-page blocks that hold its first and last page, the block after the last one
  // wrapping to block 0. HFENCE.GVMA, a fence of all addresses and a range over 16 pages match
  // every page of the address space.
  function automatic logic entry_rule(int i);
    longint unsigned offset;
    longint unsigned base;
    longint unsigned first_block;
    longint unsigned last_block;
    longint unsigned block;
    logic space;
    logic reached;
    case (fence_type)
      `DZ_FENCE_SFENCE:
      space = !entry_virt[i] && (fence_asid_all || (!entry_global[i] && (entry_asid[i] == fence_asid)));
      `DZ_FENCE_HVVMA:
      space = entry_virt[i] && (entry_vmid[i] == fence_vmid) &&
          (fence_asid_all || (!entry_global[i] && (entry_asid[i] == fence_asid)));
      `DZ_FENCE_HGVMA: space = entry_virt[i] && (fence_vmid_all || (entry_vmid[i] == fence_vmid));
      default: space = 1'b0;
    endcase
    if (!space) return 1'b0;
    if ((fence_type == `DZ_FENCE_HGVMA) || fence_addr_all || (fence_range > `DZ_FENCE_RANGE_MAX)) begin
      return 1'b1;
    end
    offset = entry_offset(i);
    base   = longint'(entry_vpn[i]) & ~offset;
    if (fence_range <= 1) return (longint'(fence_vpn) & ~offset) == base;
    first_block = longint'(fence_vpn) >> 4;
    last_block = (longint'(fence_vpn) + longint'(fence_range) - 1) >> 4;
    reached = 1'b0;
    for (int b = 0; b < 2; b++) begin
      block = (first_block + b) % (64'd1 << (`DZ_VPN_W - 4));
      if ((b == 0 || last_block != first_block) &&
          (((base >> 4) & ~(offset >> 4)) == (block & ~(offset >> 4)))) begin
        reached = 1'b1;
      end
    end
    return reached;
  endfunction

  // Match single-page fences
  always_comb begin
    fence_one_page = !fence_addr_all && (fence_range <= 1) &&
        ((fence_type == `DZ_FENCE_SFENCE) || (fence_type == `DZ_FENCE_HVVMA));
  end

  // Find the other entries that one lookup could match with the page being filled
  logic [ENTRIES-1:0] fill_meets;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      fill_meets[e] = fill_valid && !fill_slot[e] && lookups_meet(
        entry_virt[e],
        entry_global[e],
        entry_asid[e],
        entry_vmid[e],
        entry_s1bare[e],
        entry_vpn[e],
        entry_size[e],
        fill_virt,
        fill_global,
        fill_asid,
        fill_vmid,
        fill_s1bare,
        fill_vpn,
        fill_size
      );
    end
  end

  // Hold the expected valid bits for the cycle after the fence
  // Evaluate the rule at the clock edge, because an always_comb block does not wake on the entry
  // fields that entry_rule and entry_offset read outside their arguments, and a refilled entry
  // would otherwise keep the result of the page it held before.
  // A fill in the fence cycle takes its victim whatever the fence matched there, and clears every
  // other entry that one lookup could match with the new page.
  always @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      valid_after_reg[i] <= (entry_valid[i] && !entry_rule(
          i
      ) && !fill_meets[i]) || (fill_valid && fill_slot[i]);
      apart_reg[i] <= entry_valid[i] && !fill_meets[i] && ((longint'(fence_vpn) & ~entry_offset(
          i
      )) != (longint'(entry_vpn[i]) & ~entry_offset(
          i
      )));
    end
  end

  // Track open tags
  always @(posedge clk) begin
    if (rst) begin
      tag_open <= '0;
    end else begin
      if (m_rsp_valid) tag_open[m_rsp_tag] <= 1'b0;
      if (s_req_valid && s_req_ready) tag_open[s_req_tag] <= 1'b1;
    end
  end

  // Check returns against sent slots
  always_comb begin
    returns_ok = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (s_ret_valid[s] && !s_ret_probe[s]) begin
        if (slot_state_reg[s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]] != SLOT_SENT) returns_ok = 1'b0;
        for (int t = s + 1; t < NUM_SLICES; t++) begin
          if (s_ret_valid[t] && !s_ret_probe[t] && (s_ret_slot[t*`DZ_SLOT_W+:`DZ_SLOT_W] ==
                                 s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W])) begin
            returns_ok = 1'b0;
          end
        end
      end
    end
  end

  // Whether one lookup can match two entries: the same V (and at V=1 the same VMID and stage-1
  // Bare bit), the same ASID or a global bit on either, and pages that overlap at the larger size
  function automatic logic lookups_meet(
      input logic virt_a, input logic global_a, input logic [`DZ_ASID_W-1:0] asid_a,
      input logic [`DZ_VMID_W-1:0] vmid_a, input logic s1bare_a, input logic [`DZ_VPN_W-1:0] vpn_a,
      input logic [`DZ_SIZE_W-1:0] size_a, input logic virt_b, input logic global_b,
      input logic [`DZ_ASID_W-1:0] asid_b, input logic [`DZ_VMID_W-1:0] vmid_b,
      input logic s1bare_b, input logic [`DZ_VPN_W-1:0] vpn_b, input logic [`DZ_SIZE_W-1:0] size_b);
    return (virt_a == virt_b) && (global_a || global_b || (asid_a == asid_b)) &&
        (!virt_a || ((vmid_a == vmid_b) && (s1bare_a == s1bare_b))) &&
        (((vpn_a ^ vpn_b) & ~{11'h0, page_mask(size_a) | page_mask(size_b)}) == '0);
  endfunction

  // Check that no two valid entries can match one lookup
  always_comb begin
    entries_ok = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if (entry_valid[a] && entry_valid[b] && lookups_meet(
                entry_virt[a],
                entry_global[a],
                entry_asid[a],
                entry_vmid[a],
                entry_s1bare[a],
                entry_vpn[a],
                entry_size[a],
                entry_virt[b],
                entry_global[b],
                entry_asid[b],
                entry_vmid[b],
                entry_s1bare[b],
                entry_vpn[b],
                entry_size[b]
            )) begin
          entries_ok = 1'b0;
        end
      end
    end
  end

  // Check that a fill leaves no other valid entry that one lookup could match with it
  logic [ENTRIES-1:0] fill_duplicates;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      fill_duplicates[e] = entry_valid_next[e] && fill_meets[e];
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_req_ready && !m_rsp_valid && !m_miss_valid &&
                   !fence_ack && !fence_starve && !event_lookup && !event_hit);

  // Requests and responses
  a_tag_not_reused :
  assert property (@(posedge clk) disable iff (rst)
                   s_req_valid && s_req_ready |-> !tag_open[s_req_tag] ||
                   (m_rsp_valid && m_rsp_tag == s_req_tag));
  a_response_has_request :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid |-> tag_open[m_rsp_tag]);
  a_one_response_source :
  assert property (@(posedge clk) disable iff (rst) !(answer_valid && req_accept));
  a_ready_low_while_held :
  assert property (@(posedge clk) disable iff (rst)
                   hold_full && !((probe_state_reg == PROBE_OUT) && !slots_taken) |-> !s_req_ready);
  a_ready_with_probe_out :
  assert property (@(posedge clk) disable iff (rst)
                   hold_full && (probe_state_reg == PROBE_OUT) && !slots_taken && !slot_returned
                   |-> s_req_ready);

  // Lookup results applied one cycle late
  a_claimed_slot_free :
  assert property (@(posedge clk) disable iff (rst)
                   pend_miss_reg && !pend_hold_reg |-> slot_state_reg[pend_slot_reg] == SLOT_FREE);
  a_claimed_hold_empty :
  assert property (@(posedge clk) disable iff (rst)
                   pend_miss_reg && pend_hold_reg |-> !hold_valid_reg);
  a_single_match :
  assert property (@(posedge clk) disable iff (rst) req_lookup |-> $onehot0(lookup_match));
  a_no_overlapping_entries :
  assert property (@(posedge clk) disable iff (rst) entries_ok);
  a_no_duplicate_fill :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> fill_duplicates == '0);
  a_hit_counted :
  assert property (@(posedge clk) disable iff (rst) event_hit |-> event_lookup);

  // Misses and returns
  a_miss_has_credit :
  assert property (@(posedge clk) disable iff (rst) m_miss_valid |-> credit_any[m_miss_slice]);
  a_miss_slot_sent :
  assert property (@(posedge clk) disable iff (rst)
                   m_miss_valid && !m_miss_probe |-> slot_state_reg[m_miss_slot] == SLOT_SENT);
  a_return_to_sent_slot :
  assert property (@(posedge clk) disable iff (rst) returns_ok);

  // Probes of the held miss
  a_probes_at_most_one :
  assert property (@(posedge clk) disable iff (rst) probes_out <= 1);
  a_one_probe_out :
  assert property (@(posedge clk) disable iff (rst)
                   m_miss_valid && m_miss_probe |-> probes_out == 0);
  a_probe_answer_while_out :
  assert property (@(posedge clk) disable iff (rst)
                   probe_returns != 0 |-> probe_returns == 1 && probes_out == 1);
  a_probe_sent_with_slots_taken :
  assert property (@(posedge clk) disable iff (rst) m_miss_valid && m_miss_probe |-> $past(
      slots_taken && hold_full
  ));
  a_held_while_probe_out :
  assert property (@(posedge clk) disable iff (rst)
                   probes_out != 0 |-> hold_full && hold_valid_reg &&
                   (probe_state_next != PROBE_IDLE) && (probe_state_reg == PROBE_OUT));
  a_probe_fallback_has_cause :
  assert property (@(posedge clk) disable iff (rst) probe_fall_ok);
  a_held_tag_in_no_slot :
  assert property (@(posedge clk) disable iff (rst) hold_valid_reg |-> held_tag_alone);
  a_probe_answer_from_hold :
  assert property (@(posedge clk) disable iff (rst)
                   answer_hold |-> answer_valid && (probe_state_reg == PROBE_BACK) && hold_full);

  // Fences
  a_fence_acked :
  assert property (@(posedge clk) disable iff (rst) fence_valid |=> fence_ack);
  a_ack_has_fence :
  assert property (@(posedge clk) disable iff (rst) fence_ack |-> $past(fence_valid));
  a_fence_beats_fill :
  assert property (@(posedge clk) disable iff (rst) fill_valid |-> !answer_fenced_now);
  a_fence_answer_not_restarted :
  assert property (@(posedge clk) disable iff (rst)
                   answer_valid && fence_valid |-> !answer_fenced_now && answer_released);
  a_answer_releases_entry :
  assert property (@(posedge clk) disable iff (rst) answer_valid |-> answer_released);
  c_answer_in_fence_cycle :
  cover property (@(posedge clk) disable iff (rst) answer_valid && fence_valid);
  c_fill_in_fence_cycle :
  cover property (@(posedge clk) disable iff (rst) fill_valid && fence_valid);
  c_probe_answer_in_fence_cycle :
  cover property (@(posedge clk) disable iff (rst) answer_hold && fence_valid);
  a_fence_clears_by_rule :
  assert property (@(posedge clk) disable iff (rst) fence_valid |=> entry_valid == valid_after_reg);
  a_single_page_fence_exact :
  assert property (@(posedge clk) disable iff (rst)
                   fence_valid && fence_one_page |=> (entry_valid & apart_reg) == apart_reg);

  // Answer epochs and restarts
  a_miss_epoch_counts_fences :
  assert property (@(posedge clk) disable iff (rst)
                   m_miss_valid |-> m_miss_epoch == fence_count[`DZ_EPOCH_W-1:0]);
  a_answer_epoch_in_window :
  assert property (@(posedge clk) disable iff (rst) window_ok);
  a_epoch_difference_below_half :
  assert property (@(posedge clk) disable iff (rst) epochs_ok);
  a_answer_after_covering_fences :
  assert property (@(posedge clk) disable iff (rst) answer_ok);
  a_restart_has_covering_fence :
  assert property (@(posedge clk) disable iff (rst) restart_ok);
  a_fence_log_long_enough :
  assert property (@(posedge clk) disable iff (rst) log_ok);
  a_starve_after_restarts :
  assert property (@(posedge clk) disable iff (rst) fence_starve |-> starve_ok);

endmodule

bind dz_l1_tlb dz_l1_tlb_chk #(
    .ENTRIES(ENTRIES),
    .TAG_W(TAG_W),
    .NUM_SLICES(NUM_SLICES),
    .SVNAPOT_EN(SVNAPOT_EN),
    .STARVE_LIMIT(STARVE_LIMIT)
) checker_l1 (
    .clk(clk),
    .rst(rst),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_tag(s_req_tag),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_tag(m_rsp_tag),
    .m_miss_valid(m_miss_valid),
    .m_miss_slice(m_miss_slice),
    .m_miss_slot(m_miss_slot),
    .m_miss_vpn(m_miss_vpn),
    .m_miss_virt(m_miss_virt),
    .m_miss_ctx(m_miss_ctx),
    .m_miss_epoch(m_miss_epoch),
    .m_miss_probe(m_miss_probe),
    .m_miss_credit(m_miss_credit),
    .s_ret_valid(s_ret_valid),
    .s_ret_slot(s_ret_slot),
    .s_ret_fault(s_ret_fault),
    .s_ret_size(s_ret_size),
    .s_ret_s1_size(s_ret_s1_size),
    .s_ret_epoch(s_ret_epoch),
    .s_ret_probe(s_ret_probe),
    .s_ret_absent(s_ret_absent),
    .fence_valid(fence_valid),
    .fence_type(fence_type),
    .fence_vpn(fence_vpn),
    .fence_addr_all(fence_addr_all),
    .fence_range(fence_range),
    .fence_asid(fence_asid),
    .fence_asid_all(fence_asid_all),
    .fence_vmid(fence_vmid),
    .fence_vmid_all(fence_vmid_all),
    .fence_ack(fence_ack),
    .fence_starve(fence_starve),
    .event_lookup(event_lookup),
    .event_hit(event_hit),
    .req_accept(req_accept),
    .req_lookup(req_lookup),
    .lookup_match(lookup_match),
    .answer_valid(answer_valid),
    .answer_slot(slots.answer_slot),
    .answer_hold(slots.answer_hold),
    .fill_valid(fill_valid),
    .fill_vpn(fill_vpn),
    .fill_size(fill_size),
    .fill_virt(fill_virt),
    .fill_asid(fill_asid),
    .fill_vmid(fill_vmid),
    .fill_s1bare(fill_s1bare),
    .fill_global(fill_global),
    .fill_slot(array.victim),
    .entry_valid_next(array.valid_next),
    .hold_full(hold_full),
    .hold_valid_reg(slots.hold_valid_reg),
    .probe_state_reg(slots.probe_state_reg),
    .probe_state_next(slots.probe_state_next),
    .hold_req(slots.hold_req_reg),
    .slot_req(slots.slot_req_reg),
    .slot_state_reg(slots.slot_state_reg),
    .slot_state_next(slots.slot_state_next),
    .slot_covered(slots.fences.slot_covered),
    .slot_fenced(slots.fences.fenced),
    .slot_need(slots.fences.class_need),
    .pend_miss_reg(slots.pend_miss_reg),
    .pend_hold_reg(slots.pend_hold_reg),
    .pend_slot_reg(slots.pend_slot_reg),
    .entry_valid(array.valid_reg),
    .entry_virt(array.virt_reg),
    .entry_global(array.global_reg),
    .entry_s1bare(array.s1bare_reg),
    .entry_vpn(array.vpn_reg),
    .entry_size(array.size_reg),
    .entry_s1_size(array.s1_size_reg),
    .entry_asid(array.asid_reg),
    .entry_vmid(array.vmid_reg)
);
