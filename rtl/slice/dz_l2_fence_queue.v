// L2 fence queue

`include "dz_defs.vh"

module dz_l2_fence_queue #(
    parameter integer SLICE_ID = 0,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer SET_BITS = 8,
    parameter integer DEPTH = 8,
    parameter integer DEPTH_W = 3
) (
    input wire clk,
    input wire rst,

    // Descriptors from the sequencer
    input wire                         s_fence_valid,
    input wire [ `DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input wire [        `DZ_VPN_W-1:0] s_fence_vpn,
    input wire                         s_fence_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] s_fence_range,
    input wire [       `DZ_ASID_W-1:0] s_fence_asid,
    input wire                         s_fence_asid_all,
    input wire [       `DZ_VMID_W-1:0] s_fence_vmid,
    input wire                         s_fence_vmid_all,

    // Registered step into the pipeline
    output wire                        m_step_valid,
    input  wire                        m_step_ready,
    output wire                        m_step_read,
    output wire                        m_step_side,
    output wire                        m_step_range,
    output wire [        SET_BITS-1:0] m_step_set,
    output wire [       `DZ_VPN_W-1:0] m_step_vpn,
    output wire                        m_step_flush_all,
    output wire                        m_step_sweep,
    output wire                        m_step_splinter,
    output wire [`DZ_FENCE_TYPE_W-1:0] m_step_type,
    output wire                        m_step_addr_all,
    output wire [       `DZ_VPN_W-1:4] m_step_block_first,
    output wire [       `DZ_VPN_W-1:4] m_step_block_last,
    output wire [                 3:0] m_step_last_offset,
    output wire [      `DZ_ASID_W-1:0] m_step_asid,
    output wire                        m_step_asid_all,
    output wire [      `DZ_VMID_W-1:0] m_step_vmid,
    output wire                        m_step_vmid_all
);

  // The shared hash functions read only some VPN bits
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer BLOCK_W = `DZ_VPN_W - 4;
  localparam [`DZ_FENCE_RANGE_W-1:0] ONE_PAGE = 1;
  localparam [`DZ_FENCE_RANGE_W-1:0] BLOCK_PAGES = 16;

  // Descriptor storage
  reg [`DZ_FENCE_TYPE_W-1:0] type_reg[0:DEPTH-1];
  reg [`DZ_VPN_W-1:0] vpn_reg[0:DEPTH-1];
  reg addr_all_reg[0:DEPTH-1];
  reg single_reg[0:DEPTH-1];
  reg [BLOCK_W-1:0] block_last_reg[0:DEPTH-1];
  reg [3:0] last_offset_reg[0:DEPTH-1];
  reg [`DZ_ASID_W-1:0] asid_reg[0:DEPTH-1];
  reg asid_all_reg[0:DEPTH-1];
  reg [`DZ_VMID_W-1:0] vmid_reg[0:DEPTH-1];
  reg vmid_all_reg[0:DEPTH-1];

  reg [DEPTH_W:0] head_reg;
  reg [DEPTH_W:0] head_next;
  reg [DEPTH_W:0] tail_reg;
  reg [DEPTH_W:0] tail_next;

  // Head register, the only source of the step
  reg step_valid_reg;
  reg step_valid_next;
  reg step_read_reg;
  reg step_side_reg;
  reg step_range_reg;
  reg step_flush_all_reg;
  reg step_sweep_reg;
  reg step_splinter_reg;
  reg [SET_BITS-1:0] step_set_reg;
  reg [`DZ_VPN_W-1:0] step_vpn_reg;
  reg [`DZ_FENCE_TYPE_W-1:0] step_type_reg;
  reg step_addr_all_reg;
  reg [BLOCK_W-1:0] step_block_last_reg;
  reg [3:0] step_last_offset_reg;
  reg [`DZ_ASID_W-1:0] step_asid_reg;
  reg step_asid_all_reg;
  reg [`DZ_VMID_W-1:0] step_vmid_reg;
  reg step_vmid_all_reg;

  // Find last page of the range
  wire [`DZ_FENCE_RANGE_W-1:0] extra_pages = (s_fence_range == {`DZ_FENCE_RANGE_W{1'b0}}) ?
      {`DZ_FENCE_RANGE_W{1'b0}} : s_fence_range - 1'b1;
  wire block_carry = ({1'b0, s_fence_vpn[3:0]} + extra_pages) >= BLOCK_PAGES;
  wire [BLOCK_W-1:0] last_block = s_fence_vpn[`DZ_VPN_W-1:4] + {{BLOCK_W - 1{1'b0}}, block_carry};
  wire [3:0] last_offset = s_fence_vpn[3:0] + extra_pages[3:0];

  // Classify head descriptor
  wire [DEPTH_W-1:0] head = head_reg[DEPTH_W-1:0];
  wire empty = head_reg == tail_reg;
  wire [`DZ_FENCE_TYPE_W-1:0] head_type = type_reg[head];
  wire head_gvma = head_type == `DZ_FENCE_HGVMA;
  wire head_flush_all = (head_type == `DZ_FENCE_SFENCE && addr_all_reg[head] && asid_all_reg[head]) ||
      (head_gvma && vmid_all_reg[head]);

  // Acknowledge HFENCE types without a clear, install or flush when V=1 is not built
  // No V=1 entry can exist then, and the set array keeps no V bit per way, so the ordinary decode
  // of an HFENCE would clear or sweep V=0 entries that the fence does not cover.
  wire head_acts = (HYP_EN != 0) || head_type == `DZ_FENCE_SFENCE;
  wire head_sweep = head_acts && !head_flush_all && (addr_all_reg[head] || head_gvma);
  wire head_address = head_acts && !head_flush_all && !head_sweep;

  // Find whether this slice holds the head's page
  // A 4 KiB entry sits only in the slice its page hashes to, so the sets of the same index in the
  // other slices hold other pages, which a fence of that single page leaves in place.
  wire head_own_page = dz_slice_of(vpn_reg[head], NUM_SLICES) == SLICE_ID[`DZ_SLICE_W-1:0];

  // Load the head register when it is empty or its step enters stage 1
  wire step_fire = step_valid_reg && m_step_ready;
  wire step_load = !empty && (!step_valid_reg || step_fire);

  always @(*) begin
    head_next = head_reg + {{DEPTH_W{1'b0}}, step_load};
    tail_next = tail_reg + {{DEPTH_W{1'b0}}, s_fence_valid};
    step_valid_next = step_load || (step_valid_reg && !step_fire);
  end

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {DEPTH_W + 1{1'b0}};
      tail_reg <= {DEPTH_W + 1{1'b0}};
      step_valid_reg <= 1'b0;
    end else begin
      head_reg <= head_next;
      tail_reg <= tail_next;
      step_valid_reg <= step_valid_next;
    end
  end

  // Descriptor payload
  always @(posedge clk) begin
    if (s_fence_valid) begin
      type_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_type;
      vpn_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_vpn;
      addr_all_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_addr_all;
      single_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_range <= ONE_PAGE;
      block_last_reg[tail_reg[DEPTH_W-1:0]] <= last_block;
      last_offset_reg[tail_reg[DEPTH_W-1:0]] <= last_offset;
      asid_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_asid;
      asid_all_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_asid_all;
      vmid_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_vmid;
      vmid_all_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_vmid_all;
    end
  end

  // Decode the head into the step register
  // A single page is read and cleared by match only in the slice that holds it. The other slices
  // take it as a side step, which reads no macro and may share stage 1 with a new request. A range
  // of 2 to 16 pages clears its sets whole.
  always @(posedge clk) begin
    if (rst) begin
      step_read_reg <= 1'b0;
      step_side_reg <= 1'b0;
      step_range_reg <= 1'b0;
      step_flush_all_reg <= 1'b0;
      step_sweep_reg <= 1'b0;
      step_splinter_reg <= 1'b0;
    end else if (step_load) begin
      step_read_reg <= head_address && single_reg[head] && head_own_page;
      step_side_reg <= head_address && single_reg[head] && !head_own_page;
      step_range_reg <= head_address && !single_reg[head];
      step_flush_all_reg <= head_acts && head_flush_all;
      step_sweep_reg <= head_sweep;
      step_splinter_reg <= head_address && head_type == `DZ_FENCE_HVVMA;
    end
  end

  // Step payload, read only behind the valid bit
  always @(posedge clk) begin
    if (step_load) begin
      step_set_reg <= dz_set_of(vpn_reg[head], NUM_SLICES, SET_BITS);
      step_vpn_reg <= vpn_reg[head];
      step_type_reg <= head_type;
      step_addr_all_reg <= addr_all_reg[head];
      step_block_last_reg <= block_last_reg[head];
      step_last_offset_reg <= last_offset_reg[head];
      step_asid_reg <= asid_reg[head];
      step_asid_all_reg <= asid_all_reg[head];
      step_vmid_reg <= vmid_reg[head];
      step_vmid_all_reg <= vmid_all_reg[head];
    end
  end

  assign m_step_valid = step_valid_reg;
  assign m_step_read = step_read_reg;
  assign m_step_side = step_side_reg;
  assign m_step_range = step_range_reg;
  assign m_step_set = step_set_reg;
  assign m_step_vpn = step_vpn_reg;
  assign m_step_flush_all = step_flush_all_reg;
  assign m_step_sweep = step_sweep_reg;
  assign m_step_splinter = step_splinter_reg;
  assign m_step_type = step_type_reg;
  assign m_step_addr_all = step_addr_all_reg;
  assign m_step_block_first = step_vpn_reg[`DZ_VPN_W-1:4];
  assign m_step_block_last = step_block_last_reg;
  assign m_step_last_offset = step_last_offset_reg;
  assign m_step_asid = step_asid_reg;
  assign m_step_asid_all = step_asid_all_reg;
  assign m_step_vmid = step_vmid_reg;
  assign m_step_vmid_all = step_vmid_all_reg;

endmodule
