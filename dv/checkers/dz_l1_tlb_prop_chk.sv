// L1 TLB fence, response and bound properties

`include "dz_defs.vh"

module dz_l1_tlb_prop_chk #(
    parameter integer TAG_W = 6,
    parameter integer NUM_SLICES = 4,
    parameter integer RET_BOUND = 16,
    parameter integer CREDIT_BOUND = 8
) (
    input wire clk,
    input wire rst,

    input wire                 s_req_valid,
    input wire                 s_req_ready,
    input wire [ `DZ_VA_W-1:0] s_req_va,
    input wire                 s_req_virt,
    input wire [    TAG_W-1:0] s_req_tag,
    input wire [`DZ_CTX_W-1:0] ctx,

    input wire                   m_rsp_valid,
    input wire [      TAG_W-1:0] m_rsp_tag,
    input wire [`DZ_FAULT_W-1:0] m_rsp_fault,
    input wire [  `DZ_PPN_W-1:0] m_rsp_ppn,
    input wire [ `DZ_SIZE_W-1:0] m_rsp_size,
    input wire [ `DZ_PBMT_W-1:0] m_rsp_pbmt,

    input wire                   m_miss_valid,
    input wire [`DZ_SLICE_W-1:0] m_miss_slice,
    input wire [ `DZ_SLOT_W-1:0] m_miss_slot,
    input wire [  `DZ_VPN_W-1:0] m_miss_vpn,
    input wire                   m_miss_virt,
    input wire [ `DZ_SNAP_W-1:0] m_miss_ctx,
    input wire                   m_miss_probe,
    input wire [ NUM_SLICES-1:0] m_miss_credit,

    input wire [            NUM_SLICES-1:0] s_ret_valid,
    input wire [ NUM_SLICES*`DZ_SLOT_W-1:0] s_ret_slot,
    input wire [NUM_SLICES*`DZ_FAULT_W-1:0] s_ret_fault,
    input wire [  NUM_SLICES*`DZ_PPN_W-1:0] s_ret_ppn,
    input wire [ NUM_SLICES*`DZ_SIZE_W-1:0] s_ret_size,
    input wire [ NUM_SLICES*`DZ_PBMT_W-1:0] s_ret_pbmt,
    input wire [            NUM_SLICES-1:0] s_ret_global,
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
    input wire                         fence_vmid_all
);

  `include "dz_fence_cover.svh"

  localparam integer TAGS = 1 << TAG_W;
  localparam integer SLOTS = 1 << `DZ_SLOT_W;
  localparam integer HOLD = SLOTS;
  localparam integer FENCE_LOG = 256;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam integer EPOCHS = 1 << `DZ_EPOCH_W;

  // Bound on the answer to a request with no fence in its life, from the L1 TLB section of the
  // microarchitecture: the request waits in the holding register for the first of four slots to
  // answer, then takes a slot of its own. A slot round trip is a credit wait, the send, the
  // slice's answer, and one answer per cycle among four slots.
  localparam integer ROUND_TRIP = CREDIT_BOUND + RET_BOUND + SLOTS + 2;
  localparam integer RSP_BOUND = 2 * ROUND_TRIP + 4;

  typedef struct packed {
    logic                  virt;
    logic                  s1bare;
    logic                  global_page;
    logic [`DZ_ASID_W-1:0] asid;
    logic [`DZ_VMID_W-1:0] vmid;
    logic [`DZ_VPN_W-1:0]  base;
    logic [`DZ_SIZE_W-1:0] size;
    logic [`DZ_PPN_W-1:0]  ppn;
    logic [`DZ_PBMT_W-1:0] pbmt;
  } key_t;

  typedef struct packed {
    logic                  s1bare;
    logic [`DZ_ASID_W-1:0] asid;
    logic [`DZ_VMID_W-1:0] vmid;
  } space_t;

  typedef struct packed {
    logic [`DZ_VPN_W-1:0]  vpn;
    logic [`DZ_SIZE_W-1:0] s1_size;
    longint                sent;
    longint                epoch;
    longint                dead;
  } life_t;

  typedef struct packed {
    logic [`DZ_FENCE_TYPE_W-1:0]  kind;
    logic [`DZ_VPN_W-1:0]         vpn;
    logic                         addr_all;
    logic [`DZ_FENCE_RANGE_W-1:0] range;
    logic [`DZ_ASID_W-1:0]        asid;
    logic                         asid_all;
    logic [`DZ_VMID_W-1:0]        vmid;
    logic                         vmid_all;
    longint                       at;
    longint                       index;
  } fence_t;

  // Checker state
  longint                 cycle;
  longint                 fence_count;
  life_t                  lives               [     key_t];
  fence_t                 fences              [         $];
  logic   [     TAGS-1:0] tag_open;
  logic   [`DZ_VPN_W-1:0] tag_vpn             [      TAGS];
  logic                   tag_virt            [      TAGS];
  space_t                 tag_space           [      TAGS];
  int                     tag_age             [      TAGS];
  logic   [     TAGS-1:0] tag_excused;
  logic   [      SLOTS:0] slot_out;
  longint                 slot_sent           [   SLOTS+1];
  logic   [`DZ_VPN_W-1:0] slot_vpn            [   SLOTS+1];
  logic                   slot_virt           [   SLOTS+1];
  space_t                 slot_space          [   SLOTS+1];
  int                     credit_wait         [NUM_SLICES];
  int                     answers_matched;
  int                     answers_after_fence;
  logic                   rsp_checked;
  logic                   rsp_stale;
  logic                   rsp_late;

  // Address space of a request, from the core's context
  function automatic space_t space_of_context(logic virt, logic [`DZ_CTX_W-1:0] c);
    space_t space;
    space.s1bare = virt && (c[`DZ_CTX_VSATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_BARE);
    space.asid = virt ? c[`DZ_CTX_VSATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W] :
        c[`DZ_CTX_SATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
    space.vmid = virt ? c[`DZ_CTX_HGATP_LO+`DZ_ATP_VMID_LO+:`DZ_VMID_W] : '0;
    return space;
  endfunction

  // Address space of a miss, from its snapshot
  function automatic space_t space_of_snapshot(logic virt, logic [`DZ_SNAP_W-1:0] c);
    space_t space;
    space.s1bare = virt && (c[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_BARE);
    space.asid   = c[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
    space.vmid   = virt ? c[`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W] : '0;
    return space;
  endfunction

  // Key of a translation as the L1 may hold it
  function automatic key_t key_of(logic virt, space_t space, logic global_page,
                                  logic [`DZ_VPN_W-1:0] vpn, logic [`DZ_SIZE_W-1:0] size,
                                  logic [`DZ_PPN_W-1:0] ppn, logic [`DZ_PBMT_W-1:0] pbmt);
    key_t key;
    logic [`DZ_VPN_W-1:0] offset = dz_cover_offset(size);
    key.virt = virt;
    key.s1bare = space.s1bare;
    key.global_page = global_page && !key.s1bare;
    key.asid = (key.global_page || key.s1bare) ? '0 : space.asid;
    key.vmid = space.vmid;
    key.base = vpn & ~offset;
    key.size = size;
    key.ppn = ppn & ~offset[`DZ_PPN_W-1:0];
    key.pbmt = pbmt;
    return key;
  endfunction

  function automatic logic covers(fence_t f, key_t key, life_t life);
    return dz_fence_covers(
        f.kind,
        f.vpn,
        f.addr_all,
        f.range,
        f.asid,
        f.asid_all,
        f.vmid,
        f.vmid_all,
        key.virt,
        key.s1bare,
        key.global_page,
        key.asid,
        key.vmid,
        life.vpn,
        (f.kind == `DZ_FENCE_HVVMA) ? life.s1_size : key.size
    );
  endfunction

  // Check that every candidate for a response was removed by an acknowledged fence
  function automatic logic stale_answer(logic [TAG_W-1:0] tag);
    key_t key;
    int found = 0;
    int dead = 0;
    longint fence_at = 0;
    for (int g = 0; g < 2; g++) begin
      key = key_of(tag_virt[tag], tag_space[tag], g[0], tag_vpn[tag], m_rsp_size, m_rsp_ppn,
                   m_rsp_pbmt);
      if ((g == 1) && key.s1bare) continue;
      if (lives.exists(key)) begin
        found++;
        if (lives[key].dead < cycle - 1) begin
          dead++;
          fence_at = lives[key].dead;
        end
      end
    end
    if (found != 0) answers_matched++;
    if (fence_at != 0) answers_after_fence++;
    if ((found != 0) && (found == dead)) begin
      $display("dz_l1_tlb_prop_chk: %m tag %0d vpn %h ppn %h size %0d answered in cycle %0d", tag,
               tag_vpn[tag], m_rsp_ppn, m_rsp_size, cycle);
      $display("dz_l1_tlb_prop_chk: a fence in cycle %0d covers it", fence_at);
    end
    return (found != 0) && (found == dead);
  endfunction

  // Answer epoch without wrap, near the fences this L1 has applied
  function automatic longint unwrap_epoch(logic [`DZ_EPOCH_W-1:0] epoch);
    longint offset = longint'((epoch - fence_count[`DZ_EPOCH_W-1:0]) & (EPOCHS - 1));
    return fence_count + ((offset >= EPOCHS / 2) ? offset - EPOCHS : offset);
  endfunction

  // Entry of a return: its slot, or the holding register for a probe answer
  function automatic int entry_of_return(int s);
    return s_ret_probe[s] ? HOLD : int'(s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]);
  endfunction

  // Record a slice answer with the first fence after its send that covers it and is not already
  // behind the answer's epoch. An absent probe answer carries no translation.
  function automatic void record_return(int s);
    int k = entry_of_return(s);
    key_t key;
    life_t life;
    if (s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W] != `DZ_FAULT_NONE) return;
    if (s_ret_probe[s] && s_ret_absent[s]) return;
    key = key_of(
        slot_virt[k],
        slot_space[k],
        s_ret_global[s],
        slot_vpn[k],
        s_ret_size[s*`DZ_SIZE_W+:`DZ_SIZE_W],
        s_ret_ppn[s*`DZ_PPN_W+:`DZ_PPN_W],
        s_ret_pbmt[s*`DZ_PBMT_W+:`DZ_PBMT_W]
    );
    life.vpn = slot_vpn[k];
    life.s1_size = s_ret_s1_size[s*`DZ_SIZE_W+:`DZ_SIZE_W];
    life.sent = slot_sent[k];
    life.epoch = unwrap_epoch(s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W]);
    life.dead = NEVER;
    foreach (fences[i]) begin
      if ((fences[i].at > life.sent) && (fences[i].index > life.epoch) && (life.dead == NEVER) &&
          covers(
              fences[i], key, life
          )) begin
        life.dead = fences[i].at;
      end
    end
    // Keep the record that shows the translation still valid. A miss sent before a fence may now
    // return a translation taken after it, while a later miss returned an older copy.
    if (!lives.exists(
            key
        ) || (life.dead == NEVER) ||
            ((lives[key].dead != NEVER) && (lives[key].sent <= life.sent))) begin
      lives[key] = life;
    end
  endfunction

  // Apply a fence to every recorded translation
  function automatic void record_fence();
    fence_t f;
    f.kind = fence_type;
    f.vpn = fence_vpn;
    f.addr_all = fence_addr_all;
    f.range = fence_range;
    f.asid = fence_asid;
    f.asid_all = fence_asid_all;
    f.vmid = fence_vmid;
    f.vmid_all = fence_vmid_all;
    f.at = cycle;
    f.index = fence_count + 1;
    fences.push_back(f);
    if (fences.size() > FENCE_LOG) void'(fences.pop_front());
    foreach (lives[key]) begin
      if ((lives[key].dead == NEVER) && (lives[key].sent < cycle) &&
          (f.index > lives[key].epoch) && covers(
              f, key, lives[key]
          )) begin
        lives[key].dead = cycle;
      end
    end
  endfunction

  // Check whether the environment is slower than the bound assumes or sends a fence
  function automatic logic slow_now();
    logic slow = fence_valid;
    logic [SLOTS:0] returning = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (s_ret_valid[s]) returning[entry_of_return(s)] = 1'b1;
    end
    for (int k = 0; k <= SLOTS; k++) begin
      if (slot_out[k] && !returning[k] && (cycle - slot_sent[k] >= RET_BOUND)) slow = 1'b1;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (!m_miss_credit[s] && (credit_wait[s] >= CREDIT_BOUND)) slow = 1'b1;
    end
    return slow;
  endfunction

  // Evaluate the cycle, then track requests, slots, returns and fences. The verdicts are
  // registered, so the assertions below see them one cycle after the response.
  always @(posedge clk) begin
    logic slow;
    if (rst) begin
      lives.delete();
      fences.delete();
      fence_count = 0;
      tag_open <= '0;
      tag_excused <= '0;
      slot_out <= '0;
      rsp_checked <= 1'b0;
      rsp_stale <= 1'b0;
      rsp_late <= 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) credit_wait[s] <= 0;
    end else begin
      slow = slow_now();
      rsp_checked <= m_rsp_valid && (m_rsp_fault == `DZ_FAULT_NONE) && tag_open[m_rsp_tag];
      rsp_stale <= m_rsp_valid && (m_rsp_fault == `DZ_FAULT_NONE) && tag_open[m_rsp_tag] &&
          stale_answer(
          m_rsp_tag
      );
      rsp_late <= 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        if (tag_open[t] && !tag_excused[t] && !slow && (tag_age[t] >= RSP_BOUND)) begin
          rsp_late <= 1'b1;
        end
        tag_age[t] <= tag_age[t] + 1;
        if (slow) tag_excused[t] <= 1'b1;
      end
      if (m_rsp_valid) tag_open[m_rsp_tag] <= 1'b0;
      if (s_req_valid && s_req_ready) begin
        tag_open[s_req_tag] <= 1'b1;
        tag_vpn[s_req_tag] <= s_req_va[`DZ_VPN_W+`DZ_OFFSET_W-1:`DZ_OFFSET_W];
        tag_virt[s_req_tag] <= s_req_virt;
        tag_space[s_req_tag] <= space_of_context(s_req_virt, ctx);
        tag_age[s_req_tag] <= 0;
        tag_excused[s_req_tag] <= slow;
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        credit_wait[s] <= m_miss_credit[s] ? 0 : credit_wait[s] + 1;
        if (s_ret_valid[s]) begin
          record_return(s);
          slot_out[entry_of_return(s)] <= 1'b0;
        end
      end
      if (m_miss_valid) begin
        automatic int e = m_miss_probe ? HOLD : int'(m_miss_slot);
        slot_out[e]   <= 1'b1;
        slot_sent[e]  <= cycle;
        slot_vpn[e]   <= m_miss_vpn;
        slot_virt[e]  <= m_miss_virt;
        slot_space[e] <= space_of_snapshot(m_miss_virt, m_miss_ctx);
      end
      if (fence_valid) begin
        record_fence();
        fence_count = fence_count + 1;
      end
    end
    cycle <= cycle + 1;
  end

  initial cycle = 0;

  final begin
    $display("dz_l1_tlb_prop_chk: %m %0d answers matched a returned translation", answers_matched);
    $display("dz_l1_tlb_prop_chk: %m %0d of them matched one that a fence had covered",
             answers_after_fence);
  end

  // Properties
  a_no_stale_after_fence :
  assert property (@(posedge clk) disable iff (rst) rsp_checked |-> !rsp_stale);
  a_response_has_request :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid |-> tag_open[m_rsp_tag]);
  a_response_in_bound :
  assert property (@(posedge clk) disable iff (rst) !rsp_late);

endmodule

bind dz_l1_tlb dz_l1_tlb_prop_chk #(
    .TAG_W(TAG_W),
    .NUM_SLICES(NUM_SLICES)
) checker_l1_prop (
    .clk(clk),
    .rst(rst),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_va(s_req_va),
    .s_req_virt(s_req_virt),
    .s_req_tag(s_req_tag),
    .ctx(ctx),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_tag(m_rsp_tag),
    .m_rsp_fault(m_rsp_fault),
    .m_rsp_ppn(m_rsp_ppn),
    .m_rsp_size(m_rsp_size),
    .m_rsp_pbmt(m_rsp_pbmt),
    .m_miss_valid(m_miss_valid),
    .m_miss_slice(m_miss_slice),
    .m_miss_slot(m_miss_slot),
    .m_miss_vpn(m_miss_vpn),
    .m_miss_virt(m_miss_virt),
    .m_miss_ctx(m_miss_ctx),
    .m_miss_probe(m_miss_probe),
    .m_miss_credit(m_miss_credit),
    .s_ret_valid(s_ret_valid),
    .s_ret_slot(s_ret_slot),
    .s_ret_fault(s_ret_fault),
    .s_ret_ppn(s_ret_ppn),
    .s_ret_size(s_ret_size),
    .s_ret_pbmt(s_ret_pbmt),
    .s_ret_global(s_ret_global),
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
    .fence_vmid_all(fence_vmid_all)
);
