// L1 TLB formal harness

`include "dz_defs.vh"

module dz_l1_tlb_fv #(
    parameter integer ENTRIES = 2,
    parameter integer TAG_W = 2,
    parameter integer NUM_SLICES = 1,
    parameter integer RET_BOUND = 3,
    parameter integer CREDIT_BOUND = 2,
    parameter integer CHECK = 0
) (
    input wire clk,

    // Free inputs, new values in every cycle
    input wire                              s_req_valid,
    input wire [              `DZ_VA_W-1:0] s_req_va_in,
    input wire [             `DZ_ACC_W-1:0] s_req_access,
    input wire [            `DZ_PRIV_W-1:0] s_req_priv,
    input wire                              s_req_virt,
    input wire [                 TAG_W-1:0] s_req_tag,
    input wire [             `DZ_CTX_W-1:0] ctx_in,
    input wire [            NUM_SLICES-1:0] m_miss_credit,
    input wire [            NUM_SLICES-1:0] s_ret_valid,
    input wire [ NUM_SLICES*`DZ_SLOT_W-1:0] s_ret_slot,
    input wire [NUM_SLICES*`DZ_FAULT_W-1:0] s_ret_fault,
    input wire [  NUM_SLICES*`DZ_PPN_W-1:0] s_ret_ppn_in,
    input wire [ NUM_SLICES*`DZ_SIZE_W-1:0] s_ret_size,
    input wire [ NUM_SLICES*`DZ_PBMT_W-1:0] s_ret_pbmt,
    input wire [  NUM_SLICES*`DZ_GPA_W-1:0] s_ret_gpa_in,
    input wire [            NUM_SLICES-1:0] s_ret_implicit,
    input wire [            NUM_SLICES-1:0] s_ret_fill,
    input wire [            NUM_SLICES-1:0] s_ret_global,
    input wire [ NUM_SLICES*`DZ_PERM_W-1:0] s_ret_perm,
    input wire [NUM_SLICES*`DZ_GPERM_W-1:0] s_ret_gperm,
    input wire [ NUM_SLICES*`DZ_SIZE_W-1:0] s_ret_s1_size,
    input wire [NUM_SLICES*`DZ_EPOCH_W-1:0] s_ret_epoch,
    input wire [            NUM_SLICES-1:0] s_ret_probe,
    input wire [            NUM_SLICES-1:0] s_ret_absent,
    input wire                              fence_valid,
    input wire [      `DZ_FENCE_TYPE_W-1:0] fence_type,
    input wire [             `DZ_VPN_W-1:0] fence_vpn_in,
    input wire                              fence_addr_all,
    input wire [     `DZ_FENCE_RANGE_W-1:0] fence_range,
    input wire [            `DZ_ASID_W-1:0] fence_asid_in,
    input wire                              fence_asid_all,
    input wire [            `DZ_VMID_W-1:0] fence_vmid_in,
    input wire                              fence_vmid_all,
    input wire                              star_pick,
    input wire                              watch_pick,

    // Free choices, taken in the reset cycle and held
    input wire [`DZ_FENCE_TYPE_W-1:0] star_type_choice,
    input wire [`DZ_VPN_W-1:0] star_vpn_choice,
    input wire star_addr_all_choice,
    input wire [`DZ_FENCE_RANGE_W-1:0] star_range_choice,
    input wire [`DZ_ASID_W-1:0] star_asid_choice,
    input wire star_asid_all_choice,
    input wire [`DZ_VMID_W-1:0] star_vmid_choice,
    input wire star_vmid_all_choice,
    input wire [`DZ_PPN_W-37:0] magic_ppn_choice,
    input wire [`DZ_PBMT_W-1:0] magic_pbmt_choice
);

  localparam integer NUM_SLOTS = 1 << `DZ_SLOT_W;

  // Miss slots and, after them, the holding register's probe
  localparam integer ENTRIES_OUT = NUM_SLOTS + 1;
  localparam integer ENTRY_W = `DZ_SLOT_W + 1;
  localparam [ENTRY_W-1:0] HOLD = NUM_SLOTS;
  localparam integer TAGS = 1 << TAG_W;
  localparam integer AGE_W = 8;
  localparam integer MAGIC_LO = 36;
  localparam integer MAGIC_W = `DZ_PPN_W - MAGIC_LO;
  localparam integer SIZES = 6;

  // Fences a slice may have run beyond this L1 when it answers
  localparam integer AHEAD = 2;

  // Bound on the answer to a request with no fence in its life, from the L1 TLB section of the
  // microarchitecture: the request waits in the holding register for the first of four slots to
  // answer, then takes a slot of its own. A slot round trip is a credit wait, the send, the
  // slice's answer, and one answer per cycle among four slots.
  localparam integer ROUND_TRIP = CREDIT_BOUND + RET_BOUND + NUM_SLOTS + 2;
  localparam integer RSP_BOUND = 2 * ROUND_TRIP + 4;

  `include "dz_fence_cover.svh"



  // Narrow the free data to the bits that decide page, range and address space
  localparam [`DZ_VA_W-1:0] VA_FREE = 64'h8001_0080_4023_F000;
  localparam [`DZ_VPN_W-1:0] VPN_FREE = VA_FREE[`DZ_VPN_W+`DZ_OFFSET_W-1:`DZ_OFFSET_W];
  localparam [`DZ_XLEN-1:0] ATP_FREE = 64'hF000_1000_0000_0001;
  localparam [`DZ_CTX_W-1:0] CTX_FREE = {3'b001, 8'hFF, ATP_FREE, ATP_FREE, ATP_FREE};
  localparam [`DZ_PPN_W-1:0] PPN_FREE = 44'h810_0000_0001;

  wire [`DZ_VA_W-1:0] s_req_va = s_req_va_in & VA_FREE;
  wire [`DZ_CTX_W-1:0] ctx = ctx_in & CTX_FREE;
  wire [`DZ_VPN_W-1:0] fence_vpn = fence_vpn_in & VPN_FREE;
  wire [`DZ_ASID_W-1:0] fence_asid = {15'h0, fence_asid_in[0]};
  wire [`DZ_VMID_W-1:0] fence_vmid = {13'h0, fence_vmid_in[0]};
  wire [NUM_SLICES*`DZ_PPN_W-1:0] s_ret_ppn = s_ret_ppn_in & {NUM_SLICES{PPN_FREE}};
  wire [NUM_SLICES*`DZ_GPA_W-1:0] s_ret_gpa = s_ret_gpa_in & {NUM_SLICES{59'h1000}};

  // Outputs
  wire s_req_ready;
  wire m_rsp_valid;
  wire [TAG_W-1:0] m_rsp_tag;
  wire [`DZ_FAULT_W-1:0] m_rsp_fault;
  wire [`DZ_PPN_W-1:0] m_rsp_ppn;
  wire [`DZ_SIZE_W-1:0] m_rsp_size;
  wire [`DZ_PBMT_W-1:0] m_rsp_pbmt;
  wire [`DZ_RSP_GPA_W-1:0] m_rsp_gpa;
  wire m_rsp_implicit;
  wire m_miss_valid;
  wire [`DZ_SLICE_W-1:0] m_miss_slice;
  wire [`DZ_SLOT_W-1:0] m_miss_slot;
  wire [`DZ_VPN_W-1:0] m_miss_vpn;
  wire [`DZ_ACC_W-1:0] m_miss_access;
  wire [`DZ_PRIV_W-1:0] m_miss_priv;
  wire m_miss_virt;
  wire [`DZ_SNAP_W-1:0] m_miss_ctx;
  wire m_miss_nofill;
  wire [`DZ_EPOCH_W-1:0] m_miss_epoch;
  wire m_miss_probe;
  wire fence_ack;
  wire fence_starve;
  wire event_lookup;
  wire event_hit;

  // Reset in the first cycle only
  reg rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  dz_l1_tlb #(
      .ENTRIES(ENTRIES),
      .TAG_W(TAG_W),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN(1),
      .SVNAPOT_EN(1)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_va(s_req_va),
      .s_req_access(s_req_access),
      .s_req_priv(s_req_priv),
      .s_req_virt(s_req_virt),
      .s_req_tag(s_req_tag),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_tag(m_rsp_tag),
      .m_rsp_fault(m_rsp_fault),
      .m_rsp_ppn(m_rsp_ppn),
      .m_rsp_size(m_rsp_size),
      .m_rsp_pbmt(m_rsp_pbmt),
      .m_rsp_gpa(m_rsp_gpa),
      .m_rsp_implicit(m_rsp_implicit),
      .ctx(ctx),
      .m_miss_valid(m_miss_valid),
      .m_miss_slice(m_miss_slice),
      .m_miss_slot(m_miss_slot),
      .m_miss_vpn(m_miss_vpn),
      .m_miss_access(m_miss_access),
      .m_miss_priv(m_miss_priv),
      .m_miss_virt(m_miss_virt),
      .m_miss_ctx(m_miss_ctx),
      .m_miss_nofill(m_miss_nofill),
      .m_miss_epoch(m_miss_epoch),
      .m_miss_probe(m_miss_probe),
      .m_miss_credit(m_miss_credit),
      .s_ret_valid(s_ret_valid),
      .s_ret_slot(s_ret_slot),
      .s_ret_fault(s_ret_fault),
      .s_ret_ppn(s_ret_ppn),
      .s_ret_size(s_ret_size),
      .s_ret_pbmt(s_ret_pbmt),
      .s_ret_gpa(s_ret_gpa),
      .s_ret_implicit(s_ret_implicit),
      .s_ret_fill(s_ret_fill),
      .s_ret_global(s_ret_global),
      .s_ret_perm(s_ret_perm),
      .s_ret_gperm(s_ret_gperm),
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
      .event_hit(event_hit)
  );

  // Held choices
  reg [`DZ_FENCE_TYPE_W-1:0] star_type;
  reg [`DZ_VPN_W-1:0] star_vpn;
  reg star_addr_all;
  reg [`DZ_FENCE_RANGE_W-1:0] star_range;
  reg [`DZ_ASID_W-1:0] star_asid;
  reg star_asid_all;
  reg [`DZ_VMID_W-1:0] star_vmid;
  reg star_vmid_all;
  reg [MAGIC_W-1:0] magic_ppn;
  reg [`DZ_PBMT_W-1:0] magic_pbmt;

  always @(posedge clk) begin
    if (rst) star_type <= star_type_choice;
    if (rst) star_vpn <= star_vpn_choice & VPN_FREE;
    if (rst) star_addr_all <= star_addr_all_choice;
    if (rst) star_range <= star_range_choice;
    if (rst) star_asid <= {15'h0, star_asid_choice[0]};
    if (rst) star_asid_all <= star_asid_all_choice;
    if (rst) star_vmid <= {13'h0, star_vmid_choice[0]};
    if (rst) star_vmid_all <= star_vmid_all_choice;
    if (rst) magic_ppn <= {magic_ppn_choice[7], 6'h0, magic_ppn_choice[0]};
    if (rst) magic_pbmt <= magic_pbmt_choice;
  end

  // Request bookkeeping
  wire req_accept = s_req_valid && s_req_ready;
  reg [TAGS-1:0] tag_open;
  reg req_stall;
  reg req_accepted;
  reg [`DZ_VA_W-1:0] stall_va;
  reg [`DZ_ACC_W-1:0] stall_access;
  reg [`DZ_PRIV_W-1:0] stall_priv;
  reg stall_virt;
  reg [TAG_W-1:0] stall_tag;

  always @(posedge clk) begin
    if (rst) begin
      tag_open  <= {TAGS{1'b0}};
      req_stall <= 1'b0;
    end else begin
      if (m_rsp_valid) tag_open[m_rsp_tag] <= 1'b0;
      if (req_accept) tag_open[s_req_tag] <= 1'b1;
      req_stall <= s_req_valid && !s_req_ready;
    end
    req_accepted <= !rst && req_accept;
    stall_va <= s_req_va;
    stall_access <= s_req_access;
    stall_priv <= s_req_priv;
    stall_virt <= s_req_virt;
    stall_tag <= s_req_tag;
  end

  // Fences applied, counted like the slices and L1s count them
  reg  [`DZ_EPOCH_W-1:0] fence_count;
  wire [`DZ_EPOCH_W-1:0] fence_index = fence_count + {{(`DZ_EPOCH_W - 1) {1'b0}}, fence_valid};

  always @(posedge clk) begin
    if (rst) fence_count <= {`DZ_EPOCH_W{1'b0}};
    else fence_count <= fence_index;
  end

  // Watched fence and its stream index
  reg star_seen;
  reg star_acked;
  reg star_done;
  reg [`DZ_EPOCH_W-1:0] star_index;
  wire star_now = !rst && fence_valid && star_pick && !star_seen;

  always @(posedge clk) begin
    if (rst) begin
      star_seen  <= 1'b0;
      star_acked <= 1'b0;
      star_done  <= 1'b0;
    end else begin
      if (star_now) star_seen <= 1'b1;
      star_acked <= star_seen;
      star_done  <= star_acked;
    end
    if (star_now) star_index <= fence_index;
  end

  // First index the watched fence can have: its own once applied, else a later one
  wire [`DZ_EPOCH_W-1:0] star_bound = star_seen ? star_index :
      star_now ? fence_index : fence_index + 1'b1;

  // Address space of a miss as sent
  wire [`DZ_ASID_W-1:0] miss_asid = m_miss_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
  wire [`DZ_VMID_W-1:0] miss_vmid = m_miss_ctx[`DZ_SNAP_G_VMID_LO+:`DZ_VMID_W];
  wire miss_s1bare = m_miss_virt &&
      (m_miss_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_BARE);

  // Coverage by the watched fence for each global bit and match size
  reg [2*SIZES-1:0] miss_cover;
  integer g;
  integer z;
  always @(*) begin
    for (g = 0; g < 2; g = g + 1) begin
      for (z = 0; z < SIZES; z = z + 1) begin
        miss_cover[g*SIZES+z] = dz_fence_covers(
          star_type,
          star_vpn,
          star_addr_all,
          star_range,
          star_asid,
          star_asid_all,
          star_vmid,
          star_vmid_all,
          m_miss_virt,
          miss_s1bare,
          g[0],
          miss_asid,
          miss_vmid,
          m_miss_vpn,
          z[`DZ_SIZE_W-1:0]
        );
      end
    end
  end

  // Address space of a miss covered by the watched fence, at any address
  wire miss_space = dz_fence_covers(
      star_type,
      star_vpn,
      1'b1,
      star_range,
      star_asid,
      star_asid_all,
      star_vmid,
      star_vmid_all,
      m_miss_virt,
      miss_s1bare,
      1'b0,
      miss_asid,
      miss_vmid,
      m_miss_vpn,
      `DZ_SIZE_4K
  );

  // Miss slots and the probe as seen at the ports
  wire [ENTRY_W-1:0] miss_entry = m_miss_probe ? HOLD : {1'b0, m_miss_slot};
  reg [ENTRIES_OUT-1:0] slot_out;
  reg [ENTRIES_OUT-1:0] slot_space;
  reg [ENTRIES_OUT-1:0] slot_early;
  reg [ENTRIES_OUT-1:0] slot_virt;
  reg [`DZ_SLICE_W-1:0] slot_slice[ENTRIES_OUT];
  reg [2*SIZES-1:0] slot_cover[ENTRIES_OUT];
  reg [AGE_W-1:0] slot_age[ENTRIES_OUT];
  reg [`DZ_EPOCH_W-1:0] slot_epoch[ENTRIES_OUT];

  integer k;
  integer s;
  always @(posedge clk) begin
    if (rst) begin
      slot_out <= {ENTRIES_OUT{1'b0}};
    end else begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (s_ret_valid[s]) begin
          slot_out[s_ret_probe[s]?HOLD : {1'b0, s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]}] <= 1'b0;
        end
      end
      if (m_miss_valid) begin
        slot_out[miss_entry]   <= 1'b1;
        slot_early[miss_entry] <= !star_seen && !star_now;
        slot_virt[miss_entry]  <= m_miss_virt;
        slot_slice[miss_entry] <= m_miss_slice;
        slot_cover[miss_entry] <= miss_cover;
        slot_space[miss_entry] <= miss_space;
        slot_epoch[miss_entry] <= m_miss_epoch;
      end
    end
    for (k = 0; k < ENTRIES_OUT; k = k + 1) begin
      if (m_miss_valid && miss_entry == k) slot_age[k] <= 0;
      else if (slot_age[k] != {AGE_W{1'b1}}) slot_age[k] <= slot_age[k] + 1'b1;
    end
  end

  // Credit waits
  reg [AGE_W-1:0] credit_wait[NUM_SLICES];
  always @(posedge clk) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (rst || m_miss_credit[s]) credit_wait[s] <= 0;
      else if (credit_wait[s] != {AGE_W{1'b1}}) credit_wait[s] <= credit_wait[s] + 1'b1;
    end
  end

  // Watched request
  reg watch_seen;
  reg watch_open;
  reg [TAG_W-1:0] watch_tag;
  reg [AGE_W-1:0] watch_age;
  wire watch_now = req_accept && watch_pick && !watch_seen;

  always @(posedge clk) begin
    if (rst) begin
      watch_seen <= 1'b0;
      watch_open <= 1'b0;
      watch_age  <= 0;
    end else begin
      if (watch_now) begin
        watch_seen <= 1'b1;
        watch_open <= 1'b1;
        watch_tag  <= s_req_tag;
        watch_age  <= 0;
      end else if (watch_open) begin
        if (m_rsp_valid && m_rsp_tag == watch_tag) watch_open <= 1'b0;
        if (watch_age != {AGE_W{1'b1}}) watch_age <= watch_age + 1'b1;
      end
    end
  end

  // Marked answers, and answers marked as lying beside the watched fence's range
  wire rsp_marked = (m_rsp_fault == `DZ_FAULT_NONE) &&
      (m_rsp_ppn[MAGIC_LO+:MAGIC_W] == magic_ppn) && (m_rsp_pbmt == magic_pbmt);
  wire rsp_beside = (m_rsp_fault == `DZ_FAULT_NONE) &&
      (m_rsp_ppn[MAGIC_LO+:MAGIC_W] == magic_ppn) && (m_rsp_pbmt == `DZ_PBMT_PMA);

  reg [NUM_SLICES-1:0] ret_marked;
  reg [NUM_SLICES-1:0] ret_beside;
  reg [NUM_SLICES-1:0] ret_beside_legal;
  reg [NUM_SLICES-1:0] ret_covered;
  reg [NUM_SLICES-1:0] ret_legal;
  reg [NUM_SLICES-1:0] ret_in_window;
  reg [NUM_SLICES-1:0] ret_before_star;
  reg [`DZ_EPOCH_W-1:0] ret_epoch;
  reg [`DZ_EPOCH_W-1:0] ret_offset;
  reg [`DZ_EPOCH_W-1:0] ret_span;
  reg [`DZ_EPOCH_W-1:0] ret_star_offset;
  reg [ENTRY_W-1:0] ret_slot;
  reg [`DZ_SIZE_W-1:0] ret_size;
  reg [`DZ_SIZE_W-1:0] ret_s1_size;
  reg [`DZ_SIZE_W-1:0] ret_match;
  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      ret_slot = s_ret_probe[s] ? HOLD : {1'b0, s_ret_slot[s*`DZ_SLOT_W+:`DZ_SLOT_W]};
      ret_size = s_ret_size[s*`DZ_SIZE_W+:`DZ_SIZE_W];
      ret_s1_size = s_ret_s1_size[s*`DZ_SIZE_W+:`DZ_SIZE_W];
      ret_match = (star_type == `DZ_FENCE_HVVMA) ? ret_s1_size : ret_size;
      ret_marked[s] = (s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W] == `DZ_FAULT_NONE) &&
          (s_ret_ppn[s*`DZ_PPN_W+MAGIC_LO+:MAGIC_W] == magic_ppn) &&
          (s_ret_pbmt[s*`DZ_PBMT_W+:`DZ_PBMT_W] == magic_pbmt);
      ret_beside[s] = (s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W] == `DZ_FAULT_NONE) &&
          (s_ret_ppn[s*`DZ_PPN_W+MAGIC_LO+:MAGIC_W] == magic_ppn) &&
          (s_ret_pbmt[s*`DZ_PBMT_W+:`DZ_PBMT_W] == `DZ_PBMT_PMA);
      ret_covered[s] = slot_early[ret_slot] && (ret_match < SIZES) &&
          slot_cover[ret_slot][s_ret_global[s]*SIZES+ret_match];
      // Stamp each answer between its miss's epoch and the slices' count, and a stale one before
      // the watched fence
      ret_epoch = s_ret_epoch[s*`DZ_EPOCH_W+:`DZ_EPOCH_W];
      ret_offset = ret_epoch - slot_epoch[ret_slot];
      ret_star_offset = ret_epoch - star_bound;
      ret_span = fence_index - slot_epoch[ret_slot];
      ret_in_window[s] = ret_offset <= ret_span + AHEAD;
      ret_before_star[s] = ret_star_offset[`DZ_EPOCH_W-1];
      ret_beside_legal[s] = slot_early[ret_slot] && slot_space[ret_slot] && !ret_covered[s] &&
          ret_before_star[s] && !star_addr_all && (star_type != `DZ_FENCE_HGVMA);
      ret_legal[s] = slot_out[ret_slot] && (slot_slice[ret_slot] == s) && ret_in_window[s] &&
          (ret_size <= `DZ_SIZE_256T) && (ret_s1_size <= `DZ_SIZE_256T) &&
          (slot_virt[ret_slot] ? (ret_s1_size >= ret_size) : (ret_s1_size == ret_size)) &&
          (!s_ret_fill[s] || (s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W] == `DZ_FAULT_NONE)) &&
          ((s_ret_fault[s*`DZ_FAULT_W+:`DZ_FAULT_W] != `DZ_FAULT_NONE) ||
           (s_ret_pbmt[s*`DZ_PBMT_W+:`DZ_PBMT_W] != `DZ_PBMT_RSVD));
    end
  end

  // Environment
  always @(*) begin
    if (!rst) begin
      if (CHECK == 0) begin
        assume ((magic_pbmt == `DZ_PBMT_NC) || (magic_pbmt == `DZ_PBMT_IO));
        assume (star_type != 2'd3);
        assume (star_range <= `DZ_FENCE_RANGE_MAX);
      end

      // Hold a stalled request
      if (req_stall) begin
        assume (s_req_valid);
        assume (s_req_va == stall_va);
        assume (s_req_access == stall_access);
        assume (s_req_priv == stall_priv);
        assume (s_req_virt == stall_virt);
        assume (s_req_tag == stall_tag);
      end

      // Reuse no open tag
      if (req_accept) assume (!tag_open[s_req_tag] || (m_rsp_valid && (m_rsp_tag == s_req_tag)));

      // Return only to a sent slot or probe, with legal fields, and call only a probe absent
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        if (s_ret_valid[s]) begin
          assume (ret_legal[s]);
          if (s_ret_absent[s]) assume (s_ret_probe[s] && !s_ret_fill[s]);
          if ((CHECK == 0) && ret_marked[s]) assume (ret_covered[s] && ret_before_star[s]);

          // Put the other marker only on an answer older than an address fence of its address
          // space whose range misses its page
          if ((CHECK == 0) && ret_beside[s]) assume (ret_beside_legal[s]);
        end
      end

      // Send only legal fence descriptors, the watched one with its fields
      if (fence_valid) begin
        assume (fence_type != 2'd3);
        assume (fence_range <= `DZ_FENCE_RANGE_MAX);
      end
      if ((CHECK == 0) && star_now) begin
        assume (fence_type == star_type);
        assume (fence_vpn == star_vpn);
        assume (fence_addr_all == star_addr_all);
        assume (fence_range == star_range);
        assume (fence_asid == star_asid);
        assume (fence_asid_all == star_asid_all);
        assume (fence_vmid == star_vmid);
        assume (fence_vmid_all == star_vmid_all);
      end

      // Bounded slice and network, and no fence
      if (CHECK == 2) begin
        for (k = 0; k < ENTRIES_OUT; k = k + 1) begin
          if (slot_out[k] && (slot_age[k] >= RET_BOUND - 1)) begin
            assume (s_ret_valid[slot_slice[k]] && ((k == HOLD) ? s_ret_probe[slot_slice[k]] :
                    (!s_ret_probe[slot_slice[k]] &&
                     (s_ret_slot[slot_slice[k]*`DZ_SLOT_W+:`DZ_SLOT_W] == k))));
          end
        end
        for (s = 0; s < NUM_SLICES; s = s + 1) begin
          if (credit_wait[s] >= CREDIT_BOUND) assume (m_miss_credit[s]);
        end
        assume (!fence_valid);
      end
    end
  end

  // Properties
  always @(*) begin
    if (!rst) begin
      if (CHECK == 0) begin
        a_no_stale_after_fence : assert (!(star_done && m_rsp_valid && rsp_marked));
      end
      if (CHECK == 1) begin
        a_response_has_request : assert (!m_rsp_valid || tag_open[m_rsp_tag]);
      end
      if (CHECK == 2) begin
        a_response_in_bound : assert (!(watch_open && (watch_age >= RSP_BOUND)));
      end
    end
  end

  // Reachability
  always @(*) begin
    if (!rst) begin
      if (CHECK != 2) begin
        c_four_misses : cover (&slot_out[NUM_SLOTS-1:0]);
      end
      if (CHECK == 0) begin
        c_marked_hit_before : cover (m_rsp_valid && rsp_marked && event_hit && !star_seen);
        c_marked_return_late : cover (|(s_ret_valid & ret_marked) && star_acked);
        c_fence_then_hit : cover (star_done && m_rsp_valid && event_hit);
        c_fence_then_answer :
        cover (star_done && m_rsp_valid && !event_hit && (m_rsp_fault == `DZ_FAULT_NONE));
        // A response with no request accepted in the cycle before comes from a miss slot
        c_kept_beside_fence : cover (star_done && m_rsp_valid && rsp_beside && !req_accepted);
        // A slot answered in the watched fence's own cycle responds in the next one
        c_answer_in_fence_cycle : cover (star_seen && !star_acked && m_rsp_valid && !req_accepted);
        c_fresh_return_after_fence :
        cover (star_acked && s_ret_valid[0] && !ret_marked[0] &&
                                            slot_early[s_ret_slot[0+:`DZ_SLOT_W]] &&
                                            !ret_before_star[0]);
      end
      if (CHECK == 1) begin
        c_answer_not_hit : cover (m_rsp_valid && !event_hit && (m_rsp_fault == `DZ_FAULT_NONE));
        c_hold_full : cover (s_req_valid && !s_req_ready && (&slot_out[NUM_SLOTS-1:0]));
        c_probe_sent : cover (m_miss_valid && m_miss_probe);
      end
      if (CHECK == 2) begin
        c_watch_missed : cover (watch_seen && !watch_open && (watch_age >= 3));
      end
    end
  end

endmodule
