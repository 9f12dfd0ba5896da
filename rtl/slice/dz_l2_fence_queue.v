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

    // Steps into the pipeline
    output wire                        m_step_valid,
    input  wire                        m_step_ready,
    output wire                        m_step_first,
    output wire                        m_step_last,
    output wire                        m_step_clear_set,
    output wire [        SET_BITS-1:0] m_step_set,
    output wire                        m_step_flush_all,
    output wire                        m_step_sweep,
    output wire                        m_step_splinter,
    output wire [`DZ_FENCE_TYPE_W-1:0] m_step_type,
    output wire                        m_step_addr_all,
    output wire [       `DZ_VPN_W-1:4] m_step_block_first,
    output wire [       `DZ_VPN_W-1:4] m_step_block_last,
    output wire [      `DZ_ASID_W-1:0] m_step_asid,
    output wire                        m_step_asid_all,
    output wire [      `DZ_VMID_W-1:0] m_step_vmid,
    output wire                        m_step_vmid_all
);

  // The shared hash functions read only some VPN bits
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer SLICE_BITS = (NUM_SLICES == 4) ? 2 : (NUM_SLICES == 2) ? 1 : 0;
  localparam integer BLOCK_SETS_W = 4 - SLICE_BITS;
  localparam integer STEP_W = BLOCK_SETS_W + 2;
  localparam integer BLOCK_W = `DZ_VPN_W - 4;
  localparam [`DZ_FENCE_RANGE_W-1:0] ONE_PAGE = 1;
  localparam [`DZ_FENCE_RANGE_W-1:0] BLOCK_PAGES = 16;

  // Descriptor storage
  reg [`DZ_FENCE_TYPE_W-1:0] type_reg[0:DEPTH-1];
  reg [`DZ_VPN_W-1:0] vpn_reg[0:DEPTH-1];
  reg addr_all_reg[0:DEPTH-1];
  reg single_reg[0:DEPTH-1];
  reg [BLOCK_W-1:0] block_last_reg[0:DEPTH-1];
  reg [`DZ_ASID_W-1:0] asid_reg[0:DEPTH-1];
  reg asid_all_reg[0:DEPTH-1];
  reg [`DZ_VMID_W-1:0] vmid_reg[0:DEPTH-1];
  reg vmid_all_reg[0:DEPTH-1];

  reg [DEPTH_W:0] head_reg;
  reg [DEPTH_W:0] head_next;
  reg [DEPTH_W:0] tail_reg;
  reg [DEPTH_W:0] tail_next;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] step_next;

  // Find last page of the range
  wire [`DZ_FENCE_RANGE_W-1:0] extra_pages = (s_fence_range == {`DZ_FENCE_RANGE_W{1'b0}}) ?
      {`DZ_FENCE_RANGE_W{1'b0}} : s_fence_range - 1'b1;
  wire block_carry = ({1'b0, s_fence_vpn[3:0]} + extra_pages) >= BLOCK_PAGES;
  wire [BLOCK_W-1:0] last_block = s_fence_vpn[`DZ_VPN_W-1:4] + {{BLOCK_W - 1{1'b0}}, block_carry};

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
  wire [BLOCK_W-1:0] head_block_first = vpn_reg[head][`DZ_VPN_W-1:4];
  wire two_blocks = head_block_first != block_last_reg[head];

  // Find whether this slice holds the head's page
  // A 4 KiB entry sits only in the slice its page hashes to, so the sets of the same index in the
  // other slices hold other pages, which a fence of that single page leaves in place.
  wire head_own_page = dz_slice_of(vpn_reg[head], NUM_SLICES) == SLICE_ID[`DZ_SLICE_W-1:0];

  // Count steps of the head descriptor
  localparam [STEP_W-1:0] BLOCK_STEPS = 1 << BLOCK_SETS_W;
  wire [STEP_W-1:0] steps = !head_address || single_reg[head] ? {{STEP_W - 1{1'b0}}, 1'b1} :
      two_blocks ? BLOCK_STEPS << 1 : BLOCK_STEPS;
  wire last_step = step_reg == steps - 1'b1;

  // Page whose set this step clears
  wire in_second = step_reg >= BLOCK_STEPS;
  wire [BLOCK_W-1:0] step_block = in_second ? block_last_reg[head] : head_block_first;
  wire [BLOCK_SETS_W-1:0] step_page = step_reg[BLOCK_SETS_W-1:0];
  wire [`DZ_VPN_W-1:0] block_vpn;
  generate
    if (SLICE_BITS == 0) begin : gen_no_slice_bits
      assign block_vpn = {step_block, step_page};
    end else begin : gen_slice_bits
      assign block_vpn = {step_block, step_page, {SLICE_BITS{1'b0}}};
    end
  endgenerate
  wire [`DZ_VPN_W-1:0] step_vpn = single_reg[head] ? vpn_reg[head] : block_vpn;

  wire step_fire = m_step_valid && m_step_ready;

  always @(*) begin
    head_next = head_reg + {{DEPTH_W{1'b0}}, step_fire && last_step};
    tail_next = tail_reg + {{DEPTH_W{1'b0}}, s_fence_valid};
    step_next = step_fire ? (last_step ? {STEP_W{1'b0}} : step_reg + 1'b1) : step_reg;
  end

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {DEPTH_W + 1{1'b0}};
      tail_reg <= {DEPTH_W + 1{1'b0}};
      step_reg <= {STEP_W{1'b0}};
    end else begin
      head_reg <= head_next;
      tail_reg <= tail_next;
      step_reg <= step_next;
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
      asid_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_asid;
      asid_all_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_asid_all;
      vmid_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_vmid;
      vmid_all_reg[tail_reg[DEPTH_W-1:0]] <= s_fence_vmid_all;
    end
  end

  assign m_step_valid = !empty && !rst;
  assign m_step_first = step_reg == {STEP_W{1'b0}};
  assign m_step_last = last_step;
  // Clear the set of a single page only in the slice that holds that page
  assign m_step_clear_set = head_address && (!single_reg[head] || head_own_page);
  assign m_step_set = dz_set_of(step_vpn, NUM_SLICES, SET_BITS);
  assign m_step_flush_all = head_acts && head_flush_all;
  assign m_step_sweep = head_sweep;
  assign m_step_splinter = head_address && head_type == `DZ_FENCE_HVVMA;
  assign m_step_type = head_type;
  assign m_step_addr_all = addr_all_reg[head];
  assign m_step_block_first = head_block_first;
  assign m_step_block_last = block_last_reg[head];
  assign m_step_asid = asid_reg[head];
  assign m_step_asid_all = asid_all_reg[head];
  assign m_step_vmid = vmid_reg[head];
  assign m_step_vmid_all = vmid_all_reg[head];

endmodule
