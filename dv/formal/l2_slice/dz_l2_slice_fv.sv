// L2 slice formal harness

`include "dz_defs.vh"

module dz_l2_slice_fv #(
    parameter integer SET_BITS = 2,
    parameter integer MEM_BOUND = 1,
    parameter integer LEVELS = 1,
    parameter integer CHECK = 0,
    parameter integer REACH = 0,
    parameter integer LATE = 0,
    parameter integer SVADU = 1,
    parameter integer SVNAPOT = 1,
    parameter integer PARITY = 1
) (
    input wire clk,

    // Free inputs, new values in every cycle
    input wire s_req_valid,
    input wire [`DZ_SLOT_W-1:0] s_req_slot,
    input wire [`DZ_VPN_W-1:0] s_req_vpn_in,
    input wire [`DZ_ACC_W-1:0] s_req_access,
    input wire [`DZ_PRIV_W-1:0] s_req_priv,
    input wire s_req_asid,
    input wire s_req_nofill,
    input wire s_req_epoch_back,
    input wire s_fence_valid,
    input wire [`DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input wire [`DZ_VPN_W-1:0] s_fence_vpn_in,
    input wire s_fence_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] s_fence_range,
    input wire [`DZ_ASID_W-1:0] s_fence_asid_in,
    input wire s_fence_asid_all,
    input wire [`DZ_VMID_W-1:0] s_fence_vmid_in,
    input wire s_fence_vmid_all,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire m_axi_bvalid,
    input wire [`DZ_AXI_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire [`DZ_AXI_ID_W-1:0] m_axi_rid,
    input wire [`DZ_AXI_DATA_W-1:0] m_axi_rdata_in,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire star_pick,
    input wire watch_pick,

    // Free choices, taken in the reset cycle and held
    input wire [`DZ_FENCE_TYPE_W-1:0] star_type_choice,
    input wire [`DZ_VPN_W-1:0] star_vpn_choice,
    input wire star_addr_all_choice,
    input wire [`DZ_FENCE_RANGE_W-1:0] star_range_choice,
    input wire star_asid_choice,
    input wire star_asid_all_choice,
    input wire [1:0] magic_choice,
    input wire [`DZ_SNAP_W-1:0] ctx_choice
);

  localparam integer PORTS = 1;
  localparam integer SLOTS = 1 << `DZ_SLOT_W;
  localparam integer ENTRIES = 2 * PORTS;
  localparam integer IDS = 1 << `DZ_AXI_ID_W;
  localparam integer AGE_W = 8;
  localparam integer SIZES = 6;
  localparam integer MAGIC_LO = 27;
  localparam integer MAGIC_W = `DZ_PPN_W - MAGIC_LO;
  localparam integer PTE_MAGIC_LO = `DZ_PTE_PPN_LO + MAGIC_LO;
  localparam integer ADDR_MAGIC_LO = `DZ_OFFSET_W + MAGIC_LO;

  // Answer bound for a request with no fence in its life and memory answering within MEM_BOUND
  // cycles of the read address, from the slice budgets of the microarchitecture: three pipeline
  // stages to the miss, four cycles to issue the first read, LEVELS PTE reads at the memory
  // latency plus four cycles each, and the fill through the pipeline onto the return register.
  localparam integer RSP_BOUND = 3 + 4 + LEVELS * (MEM_BOUND + 4) + 4;

  `include "dz_fence_cover.svh"

  // Narrow the free data to the bits that decide page, set, range and address space, and the top
  // VPN bit, which only the widest tag holds. Slice 0 of four owns every page whose VPN bits 1, 0
  // and 13 to 10 are zero.
  localparam [`DZ_VPN_W-1:0] VPN_FREE = 47'h4000_0804_021C;
  localparam [`DZ_SNAP_W-1:0] SNAP_FREE = {
    3'b001, 7'b0010011, 4'b0000, 14'h0, 42'h0, 64'hF000_1000_0000_0001
  };
  localparam [`DZ_XLEN-1:0] PTE_FREE = 64'h0020_0020_0000_00FF;

  wire [`DZ_PORT_W-1:0] s_req_port = {`DZ_PORT_W{1'b0}};
  wire s_req_port_in = 1'b0;
  wire [`DZ_VPN_W-1:0] s_req_vpn = s_req_vpn_in & VPN_FREE;
  reg [`DZ_SNAP_W-1:0] ctx_held;
  wire [`DZ_SNAP_W-1:0] s_req_ctx = {
    ctx_held[`DZ_SNAP_W-1:`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+1],
    s_req_asid,
    ctx_held[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO-1:0]
  };
  wire [`DZ_VPN_W-1:0] s_fence_vpn = s_fence_vpn_in & VPN_FREE;
  wire [`DZ_ASID_W-1:0] s_fence_asid = {15'h0, s_fence_asid_in[0]};
  wire [`DZ_VMID_W-1:0] s_fence_vmid = {13'h0, s_fence_vmid_in[0]};
  wire [`DZ_AXI_DATA_W-1:0] m_axi_rdata = m_axi_rdata_in & PTE_FREE;
  wire [`DZ_PORT_W:0] s_req_entry = {s_req_port, s_req_slot[0]};

  // Outputs
  wire s_req_ready;
  wire s_release_valid;
  wire [`DZ_PORT_W:0] s_release_entry;
  wire s_retry_valid;
  wire [`DZ_PORT_W:0] s_retry_entry;
  wire s_mshr_freed;
  wire m_ret_valid;
  wire [`DZ_PORT_W-1:0] m_ret_port;
  wire [`DZ_SLOT_W-1:0] m_ret_slot;
  wire [`DZ_FAULT_W-1:0] m_ret_fault;
  wire [`DZ_PPN_W-1:0] m_ret_ppn;
  wire [`DZ_SIZE_W-1:0] m_ret_size;
  wire [`DZ_PBMT_W-1:0] m_ret_pbmt;
  wire [`DZ_GPA_W-1:0] m_ret_gpa;
  wire m_ret_implicit;
  wire m_ret_fill;
  wire m_ret_global;
  wire [`DZ_PERM_W-1:0] m_ret_perm;
  wire [`DZ_GPERM_W-1:0] m_ret_gperm;
  wire [`DZ_SIZE_W-1:0] m_ret_s1_size;
  wire [`DZ_EPOCH_W-1:0] m_ret_epoch;
  wire m_ret_probe;
  wire m_ret_absent;
  wire s_fence_ack;
  wire s_fence_settle;
  wire fence_starve;
  wire m_axi_awvalid;
  wire [`DZ_AXI_ID_W-1:0] m_axi_awid;
  wire [`DZ_PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [5:0] m_axi_awatop;
  wire m_axi_wvalid;
  wire [`DZ_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`DZ_AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire [`DZ_AXI_ID_W-1:0] m_axi_arid;
  wire [`DZ_PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;
  wire event_walk;
  wire event_pte_read;
  wire event_ad_retry;
  wire event_sweep;
  wire event_parity;
  wire [7:0] event_parity_set;
  wire [1:0] event_parity_way;
  wire sweep_active;

  // Reset in the first cycle only
  reg rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  // Cycles since reset, saturating
  reg [5:0] cycle;
  always @(posedge clk) begin
    if (rst) cycle <= 6'd0;
    else if (cycle != 6'h3F) cycle <= cycle + 1'b1;
  end

  // Request epoch: the fences acknowledged so far, or one fewer for a miss sent earlier
  reg [`DZ_EPOCH_W-1:0] acked_count;
  wire [`DZ_EPOCH_W-1:0] s_req_epoch = acked_count - {{(`DZ_EPOCH_W - 1) {1'b0}}, s_req_epoch_back};

  dz_l2_slice #(
      .SLICE_ID(0),
      .NUM_SLICES(4),
      .NUM_CORES(2),
      .HYP_EN(0),
      .SVADU_EN(SVADU),
      .SVNAPOT_EN(SVNAPOT),
      .PARITY_EN(PARITY),
      .SET_BITS(SET_BITS),
      .SP_ENTRIES(2),
      .MSHR_ENTRIES(2),
      .S1WC_ENTRIES(1),
      .GWC_ENTRIES(1),
      .NTLB_ENTRIES(1),
      .FILTER_ENTRIES(1),
      .FENCE_HISTORY(4)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_entry(s_req_entry),
      .s_req_port(s_req_port),
      .s_req_slot(s_req_slot),
      .s_req_vpn(s_req_vpn),
      .s_req_access(s_req_access),
      .s_req_priv(s_req_priv),
      .s_req_virt(1'b0),
      .s_req_ctx(s_req_ctx),
      .s_req_nofill(s_req_nofill),
      .s_req_epoch(s_req_epoch),
      .s_req_probe(1'b0),
      .s_release_valid(s_release_valid),
      .s_release_entry(s_release_entry),
      .s_retry_valid(s_retry_valid),
      .s_retry_entry(s_retry_entry),
      .s_mshr_freed(s_mshr_freed),
      .m_ret_valid(m_ret_valid),
      .m_ret_port(m_ret_port),
      .m_ret_slot(m_ret_slot),
      .m_ret_fault(m_ret_fault),
      .m_ret_ppn(m_ret_ppn),
      .m_ret_size(m_ret_size),
      .m_ret_pbmt(m_ret_pbmt),
      .m_ret_gpa(m_ret_gpa),
      .m_ret_implicit(m_ret_implicit),
      .m_ret_fill(m_ret_fill),
      .m_ret_global(m_ret_global),
      .m_ret_perm(m_ret_perm),
      .m_ret_gperm(m_ret_gperm),
      .m_ret_s1_size(m_ret_s1_size),
      .m_ret_epoch(m_ret_epoch),
      .m_ret_probe(m_ret_probe),
      .m_ret_absent(m_ret_absent),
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
      .s_fence_settle(s_fence_settle),
      .fence_starve(fence_starve),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awatop(m_axi_awatop),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .event_walk(event_walk),
      .event_pte_read(event_pte_read),
      .event_ad_retry(event_ad_retry),
      .event_sweep(event_sweep),
      .event_parity(event_parity),
      .event_parity_set(event_parity_set),
      .event_parity_way(event_parity_way),
      .sweep_active(sweep_active)
  );

  // Held choices
  reg [`DZ_FENCE_TYPE_W-1:0] star_type;
  reg [`DZ_VPN_W-1:0] star_vpn;
  reg star_addr_all;
  reg [`DZ_FENCE_RANGE_W-1:0] star_range;
  reg [`DZ_ASID_W-1:0] star_asid;
  reg star_asid_all;
  reg [MAGIC_W-1:0] magic;

  always @(posedge clk) begin
    if (rst) begin
      star_type <= star_type_choice;
      star_vpn <= star_vpn_choice & VPN_FREE;
      star_addr_all <= star_addr_all_choice;
      star_range <= star_range_choice;
      star_asid <= {15'h0, star_asid_choice};
      star_asid_all <= star_asid_all_choice;
      magic <= {magic_choice[1], 15'h0, magic_choice[0]};
      ctx_held <= ctx_choice & SNAP_FREE;
    end
  end

  // Fence bookkeeping: descriptors sent, acknowledged, and the watched one
  reg star_seen;
  wire star_now = !rst && s_fence_valid && star_pick && !star_seen;
  reg [`DZ_EPOCH_W-1:0] sent_count;
  reg [`DZ_EPOCH_W-1:0] star_index;
  reg star_acked;
  wire [`DZ_EPOCH_W-1:0] unacked = sent_count - acked_count;

  // Watched fence counted by the answer epoch, compared as a signed difference
  wire [`DZ_EPOCH_W-1:0] star_behind = m_ret_epoch - star_index - 1'b1;
  wire star_counted = star_seen && !star_behind[`DZ_EPOCH_W-1];

  always @(posedge clk) begin
    if (rst) begin
      star_seen   <= 1'b0;
      star_acked  <= 1'b0;
      sent_count  <= 0;
      acked_count <= 0;
    end else begin
      if (s_fence_valid) sent_count <= sent_count + 1'b1;
      if (s_fence_ack) acked_count <= acked_count + 1'b1;
      if (star_now) begin
        star_seen  <= 1'b1;
        star_index <= sent_count;
      end
      if (star_seen && s_fence_ack && (acked_count == star_index)) star_acked <= 1'b1;
    end
  end

  // Requests as the network sees them: entry held until its disposition, slot live until answered
  wire req_accept = s_req_valid && s_req_ready;
  reg req_stall;
  reg [`DZ_PORT_W-1:0] stall_port;
  reg [`DZ_SLOT_W-1:0] stall_slot;
  reg [`DZ_VPN_W-1:0] stall_vpn;
  reg [`DZ_ACC_W-1:0] stall_access;
  reg [`DZ_PRIV_W-1:0] stall_priv;
  reg [`DZ_SNAP_W-1:0] stall_ctx;
  reg stall_nofill;
  reg stall_epoch_back;
  reg [ENTRIES-1:0] entry_held;
  reg [AGE_W-1:0] entry_age[ENTRIES];
  reg [SLOTS-1:0] slot_live[PORTS];
  reg [SLOTS-1:0] slot_early[PORTS];
  reg [`DZ_VPN_W-1:0] slot_vpn[PORTS][SLOTS];
  reg [`DZ_ASID_W-1:0] slot_asid[PORTS][SLOTS];
  reg [AGE_W-1:0] slot_age[PORTS][SLOTS];
  reg [SLOTS-1:0] slot_watch[PORTS];

  wire accept_entry = s_req_slot[0];
  wire release_entry = s_release_entry[0];
  wire retry_entry = s_retry_entry[0];
  wire retry_port = 1'b0;
  wire ret_port = 1'b0;
  wire release_port_ok = s_release_entry[`DZ_PORT_W:1] == 0;
  wire retry_port_ok = s_retry_entry[`DZ_PORT_W:1] == 0;
  wire ret_port_ok = m_ret_port == 0;

  // Slot of an entry whose disposition is pending
  reg [`DZ_SLOT_W-1:0] entry_slot[ENTRIES];

  integer p;
  integer k;
  integer e;
  always @(posedge clk) begin
    if (rst) begin
      req_stall  <= 1'b0;
      entry_held <= {ENTRIES{1'b0}};
      for (p = 0; p < PORTS; p = p + 1) begin
        slot_live[p]  <= {SLOTS{1'b0}};
        slot_watch[p] <= {SLOTS{1'b0}};
      end
    end else begin
      req_stall <= s_req_valid && !s_req_ready;
      if (s_release_valid) entry_held[release_entry] <= 1'b0;
      if (s_retry_valid) begin
        entry_held[retry_entry] <= 1'b0;
        slot_live[retry_port][entry_slot[retry_entry]] <= 1'b0;
      end
      if (m_ret_valid) slot_live[ret_port][m_ret_slot] <= 1'b0;
      if (req_accept) begin
        entry_held[accept_entry] <= 1'b1;
        entry_slot[accept_entry] <= s_req_slot;
        slot_live[s_req_port_in][s_req_slot] <= 1'b1;
        slot_early[s_req_port_in][s_req_slot] <= !star_seen && !star_now;
        slot_vpn[s_req_port_in][s_req_slot] <= s_req_vpn;
        slot_asid[s_req_port_in][s_req_slot] <=
            s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W];
        slot_watch[s_req_port_in][s_req_slot] <= watch_pick;
      end
    end
    stall_port <= s_req_port;
    stall_slot <= s_req_slot;
    stall_vpn <= s_req_vpn;
    stall_access <= s_req_access;
    stall_priv <= s_req_priv;
    stall_ctx <= s_req_ctx;
    stall_nofill <= s_req_nofill;
    stall_epoch_back <= s_req_epoch_back;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (req_accept && (accept_entry == e)) entry_age[e] <= 0;
      else if (entry_age[e] != {AGE_W{1'b1}}) entry_age[e] <= entry_age[e] + 1'b1;
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (req_accept && (s_req_port_in == p) && (s_req_slot == k)) begin
          slot_age[p][k] <= 0;
        end else if (slot_age[p][k] != {AGE_W{1'b1}}) begin
          slot_age[p][k] <= slot_age[p][k] + 1'b1;
        end
      end
    end
  end

  // Memory: per-ID read address and age
  reg [IDS-1:0] read_open;
  reg [`DZ_PA_W-1:0] read_addr[IDS];
  reg [AGE_W-1:0] read_age[IDS];
  integer i;
  always @(posedge clk) begin
    if (rst) begin
      read_open <= {IDS{1'b0}};
    end else begin
      if (m_axi_rvalid) read_open[m_axi_rid] <= 1'b0;
      if (m_axi_arvalid && m_axi_arready) begin
        read_open[m_axi_arid] <= 1'b1;
        read_addr[m_axi_arid] <= m_axi_araddr;
      end
    end
    for (i = 0; i < IDS; i = i + 1) begin
      if (m_axi_arvalid && m_axi_arready && (m_axi_arid == i)) read_age[i] <= 0;
      else if (read_age[i] != {AGE_W{1'b1}}) read_age[i] <= read_age[i] + 1'b1;
    end
  end

  // Marker in a PTE and in a translation
  wire pte_marked = m_axi_rdata[PTE_MAGIC_LO+:MAGIC_W] == magic;
  wire addr_marked = read_addr[m_axi_rid][ADDR_MAGIC_LO+:MAGIC_W] == magic;
  wire ret_marked = (m_ret_fault == `DZ_FAULT_NONE) && (m_ret_ppn[MAGIC_LO+:MAGIC_W] == magic);

  // Coverage of an answer by the watched fence
  reg  ret_covered;
  always @(*) begin
    ret_covered = dz_fence_covers(
      star_type,
      star_vpn,
      star_addr_all,
      star_range,
      star_asid,
      star_asid_all,
      {`DZ_VMID_W{1'b0}},
      1'b0,
      1'b0,
      1'b0,
      m_ret_global,
      slot_asid[ret_port][m_ret_slot],
      {`DZ_VMID_W{1'b0}},
      slot_vpn[ret_port][m_ret_slot],
      m_ret_size
    );
  end

  // Fenced page: filled before the watched fence, looked up again after its acknowledgement
  reg [SLOTS-1:0] slot_nofill[PORTS];
  reg fill_seen;
  reg [`DZ_VPN_W-1:0] fill_vpn;
  reg [`DZ_ASID_W-1:0] fill_asid;
  reg relook_valid;
  reg relook_entry;
  wire fill_now = m_ret_valid && ret_port_ok && m_ret_fill && !slot_nofill[ret_port][m_ret_slot] &&
      ret_marked && ret_covered && !star_seen && !star_now;
  wire relook_now = req_accept && star_acked && fill_seen && (s_req_vpn == fill_vpn) &&
      (s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W] == fill_asid);

  always @(posedge clk) begin
    if (rst) begin
      fill_seen <= 1'b0;
      relook_valid <= 1'b0;
    end else begin
      if (fill_now) begin
        fill_seen <= 1'b1;
        fill_vpn  <= slot_vpn[ret_port][m_ret_slot];
        fill_asid <= slot_asid[ret_port][m_ret_slot];
      end
      if (relook_now) begin
        relook_valid <= 1'b1;
        relook_entry <= accept_entry;
      end
    end
    if (req_accept) slot_nofill[s_req_port_in][s_req_slot] <= s_req_nofill;
  end

  // Page kept beside the fenced one: a 4 KiB translation of the watched fence's set that the
  // fence does not cover, answered from the array before the fence and looked up again after it
  wire star_single = !star_addr_all && (star_range <= 1);
  wire star_few = !star_addr_all && (star_range >= 2);
  wire [SET_BITS-1:0] star_set = star_vpn[2+:SET_BITS];
  wire ret_small = (m_ret_fault == `DZ_FAULT_NONE) && (m_ret_size == `DZ_SIZE_4K);
  wire ret_in_star_set = slot_vpn[ret_port][m_ret_slot][2+:SET_BITS] == star_set;
  wire reads_idle = (read_open == {IDS{1'b0}}) && !m_axi_arvalid;
  wire keep_now = m_ret_valid && ret_port_ok && m_ret_fill && !slot_nofill[ret_port][m_ret_slot] &&
      ret_small && ret_in_star_set && !ret_covered && !star_seen && !star_now;
  reg keep_seen;
  reg [`DZ_VPN_W-1:0] keep_vpn;
  reg [`DZ_ASID_W-1:0] keep_asid;
  reg fill_small;
  wire keep_look_now = req_accept && star_acked && keep_seen && (s_req_vpn == keep_vpn) &&
      (s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_ASID_LO+:`DZ_ASID_W] == keep_asid) &&
      (slot_live[0] == {SLOTS{1'b0}}) && reads_idle;
  reg keep_look_valid;
  reg [`DZ_SLOT_W-1:0] keep_look_slot;
  reg keep_look_walked;
  wire keep_hit = keep_look_valid && !keep_look_walked && m_ret_valid && ret_port_ok &&
      (m_ret_slot == keep_look_slot) && slot_live[0][keep_look_slot] && ret_small;

  // Lookup of the fenced page alone, and whether it walks
  reg relook_slot_valid;
  reg [`DZ_SLOT_W-1:0] relook_slot;
  reg relook_alone;
  reg relook_walked;
  wire relook_alone_now = relook_now && (slot_live[0] == {SLOTS{1'b0}}) && reads_idle;

  always @(posedge clk) begin
    if (rst) begin
      keep_seen <= 1'b0;
      keep_look_valid <= 1'b0;
      relook_slot_valid <= 1'b0;
    end else begin
      if (keep_now) begin
        keep_seen <= 1'b1;
        keep_vpn  <= slot_vpn[ret_port][m_ret_slot];
        keep_asid <= slot_asid[ret_port][m_ret_slot];
      end
      if (fill_now) fill_small <= ret_small;
      if (keep_look_valid && slot_live[0][keep_look_slot] && m_axi_arvalid) begin
        keep_look_walked <= 1'b1;
      end
      if (keep_look_now) begin
        keep_look_valid  <= 1'b1;
        keep_look_slot   <= s_req_slot;
        keep_look_walked <= 1'b0;
      end
      if (relook_slot_valid && slot_live[0][relook_slot]) begin
        if (req_accept) relook_alone <= 1'b0;
        if (m_axi_arvalid && m_axi_arready) relook_walked <= 1'b1;
      end
      if (relook_now) begin
        relook_slot_valid <= 1'b1;
        relook_slot <= s_req_slot;
        relook_alone <= relook_alone_now;
        relook_walked <= 1'b0;
      end
    end
  end

  // Watched request for the bound
  reg watch_late;
  always @(*) begin
    watch_late = 1'b0;
    for (p = 0; p < PORTS; p = p + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (slot_live[p][k] && slot_watch[p][k] && (slot_age[p][k] >= RSP_BOUND)) begin
          watch_late = 1'b1;
        end
      end
    end
  end

  // Environment
  always @(*) begin
    if (!rst) begin
      assume (magic != 0);
      assume (star_type != 2'd3);
      assume (star_range <= `DZ_FENCE_RANGE_MAX);

      // Present a free entry and slot, and hold a stalled request
      if (s_req_valid) begin
        assume (!entry_held[accept_entry]);
        assume (!slot_live[s_req_port_in][s_req_slot]);
        assume ((s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_SV48) ||
                ((s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_SV39) &&
                 !s_req_vpn[27]));
      end
      if (req_stall) begin
        assume (s_req_valid);
        assume (s_req_port == stall_port);
        assume (s_req_slot == stall_slot);
        assume (s_req_vpn == stall_vpn);
        assume (s_req_access == stall_access);
        assume (s_req_priv == stall_priv);
        assume (s_req_ctx == stall_ctx);
        assume (s_req_nofill == stall_nofill);
        assume (s_req_epoch_back == stall_epoch_back);
      end

      // Send only legal fence descriptors, at most two outstanding, the watched one with its fields
      if (s_fence_valid) begin
        assume (s_fence_type != 2'd3);
        assume (s_fence_range <= `DZ_FENCE_RANGE_MAX);
        assume (unacked < 2);
      end
      if (star_now) begin
        assume (s_fence_type == star_type);
        assume (s_fence_vpn == star_vpn);
        assume (s_fence_addr_all == star_addr_all);
        assume (s_fence_range == star_range);
        assume (s_fence_asid == star_asid);
        assume (s_fence_asid_all == star_asid_all);
      end

      // Answer only open reads, one beat each, with no atomics in flight
      if (m_axi_rvalid) begin
        assume (read_open[m_axi_rid]);
        assume (m_axi_rlast);
      end
      assume (!m_axi_bvalid);

      // Give the marker only to reads made before the watched fence or to old tables
      if (m_axi_rvalid && pte_marked) assume ((!star_seen && !star_now) || addr_marked);

      // Answer memory within its bound, for the bound check and the deep fence check
      if (CHECK != 0) begin
        for (i = 0; i < IDS; i = i + 1) begin
          if (read_open[i] && (read_age[i] >= MEM_BOUND - 1)) begin
            assume (m_axi_rvalid && (m_axi_rid == i));
          end
        end
        assume (m_axi_arready);
        assume (m_axi_rresp == `DZ_AXI_RESP_OKAY);

        // End every walk at its first PTE
        if (m_axi_rvalid && (LEVELS == 1)) begin
          assume (!m_axi_rdata[`DZ_PTE_V] || m_axi_rdata[`DZ_PTE_R] || m_axi_rdata[`DZ_PTE_X]);
        end
      end

      // Keep one request and one fence at a time, requests at the current epoch and allowed to
      // fill, for the deep fence check
      if (CHECK == 1) begin
        if (s_req_valid && !req_stall) begin
          assume (slot_live[0] == {SLOTS{1'b0}});
          assume (entry_held == {ENTRIES{1'b0}});
          assume (!s_req_nofill);
          assume (!s_req_epoch_back);
        end
        if (s_fence_valid) assume (unacked == 0);
      end

      // Keep to the exact clear: loads at S-mode in Sv39 to 4 KiB pages of one set and one 2 MiB
      // page, sent in the first four cycles or once the watched fence has arrived, at the current
      // epoch and allowed to fill, valid PTEs with A set in every leaf, and the watched address
      // fence alone. Marked PTEs come only before that fence, because a walk may keep using a
      // non-leaf entry cached before an address fence, and the leaf it then reads is new.
      if (CHECK == 3) begin
        assume (star_type == `DZ_FENCE_SFENCE);
        assume (!star_addr_all);
        assume (star_vpn[9] == 1'b0);
        assume (star_vpn[18] == 1'b0);
        if (s_req_valid && !req_stall) assume ((cycle < 6'd4) || star_seen);
        if (s_req_valid) begin
          assume (s_req_ctx[`DZ_SNAP_S1_ATP_LO+`DZ_ATP_MODE_LO+:`DZ_MODE_W] == `DZ_MODE_SV39);
          assume (s_req_vpn[2+:SET_BITS] == star_set);
          assume (s_req_vpn[9] == 1'b0);
          assume (s_req_vpn[18] == 1'b0);
          assume (s_req_access == `DZ_ACC_LOAD);
          assume (s_req_priv == `DZ_PRIV_S);
          assume (!s_req_nofill);
          assume (!s_req_epoch_back);
        end
        if (m_axi_rvalid) begin
          assume (m_axi_rdata[`DZ_PTE_V]);
          if (m_axi_rdata[`DZ_PTE_R] || m_axi_rdata[`DZ_PTE_X]) assume (m_axi_rdata[`DZ_PTE_A]);
        end
        if (s_fence_valid) assume (star_now);
        if (m_axi_rvalid && pte_marked) assume (!star_seen && !star_now);
      end

      // Send no fence and no request to a page already live, for the bound check
      if (CHECK == 2) begin
        assume (!s_fence_valid);
        if (s_req_valid) begin
          for (k = 0; k < SLOTS; k = k + 1) begin
            if (slot_live[0][k]) assume (slot_vpn[0][k] != s_req_vpn);
          end
        end
      end
    end
  end

  // Exact clear traces, each checked as the one assertion of its own run, which must fail
  wire relook_alone_walked = fill_seen && fill_small && relook_slot_valid && relook_alone &&
      relook_walked && slot_live[0][relook_slot];
  wire reach_keeps = star_single && fill_seen && fill_small && star_acked && keep_hit;
  wire reach_clears = star_single && relook_alone_walked;
  wire reach_range = star_few && relook_alone_walked;

  always @(*) begin
    if (!rst && ((REACH != 0) || (LATE != 0))) begin
      if (s_fence_valid) assume (fill_seen && fill_small);
    end
    if (!rst && (REACH != 0)) begin
      if (s_fence_valid && (REACH == 1)) assume (keep_seen);
      if (REACH == 1) r_exact_keeps_way : assert (!reach_keeps);
      if (REACH == 2) r_exact_clears_way : assert (!reach_clears);
      if (REACH == 3) r_range_clears_set : assert (!reach_range);
    end
  end

  // Properties
  always @(*) begin
    if (!rst && (REACH == 0)) begin
      if (CHECK != 2) begin
        a_no_stale_after_fence :
        assert (!(star_counted && m_ret_valid && ret_marked && ret_covered));
        a_answer_epoch_acked : assert (!m_ret_valid || (m_ret_epoch == acked_count));
      end
      if (CHECK != 2) begin
        a_answer_has_request :
        assert (!m_ret_valid || (ret_port_ok && slot_live[ret_port][m_ret_slot]));
        a_release_has_request :
        assert (!s_release_valid || (release_port_ok && entry_held[release_entry]));
        a_retry_has_request :
        assert (!s_retry_valid ||
                                      (retry_port_ok && entry_held[retry_entry] &&
                                       slot_live[retry_port][entry_slot[retry_entry]] &&
                                       !(s_release_valid && (release_entry == retry_entry))));
        a_disposition_in_bound :
        assert (!(entry_held[0] && (entry_age[0] > 3)) && !(entry_held[1] && (entry_age[1] > 3)));
      end
      if (CHECK == 2) begin
        a_answer_in_bound : assert (!watch_late);
      end
    end
  end

  // Reachability
  always @(*) begin
    if (!rst) begin
      if (CHECK != 2) begin
        c_marked_before : cover (m_ret_valid && ret_marked && ret_covered && !star_seen);
        c_answer_after_fence :
        cover (star_acked && m_ret_valid && (m_ret_fault == `DZ_FAULT_NONE) && ret_covered);
        c_early_answered_late :
        cover (star_acked && m_ret_valid && slot_early[0][m_ret_slot] && ret_covered);
      end
      if (CHECK != 2) begin
        c_answer_walked : cover (m_ret_valid && m_ret_fill);
      end

      // Read a marked PTE after the fence and overlap requests, which the deep check rules out
      if (CHECK == 0) begin
        c_marked_read_late : cover (m_axi_rvalid && pte_marked && star_seen && !star_acked);
        c_retry : cover (s_retry_valid);
        c_two_walks : cover (m_axi_arvalid && (read_open != 0));
      end
      if (CHECK == 1) begin
        c_fill_fence_lookup :
        cover (s_release_valid && relook_valid && (release_entry == relook_entry));
      end
      if (CHECK == 2) begin
        c_watch_walked : cover (m_ret_valid && m_ret_fill && slot_watch[ret_port][m_ret_slot]);
      end
    end
  end

endmodule
