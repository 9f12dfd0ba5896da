// L2 slice fence, response and bound properties

`include "dz_defs.vh"

module dz_l2_slice_prop_chk #(
    parameter integer MEM_BOUND  = 12,
    parameter integer LIVE_LIMIT = 2,
    parameter integer HISTORY    = 32
) (
    input wire clk,
    input wire rst,

    input wire                   s_req_valid,
    input wire                   s_req_ready,
    input wire [   `DZ_PORT_W:0] s_req_entry,
    input wire [ `DZ_PORT_W-1:0] s_req_port,
    input wire [ `DZ_SLOT_W-1:0] s_req_slot,
    input wire                   s_req_probe,
    input wire [  `DZ_VPN_W-1:0] s_req_vpn,
    input wire                   s_req_virt,
    input wire [ `DZ_SNAP_W-1:0] s_req_ctx,
    input wire [`DZ_EPOCH_W-1:0] s_req_epoch,

    input wire                s_release_valid,
    input wire [`DZ_PORT_W:0] s_release_entry,
    input wire                s_retry_valid,
    input wire [`DZ_PORT_W:0] s_retry_entry,

    input wire                   m_ret_valid,
    input wire [ `DZ_PORT_W-1:0] m_ret_port,
    input wire [ `DZ_SLOT_W-1:0] m_ret_slot,
    input wire                   m_ret_probe,
    input wire                   m_ret_absent,
    input wire [`DZ_FAULT_W-1:0] m_ret_fault,
    input wire [  `DZ_PPN_W-1:0] m_ret_ppn,
    input wire [ `DZ_SIZE_W-1:0] m_ret_size,
    input wire                   m_ret_fill,
    input wire                   m_ret_global,
    input wire [ `DZ_SIZE_W-1:0] m_ret_s1_size,
    input wire [`DZ_EPOCH_W-1:0] m_ret_epoch,
    input wire                   done_answer,

    input wire                         s_fence_valid,
    input wire [ `DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input wire [        `DZ_VPN_W-1:0] s_fence_vpn,
    input wire                         s_fence_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] s_fence_range,
    input wire [       `DZ_ASID_W-1:0] s_fence_asid,
    input wire                         s_fence_asid_all,
    input wire [       `DZ_VMID_W-1:0] s_fence_vmid,
    input wire                         s_fence_vmid_all,
    input wire                         s_fence_ack,

    input wire                      m_axi_awvalid,
    input wire                      m_axi_arvalid,
    input wire                      m_axi_arready,
    input wire [  `DZ_AXI_ID_W-1:0] m_axi_arid,
    input wire                      m_axi_rvalid,
    input wire                      m_axi_rready,
    input wire [  `DZ_AXI_ID_W-1:0] m_axi_rid,
    input wire [`DZ_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [               1:0] m_axi_rresp
);

  `include "dz_fence_cover.svh"

  localparam integer SLOTS = (1 << `DZ_SLOT_W) + 1;
  localparam integer PROBE_SLOT = 1 << `DZ_SLOT_W;
  localparam integer PORTS = 1 << `DZ_PORT_W;
  localparam integer IDS = 1 << `DZ_AXI_ID_W;
  localparam integer SIZES = 6;
  localparam integer FENCE_LOG = 64;

  // Answer bound for a V=0 request with no fence and no A/D update in its life and memory
  // answering within MEM_BOUND cycles of the read address, from the slice budgets of the
  // microarchitecture: three pipeline stages to the miss, four cycles to issue the first read,
  // four PTE reads of Sv48 (five of Sv57) at the memory latency plus four cycles each, and the
  // fill through the pipeline onto the return register. A merged request waits for one walk and
  // then walks, and the walk it waits for is taken to be of its own mode, since a page merges only
  // within one address space.
  localparam integer WALK_BOUND = 3 + 4 + 4 * (MEM_BOUND + 4) + 4;
  localparam integer RSP_BOUND = 2 * WALK_BOUND;
  localparam integer RSP_BOUND_SV57 = 2 * (WALK_BOUND + MEM_BOUND + 4);

  typedef struct {
    logic [`DZ_PORT_W:0]   entry;
    logic [`DZ_PORT_W-1:0] port;
    int slot;
    longint                at;
  } taken_t;

  typedef struct {
    logic [`DZ_FENCE_TYPE_W-1:0]  kind;
    logic [`DZ_VPN_W-1:0]         vpn;
    logic                         addr_all;
    logic [`DZ_FENCE_RANGE_W-1:0] range;
    logic [`DZ_ASID_W-1:0]        asid;
    logic                         asid_all;
    logic [`DZ_VMID_W-1:0]        vmid;
    logic                         vmid_all;
    longint                       arrived;
    longint                       acked;
    longint                       index;
  } fence_t;

  // Checker state
  longint cycle;
  fence_t fences[$];
  int acks_seen;
  longint acks_total;
  longint arrivals_total;
  longint leaf_read[SIZES][logic [`DZ_PPN_W-1:0]];
  taken_t taken[$];
  logic [SLOTS-1:0] slot_live[PORTS];
  longint slot_at[PORTS][SLOTS];
  logic [`DZ_VPN_W-1:0] slot_vpn[PORTS][SLOTS];
  logic slot_virt[PORTS][SLOTS];
  logic slot_s1bare[PORTS][SLOTS];
  logic [`DZ_ASID_W-1:0] slot_asid[PORTS][SLOTS];
  logic [`DZ_VMID_W-1:0] slot_vmid[PORTS][SLOTS];
  logic slot_excused[PORTS][SLOTS];
  logic slot_sv57[PORTS][SLOTS];
  logic [IDS-1:0] read_open;
  longint read_at[IDS];
  int live_count;
  int answers_checked;
  int answers_after_fence;
  int answers_timed;
  int fills_checked;
  logic stale;
  logic epoch_wrong;
  logic unrequested;
  logic bad_disposition;
  logic late;
  logic done_answer_reg;
  logic fill_wrong;
  logic [SLOTS-1:0] slot_retried[PORTS];
  longint slot_epoch[PORTS][SLOTS];

  // Match size of a translation for a fence type
  function automatic logic [`DZ_SIZE_W-1:0] match_size(fence_t f);
    return (f.kind == `DZ_FENCE_HVVMA) ? m_ret_s1_size : m_ret_size;
  endfunction

  // Check that a fence covers the answer in the bus's slot, judged at a page size
  function automatic logic answer_covered(fence_t f, int p, int k, logic [`DZ_SIZE_W-1:0] size);
    return dz_fence_covers(
        f.kind,
        f.vpn,
        f.addr_all,
        f.range,
        f.asid,
        f.asid_all,
        f.vmid,
        f.vmid_all,
        slot_virt[p][k],
        slot_s1bare[p][k],
        m_ret_global,
        slot_asid[p][k],
        slot_vmid[p][k],
        slot_vpn[p][k],
        size
    );
  endfunction

  // Widen the answer epoch to a stream index, the latest acknowledged fence it can name
  function automatic longint answer_index();
    logic [`DZ_EPOCH_W-1:0] behind = acks_total[`DZ_EPOCH_W-1:0] - m_ret_epoch;
    return acks_total - longint'(behind);
  endfunction

  // Check that an answer carries a covered translation taken from memory before a covering fence
  // that its epoch counts. HFENCE.VVMA is left out, because the G stage of a combined translation
  // may legally come from a nested TLB entry older than that fence. An HFENCE.GVMA of a range
  // covers a two-stage translation only through the guest-physical pages its walk translated,
  // which the answer does not carry, so it is judged here for G-stage-only translations alone.
  function automatic logic stale_answer();
    int p = int'(m_ret_port);
    int k = m_ret_probe ? PROBE_SLOT : int'(m_ret_slot);
    longint since = -1;
    longint counted = answer_index();
    logic [`DZ_PPN_W-1:0] base;
    logic [`DZ_VPN_W-1:0] offset;
    foreach (fences[i]) begin
      if ((fences[i].index <= counted) && (fences[i].kind != `DZ_FENCE_HVVMA) &&
          !((fences[i].kind == `DZ_FENCE_HGVMA) && !fences[i].addr_all && !slot_s1bare[p][k]) &&
          answer_covered(
              fences[i], p, k, match_size(fences[i])
          )) begin
        since = fences[i].arrived;
      end
    end
    if (since < 0) return 1'b0;
    answers_after_fence++;
    if (m_ret_size >= SIZES) return 1'b1;

    // Accept a read of a leaf of the answer's size or larger, since at V=1 the G-stage leaf can
    // be larger than the page answered
    for (int z = int'(m_ret_size); z < SIZES; z++) begin
      offset = dz_cover_offset(z[`DZ_SIZE_W-1:0]);
      base   = m_ret_ppn & ~offset[`DZ_PPN_W-1:0];
      if (leaf_read[z].exists(base) && (leaf_read[z][base] >= since)) return 1'b0;
    end
    $display("dz_l2_slice_prop_chk: %m port %0d slot %0d vpn %h ppn %h size %0d in cycle %0d", p,
             k, slot_vpn[p][k], m_ret_ppn, m_ret_size, cycle);
    $display("dz_l2_slice_prop_chk: no PTE with that page was read since the fence of cycle %0d",
             since);
    return 1'b1;
  endfunction

  // Widen a request epoch to the latest acknowledged fence count it can name
  // The L1 counts a fence only after every slice has acknowledged it, so the epoch is never
  // ahead of the acknowledgements. An epoch that wrapped is widened too far, which only narrows
  // the fences the check below considers.
  function automatic longint request_index(logic [`DZ_EPOCH_W-1:0] epoch);
    logic [`DZ_EPOCH_W-1:0] behind = acks_total[`DZ_EPOCH_W-1:0] - epoch;
    return acks_total - longint'(behind);
  endfunction

  // Check that a walk answer with fill set has no fence that makes its miss stale. Such a fence
  // entered after the request epoch and before the completion's own epoch, and covers the miss
  // at every address, or is an address SFENCE.VMA or HFENCE.VVMA that overlaps its leaf page.
  // An address HFENCE.GVMA is left to the walk marks. A miss older than the history is stale.
  function automatic logic stale_fill();
    int p = int'(m_ret_port);
    int k = m_ret_probe ? PROBE_SLOT : int'(m_ret_slot);
    longint counted = answer_index();
    if (counted - slot_epoch[p][k] > HISTORY) begin
      $display("dz_l2_slice_prop_chk: %m port %0d slot %0d fills after %0d fences", p, k,
               counted - slot_epoch[p][k]);
      return 1'b1;
    end
    foreach (fences[i]) begin
      if ((fences[i].index > slot_epoch[p][k]) && (fences[i].index <= counted) &&
          (fences[i].addr_all || (fences[i].kind != `DZ_FENCE_HGVMA)) && answer_covered(
              fences[i], p, k, slot_virt[p][k] ? m_ret_s1_size : m_ret_size
          )) begin
        $display("dz_l2_slice_prop_chk: %m port %0d slot %0d vpn %h fills past fence %0d", p, k,
                 slot_vpn[p][k], fences[i].index);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Record a valid leaf PTE for every page size its PPN is aligned to. A NAPOT leaf carries
  // 1000 in PPN bits 3 to 0, so its 64 KiB base is taken without them.
  function automatic void record_read();
    logic [`DZ_PPN_W-1:0] ppn = m_axi_rdata[`DZ_PTE_PPN_HI:`DZ_PTE_PPN_LO];
    logic [`DZ_VPN_W-1:0] mask;
    logic leaf = m_axi_rdata[`DZ_PTE_V] && (m_axi_rdata[`DZ_PTE_R] || m_axi_rdata[`DZ_PTE_X]);
    if (!leaf) return;
    leaf_read[0][ppn] = cycle;
    if (m_axi_rdata[`DZ_PTE_N]) leaf_read[1][ppn&~44'hF] = cycle;
    for (int z = 2; z < SIZES; z++) begin
      mask = dz_cover_offset(z[`DZ_SIZE_W-1:0]);
      if ((ppn & mask[`DZ_PPN_W-1:0]) == 0) leaf_read[z][ppn] = cycle;
    end
  endfunction

  // Check whether the environment is outside the assumptions of the bound
  function automatic logic slow_now();
    logic slow = s_fence_valid || m_axi_awvalid || (live_count > LIVE_LIMIT);
    if (m_axi_arvalid && !m_axi_arready) slow = 1'b1;
    if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) slow = 1'b1;
    for (int i = 0; i < IDS; i++) begin
      if (read_open[i] && !(m_axi_rvalid && (m_axi_rid == i)) &&
          (cycle - read_at[i] >= MEM_BOUND)) begin
        slow = 1'b1;
      end
    end
    return slow;
  endfunction

  // Evaluate the cycle, then track requests, dispositions, answers, reads and fences. The
  // verdicts are registered, so the assertions below see them one cycle later.
  always @(posedge clk) begin
    logic slow;
    int   p;
    int   k;
    if (rst) begin
      fences.delete();
      for (int z = 0; z < SIZES; z++) leaf_read[z].delete();
      acks_seen = 0;
      acks_total = 0;
      arrivals_total = 0;
      epoch_wrong <= 1'b0;
      taken.delete();
      for (int i = 0; i < PORTS; i++) slot_live[i] <= '0;
      read_open <= '0;
      live_count = 0;
      stale <= 1'b0;
      unrequested <= 1'b0;
      bad_disposition <= 1'b0;
      late <= 1'b0;
      done_answer_reg <= 1'b0;
      fill_wrong <= 1'b0;
      for (int i = 0; i < PORTS; i++) slot_retried[i] <= '0;
    end else begin
      slow = slow_now();
      done_answer_reg <= done_answer;

      // Judge the answer and the dispositions
      stale <= 1'b0;
      epoch_wrong <= 1'b0;
      unrequested <= 1'b0;
      bad_disposition <= 1'b0;
      late <= 1'b0;
      fill_wrong <= 1'b0;
      if (m_ret_valid) begin
        epoch_wrong <= m_ret_epoch != acks_total[`DZ_EPOCH_W-1:0];
        p = int'(m_ret_port);
        k = m_ret_probe ? PROBE_SLOT : int'(m_ret_slot);
        if (!slot_live[p][k]) begin
          unrequested <= 1'b1;
        end else begin
          answers_checked++;
          if (m_ret_fault == `DZ_FAULT_NONE && !m_ret_absent) stale <= stale_answer();
          if (done_answer_reg && m_ret_fill) begin
            fills_checked++;
            fill_wrong <= stale_fill();
          end
          if (!slot_excused[p][k]) answers_timed++;
          slot_live[p][k] <= 1'b0;
          slot_retried[p][k] <= 1'b0;
          live_count--;
        end
      end
      if (s_release_valid || s_retry_valid) begin
        if ((taken.size() == 0) || (s_release_valid && s_retry_valid)) begin
          bad_disposition <= 1'b1;
        end else begin
          taken_t t;
          t = taken.pop_front();
          if ((s_release_valid ? s_release_entry : s_retry_entry) != t.entry) begin
            bad_disposition <= 1'b1;
          end
          if (s_retry_valid) begin
            if (!slot_live[t.port][t.slot]) bad_disposition <= 1'b1;
            slot_live[t.port][t.slot] <= 1'b0;
            slot_retried[t.port][t.slot] <= 1'b1;
            live_count--;
          end
        end
      end
      if ((taken.size() != 0) && (cycle - taken[0].at > 3)) bad_disposition <= 1'b1;
      for (int i = 0; i < PORTS; i++) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (slot_live[i][j] && !slot_excused[i][j] && !slow &&
              (cycle - slot_at[i][j] >= (slot_sv57[i][j] ? RSP_BOUND_SV57 : RSP_BOUND))) begin
            late <= 1'b1;
          end
          if (slow) slot_excused[i][j] <= 1'b1;
        end
      end

      // Track entries and slots, with the request epoch widened when the miss is first taken
      if (s_req_valid && s_req_ready) begin
        taken_t t;
        p = int'(s_req_port);
        k = s_req_probe ? PROBE_SLOT : int'(s_req_slot);
        if (!slot_retried[p][k]) slot_epoch[p][k] <= request_index(s_req_epoch);
        t.entry = s_req_entry;
        t.port = s_req_port;
        t.slot = k;
        t.at = cycle;
        taken.push_back(t);
        slot_live[p][k] <= 1'b1;
        live_count++;
        slot_at[p][k] <= cycle;
        slot_vpn[p][k] <= s_req_vpn;
        slot_virt[p][k] <= s_req_virt;
        slot_s1bare[p][k] <= s_req_virt &&
            (s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_BARE);
        slot_asid[p][k] <= s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
        slot_vmid[p][k] <= s_req_virt ? s_req_ctx[`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W] : '0;
        slot_excused[p][k] <= slow || s_req_virt || (live_count >= LIVE_LIMIT);
        slot_sv57[p][k] <= s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] ==
            `DZ_MODE_SV57;
      end

      // Track memory
      if (m_axi_rvalid && m_axi_rready) begin
        read_open[m_axi_rid] <= 1'b0;
        if (!m_axi_rresp[1]) record_read();
      end
      if (m_axi_arvalid && m_axi_arready) begin
        read_open[m_axi_arid] <= 1'b1;
        read_at[m_axi_arid]   <= cycle;
      end

      // Track fences, acknowledged in order
      if (s_fence_ack) begin
        if (acks_seen < fences.size()) fences[acks_seen].acked = cycle;
        acks_seen++;
        acks_total++;
      end
      if (s_fence_valid) begin
        fence_t f;
        f.kind = s_fence_type;
        f.vpn = s_fence_vpn;
        f.addr_all = s_fence_addr_all;
        f.range = s_fence_range;
        f.asid = s_fence_asid;
        f.asid_all = s_fence_asid_all;
        f.vmid = s_fence_vmid;
        f.vmid_all = s_fence_vmid_all;
        f.arrived = cycle;
        f.acked = -1;
        arrivals_total++;
        f.index = arrivals_total;
        fences.push_back(f);
        if ((fences.size() > FENCE_LOG) && (fences[0].acked >= 0)) begin
          void'(fences.pop_front());
          acks_seen--;
        end
      end
    end
    cycle <= cycle + 1;
  end

  initial cycle = 0;

  final begin
    $display("dz_l2_slice_prop_chk: %m %0d answers checked, %0d after a covering fence",
             answers_checked, answers_after_fence);
    $display("dz_l2_slice_prop_chk: %m %0d answers timed against %0d cycles", answers_timed,
             RSP_BOUND);
    $display("dz_l2_slice_prop_chk: %m %0d walk fills checked against the fences of their miss",
             fills_checked);
  end

  // Properties
  a_no_stale_after_fence :
  assert property (@(posedge clk) disable iff (rst) !stale);
  a_answer_epoch_acked :
  assert property (@(posedge clk) disable iff (rst) !epoch_wrong);
  a_answer_has_request :
  assert property (@(posedge clk) disable iff (rst) !unrequested);
  a_disposition_has_request :
  assert property (@(posedge clk) disable iff (rst) !bad_disposition);
  a_answer_in_bound :
  assert property (@(posedge clk) disable iff (rst) !late);
  a_stale_miss_fills_nothing :
  assert property (@(posedge clk) disable iff (rst) !fill_wrong);

endmodule

bind dz_l2_slice dz_l2_slice_prop_chk #(
    .HISTORY(FENCE_HISTORY)
) checker_slice_prop (
    .clk(clk),
    .rst(rst),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_entry(s_req_entry),
    .s_req_port(s_req_port),
    .s_req_slot(s_req_slot),
    .s_req_probe(s_req_probe),
    .s_req_vpn(s_req_vpn),
    .s_req_virt(s_req_virt),
    .s_req_ctx(s_req_ctx),
    .s_req_epoch(s_req_epoch),
    .s_release_valid(s_release_valid),
    .s_release_entry(s_release_entry),
    .s_retry_valid(s_retry_valid),
    .s_retry_entry(s_retry_entry),
    .m_ret_valid(m_ret_valid),
    .m_ret_port(m_ret_port),
    .m_ret_slot(m_ret_slot),
    .m_ret_probe(m_ret_probe),
    .m_ret_absent(m_ret_absent),
    .m_ret_fault(m_ret_fault),
    .m_ret_ppn(m_ret_ppn),
    .m_ret_size(m_ret_size),
    .m_ret_fill(m_ret_fill),
    .m_ret_global(m_ret_global),
    .m_ret_s1_size(m_ret_s1_size),
    .m_ret_epoch(m_ret_epoch),
    .done_answer(u_pipe.u_compare.is_done),
    .s_fence_valid(s_fence_valid),
    .s_fence_type(s_fence_type),
    .s_fence_vpn(s_fence_vpn),
    .s_fence_addr_all(s_fence_addr_all),
    .s_fence_range(s_fence_range),
    .s_fence_asid(s_fence_asid),
    .s_fence_asid_all(s_fence_asid_all),
    .s_fence_vmid(s_fence_vmid),
    .s_fence_vmid_all(s_fence_vmid_all),
    .s_fence_ack(s_fence_ack),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp)
);
