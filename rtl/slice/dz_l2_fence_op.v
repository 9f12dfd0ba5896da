// L2 fence operation

`include "dz_defs.vh"

module dz_l2_fence_op #(
    parameter integer SLICE_ID   = 0,
    parameter integer NUM_SLICES = 4,
    parameter integer NUM_CORES  = 8,
    parameter integer HYP_EN     = 1,
    parameter integer SET_BITS   = 8
) (
    input wire clk,
    input wire rst,

    // Phase-1 fence descriptor
    input wire                         s_fence_valid,
    input wire [ `DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input wire [        `DZ_VPN_W-1:0] s_fence_vpn,
    input wire                         s_fence_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] s_fence_range,
    input wire [       `DZ_ASID_W-1:0] s_fence_asid,
    input wire                         s_fence_asid_all,
    input wire [       `DZ_VMID_W-1:0] s_fence_vmid,
    input wire                         s_fence_vmid_all,

    // Registered step, taken into stage 1 outside a fill's write cycle unless it is a side step
    output wire                 step_valid,
    input  wire                 write_cycle,
    output wire                 step_read,
    output wire                 step_side,
    output wire [ SET_BITS-1:0] step_set,
    output wire [`DZ_VPN_W-1:0] step_vpn,

    // Fence marks to the walker
    output wire                        m_mark_valid,
    output wire [`DZ_FENCE_TYPE_W-1:0] m_mark_type,
    output wire [      `DZ_ASID_W-1:0] m_mark_asid,
    output wire                        m_mark_asid_all,
    output wire [      `DZ_VMID_W-1:0] m_mark_vmid,
    output wire                        m_mark_vmid_all,
    output wire                        m_mark_address,
    output wire                        m_mark_addr_all,
    output wire [       `DZ_VPN_W-1:4] m_mark_first,
    output wire [       `DZ_VPN_W-1:4] m_mark_last,
    output wire [                31:0] m_mark_pages,

    // Step in stage 2
    output wire                        is_fence,
    input  wire                        filter_full,
    output wire                        fence_read,
    output wire                        clear_range,
    output wire [        SET_BITS-1:0] range_first_set,
    output wire [        SET_BITS-1:0] range_last_set,
    output wire                        valid_clear_all,
    output wire                        valid_clear_splinter,
    output wire [`DZ_FENCE_TYPE_W-1:0] fence_type,
    output wire                        fence_addr_all,
    output wire [       `DZ_VPN_W-1:4] fence_block_first,
    output wire [       `DZ_VPN_W-1:4] fence_block_last,
    output wire [      `DZ_ASID_W-1:0] fence_asid,
    output wire                        fence_asid_all,
    output wire [      `DZ_VMID_W-1:0] fence_vmid,
    output wire                        fence_vmid_all,

    // Sweep filter install or flush
    output wire                        m_install_valid,
    output wire [`DZ_FENCE_TYPE_W-1:0] m_install_type,
    output wire [      `DZ_ASID_W-1:0] m_install_asid,
    output wire                        m_install_asid_all,
    output wire [      `DZ_VMID_W-1:0] m_install_vmid,
    output wire                        m_install_vmid_all,
    output wire                        m_flush
);

  // The shared hash functions read only some VPN bits
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue depth
  // Each core holds at most one fence in the block, so a slice never has more descriptors queued
  // than there are cores. The pointers need at least one index bit.
  localparam integer QUEUE_DEPTH = (NUM_CORES > 1) ? NUM_CORES : 2;
  localparam integer QUEUE_DEPTH_W = $clog2(QUEUE_DEPTH);

  // Registered fence step
  wire step_range;
  wire step_flush_all;
  wire step_sweep;
  wire step_splinter;
  wire [`DZ_FENCE_TYPE_W-1:0] step_type;
  wire step_addr_all;
  wire [`DZ_VPN_W-1:4] step_block_first;
  wire [`DZ_VPN_W-1:4] step_block_last;
  wire [3:0] step_last_offset;
  wire [`DZ_ASID_W-1:0] step_asid;
  wire step_asid_all;
  wire [`DZ_VMID_W-1:0] step_vmid;
  wire step_vmid_all;

  // Take the step into stage 1 outside a fill's write cycle
  // The step, its marks, its history entry and the fence count all wait together. A side step
  // reads no macro and clears only flops, so it enters a write cycle too, alone, because no
  // lookup can read the macros then.
  wire step_ready = !write_cycle || step_side;
  wire step_enter = step_valid && step_ready && !rst;

  dz_l2_fence_queue #(
      .SLICE_ID  (SLICE_ID),
      .NUM_SLICES(NUM_SLICES),
      .HYP_EN    (HYP_EN),
      .SET_BITS  (SET_BITS),
      .DEPTH     (QUEUE_DEPTH),
      .DEPTH_W   (QUEUE_DEPTH_W)
  ) u_fence_queue (
      .clk               (clk),
      .rst               (rst),
      .s_fence_valid     (s_fence_valid),
      .s_fence_type      (s_fence_type),
      .s_fence_vpn       (s_fence_vpn),
      .s_fence_addr_all  (s_fence_addr_all),
      .s_fence_range     (s_fence_range),
      .s_fence_asid      (s_fence_asid),
      .s_fence_asid_all  (s_fence_asid_all),
      .s_fence_vmid      (s_fence_vmid),
      .s_fence_vmid_all  (s_fence_vmid_all),
      .m_step_valid      (step_valid),
      .m_step_ready      (step_ready),
      .m_step_read       (step_read),
      .m_step_side       (step_side),
      .m_step_range      (step_range),
      .m_step_set        (step_set),
      .m_step_vpn        (step_vpn),
      .m_step_flush_all  (step_flush_all),
      .m_step_sweep      (step_sweep),
      .m_step_splinter   (step_splinter),
      .m_step_type       (step_type),
      .m_step_addr_all   (step_addr_all),
      .m_step_block_first(step_block_first),
      .m_step_block_last (step_block_last),
      .m_step_last_offset(step_last_offset),
      .m_step_asid       (step_asid),
      .m_step_asid_all   (step_asid_all),
      .m_step_vmid       (step_vmid),
      .m_step_vmid_all   (step_vmid_all)
  );

  // Stage-2 registers
  reg p2_enter_reg;
  reg p2_read_reg;
  reg p2_range_reg;
  reg p2_flush_all_reg;
  reg p2_sweep_reg;
  reg p2_splinter_reg;
  reg [`DZ_FENCE_TYPE_W-1:0] p2_fence_type_reg;
  reg p2_addr_all_reg;
  reg [`DZ_VPN_W-1:4] p2_block_first_reg;
  reg [`DZ_VPN_W-1:4] p2_block_last_reg;
  reg [`DZ_ASID_W-1:0] p2_fence_asid_reg;
  reg p2_asid_all_reg;
  reg [`DZ_VMID_W-1:0] p2_fence_vmid_reg;
  reg p2_vmid_all_reg;

  // Mark walks when a fence enters
  assign m_mark_valid = step_enter;
  assign m_mark_type = step_type;
  assign m_mark_asid = step_asid;
  assign m_mark_asid_all = step_asid_all;
  assign m_mark_vmid = step_vmid;
  assign m_mark_vmid_all = step_vmid_all;

  // Limit the marks of address fences to walks whose leaf or guest-physical pages meet the range
  assign m_mark_address = !step_addr_all;
  assign m_mark_addr_all = step_addr_all;
  assign m_mark_first = step_block_first;
  assign m_mark_last = step_block_last;

  // Find the fence's pages in its first 16-page block, then in its last
  // A range of at most 16 pages crosses a block boundary exactly when its last offset is below
  // its first, and a range in one block gives both halves its pages.
  wire [3:0] step_first_offset = step_vpn[3:0];
  wire step_crossing = step_last_offset < step_first_offset;
  reg [15:0] first_pages;
  reg [15:0] last_pages;
  integer page;
  always @* begin
    for (page = 0; page < 16; page = page + 1) begin
      first_pages[page] = (page[3:0] >= step_first_offset) &&
          (step_crossing || (page[3:0] <= step_last_offset));
      last_pages[page] = (page[3:0] <= step_last_offset) &&
          (step_crossing || (page[3:0] >= step_first_offset));
    end
  end
  assign m_mark_pages = {last_pages, first_pages};

  // Decode the step in stage 2
  // A side step shares stage 2 with the request that entered beside it, so the stage-2 operation
  // code does not name it.
  assign is_fence = p2_enter_reg;
  assign fence_read = is_fence && p2_read_reg;
  assign clear_range = is_fence && p2_range_reg;
  assign range_first_set = dz_set_of({p2_block_first_reg, 4'd0}, NUM_SLICES, SET_BITS);
  assign range_last_set = dz_set_of({p2_block_last_reg, 4'd0}, NUM_SLICES, SET_BITS);
  assign fence_type = p2_fence_type_reg;
  assign fence_addr_all = p2_addr_all_reg;
  assign fence_block_first = p2_block_first_reg;
  assign fence_block_last = p2_block_last_reg;
  assign fence_asid = p2_fence_asid_reg;
  assign fence_asid_all = p2_asid_all_reg;
  assign fence_vmid = p2_fence_vmid_reg;
  assign fence_vmid_all = p2_vmid_all_reg;

  // Sweep filter install or flush
  wire sweep_fence = is_fence && p2_sweep_reg;
  assign m_install_valid = sweep_fence && !filter_full;
  assign m_install_type = p2_fence_type_reg;
  assign m_install_asid = p2_fence_asid_reg;
  assign m_install_asid_all = p2_asid_all_reg;
  assign m_install_vmid = p2_fence_vmid_reg;
  assign m_install_vmid_all = p2_vmid_all_reg;
  assign m_flush = sweep_fence && filter_full;

  // Clear valid bits at stage 2
  wire clear_all = is_fence && (p2_flush_all_reg || (p2_sweep_reg && filter_full));
  wire clear_splinter = is_fence && p2_splinter_reg;
  assign valid_clear_all = clear_all;
  assign valid_clear_splinter = clear_splinter;

  // Stage-2 step decode
  always @(posedge clk) begin
    if (rst) begin
      p2_enter_reg <= 1'b0;
      p2_read_reg <= 1'b0;
      p2_range_reg <= 1'b0;
      p2_flush_all_reg <= 1'b0;
      p2_sweep_reg <= 1'b0;
      p2_splinter_reg <= 1'b0;
    end else begin
      p2_enter_reg <= step_enter;
      p2_read_reg <= step_read;
      p2_range_reg <= step_range;
      p2_flush_all_reg <= step_flush_all;
      p2_sweep_reg <= step_sweep;
      p2_splinter_reg <= step_splinter;
    end
  end

  // Stage-2 payload, read only behind is_fence
  always @(posedge clk) begin
    p2_fence_type_reg <= step_type;
    p2_addr_all_reg <= step_addr_all;
    p2_block_first_reg <= step_block_first;
    p2_block_last_reg <= step_block_last;
    p2_fence_asid_reg <= step_asid;
    p2_asid_all_reg <= step_asid_all;
    p2_fence_vmid_reg <= step_vmid;
    p2_vmid_all_reg <= step_vmid_all;
  end

endmodule
