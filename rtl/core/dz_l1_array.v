// L1 TLB entry array

`include "dz_defs.vh"

module dz_l1_array #(
    parameter integer ENTRIES = 48,
    parameter integer SVNAPOT_EN = 1
) (
    input wire clk,
    input wire rst,

    // Lookup
    input  wire                  lookup_valid,
    input  wire [ `DZ_VPN_W-1:0] lookup_vpn,
    input  wire                  lookup_virt,
    input  wire [`DZ_ASID_W-1:0] lookup_asid_v0,
    input  wire [`DZ_ASID_W-1:0] lookup_asid_v1,
    input  wire [`DZ_VMID_W-1:0] lookup_vmid,
    input  wire                  lookup_s1bare_v1,
    input  wire                  lookup_need_x,
    input  wire                  lookup_need_r,
    input  wire                  lookup_need_wd,
    input  wire                  lookup_mxr,
    input  wire                  lookup_user,
    input  wire                  lookup_sum,
    input  wire                  lookup_s1_check,
    input  wire                  lookup_g_check,
    input  wire                  lookup_gmxr,
    output wire [   ENTRIES-1:0] lookup_match,
    output wire                  lookup_hit,
    output wire [ `DZ_PPN_W-1:0] lookup_ppn,
    output wire [`DZ_SIZE_W-1:0] lookup_size,
    output wire [`DZ_PBMT_W-1:0] lookup_pbmt,

    // Fill
    input wire                   fill_valid,
    input wire [  `DZ_VPN_W-1:0] fill_vpn,
    input wire [ `DZ_SIZE_W-1:0] fill_size,
    input wire                   fill_virt,
    input wire [ `DZ_ASID_W-1:0] fill_asid,
    input wire [ `DZ_VMID_W-1:0] fill_vmid,
    input wire                   fill_s1bare,
    input wire                   fill_global,
    input wire [  `DZ_PPN_W-1:0] fill_ppn,
    input wire [ `DZ_PBMT_W-1:0] fill_pbmt,
    input wire [ `DZ_PERM_W-1:0] fill_perm,
    input wire [`DZ_GPERM_W-1:0] fill_gperm,
    input wire [ `DZ_SIZE_W-1:0] fill_s1_size,

    // Invalidate by match
    input wire                         fence_valid,
    input wire [ `DZ_FENCE_TYPE_W-1:0] fence_type,
    input wire [        `DZ_VPN_W-1:0] fence_vpn,
    input wire                         fence_addr_all,
    input wire [`DZ_FENCE_RANGE_W-1:0] fence_range,
    input wire [       `DZ_ASID_W-1:0] fence_asid,
    input wire                         fence_asid_all,
    input wire [       `DZ_VMID_W-1:0] fence_vmid,
    input wire                         fence_vmid_all,

    // Fence blocks, for the miss slots
    output wire [`DZ_VPN_W-1:0] fence_first_base,
    output wire                 fence_two_blocks,
    output wire                 fence_every_page
);

  localparam integer PAGE_BITS = 36;
  localparam integer BLOCK_BITS = 4;
  localparam integer BLOCK_W = `DZ_VPN_W - BLOCK_BITS;

  // The shared helpers read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // VPN bits inside a page of the given size
  function automatic [PAGE_BITS-1:0] page_mask;
    input [`DZ_SIZE_W-1:0] size;
    begin
      case (size)
        `DZ_SIZE_64K: page_mask = (SVNAPOT_EN != 0) ? 36'h0_0000_000F : 36'h0_0000_0000;
        `DZ_SIZE_2M: page_mask = 36'h0_0000_01FF;
        `DZ_SIZE_1G: page_mask = 36'h0_0003_FFFF;
        `DZ_SIZE_512G: page_mask = 36'h0_07FF_FFFF;
        `DZ_SIZE_256T: page_mask = 36'hF_FFFF_FFFF;
        default: page_mask = 36'h0_0000_0000;
      endcase
    end
  endfunction

  // Equal above the masked bits
  function automatic vpn_equal;
    input [`DZ_VPN_W-1:0] a;
    input [`DZ_VPN_W-1:0] b;
    input [PAGE_BITS-1:0] mask;
    begin
      vpn_equal = ((a ^ b) & ~{{(`DZ_VPN_W - PAGE_BITS) {1'b0}}, mask}) == {`DZ_VPN_W{1'b0}};
    end
  endfunction

  // Entry state
  reg  [    ENTRIES-1:0] valid_reg;
  reg  [    ENTRIES-1:0] valid_next;
  reg  [    ENTRIES-1:0] used_reg;
  reg  [    ENTRIES-1:0] used_next;
  reg  [    ENTRIES-1:0] used_fill;
  reg  [    ENTRIES-1:0] used_lookup;
  reg  [    ENTRIES-1:0] virt_reg;
  reg  [    ENTRIES-1:0] global_reg;
  reg  [    ENTRIES-1:0] s1bare_reg;
  reg  [  `DZ_VPN_W-1:0] vpn_reg           [0:ENTRIES-1];
  reg  [ `DZ_SIZE_W-1:0] size_reg          [0:ENTRIES-1];
  reg  [ `DZ_SIZE_W-1:0] s1_size_reg       [0:ENTRIES-1];
  reg  [ `DZ_ASID_W-1:0] asid_reg          [0:ENTRIES-1];
  reg  [ `DZ_VMID_W-1:0] vmid_reg          [0:ENTRIES-1];
  reg  [  `DZ_PPN_W-1:0] ppn_reg           [0:ENTRIES-1];
  reg  [ `DZ_PBMT_W-1:0] pbmt_reg          [0:ENTRIES-1];
  reg  [ `DZ_PERM_W-1:0] perm_reg          [0:ENTRIES-1];
  reg  [`DZ_GPERM_W-1:0] gperm_reg         [0:ENTRIES-1];

  // Lookup results
  reg  [    ENTRIES-1:0] vpn_hit;
  reg  [    ENTRIES-1:0] key_v0_hit;
  reg  [    ENTRIES-1:0] key_v1_hit;
  reg  [    ENTRIES-1:0] match;
  reg  [    ENTRIES-1:0] allowed;
  wire [    ENTRIES-1:0] hit_vector;
  reg  [  `DZ_PPN_W-1:0] entry_ppn         [0:ENTRIES-1];
  reg  [  `DZ_PPN_W-1:0] hit_ppn;
  reg  [ `DZ_SIZE_W-1:0] hit_size;
  reg  [ `DZ_PBMT_W-1:0] hit_pbmt;

  // Fill results
  wire [  PAGE_BITS-1:0] fill_mask;
  reg  [    ENTRIES-1:0] overlap;
  wire [    ENTRIES-1:0] victim;

  // Fence results
  reg  [    ENTRIES-1:0] fence_hit;
  wire [    BLOCK_W-1:0] fence_block_first;
  wire [    BLOCK_W-1:0] fence_block_last;
  wire [   BLOCK_BITS:0] fence_span;
  wire                   fence_one_page;
  wire [  PAGE_BITS-1:0] fence_block_mask;

  // Compare every entry against both context keys
  // Pick by V only after the compare, so the V input never reaches the tag comparators.
  always @* begin : match_entries
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      vpn_hit[i] = valid_reg[i] && vpn_equal(vpn_reg[i], lookup_vpn, page_mask(size_reg[i]));
      key_v0_hit[i] = !virt_reg[i] && (global_reg[i] || (asid_reg[i] == lookup_asid_v0));
      key_v1_hit[i] = virt_reg[i] && (global_reg[i] || (asid_reg[i] == lookup_asid_v1)) &&
          (vmid_reg[i] == lookup_vmid) && (s1bare_reg[i] == lookup_s1bare_v1);
      match[i] = vpn_hit[i] && (lookup_virt ? key_v1_hit[i] : key_v0_hit[i]);
    end
  end

  // Merge the page offset into every entry's PPN
  // Do it beside the compare with each entry's own size, so the select is the last step.
  always @* begin : merge_offsets
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      entry_ppn[i] = ppn_reg[i] | {{(`DZ_PPN_W - PAGE_BITS) {1'b0}},
                                   lookup_vpn[PAGE_BITS-1:0] & page_mask(size_reg[i])};
    end
  end

  // Check permissions of every entry
  always @* begin : check_permissions
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      allowed[i] = (!lookup_s1_check ||
          ((!lookup_need_x || perm_reg[i][`DZ_PERM_X]) &&
           (!lookup_need_r || perm_reg[i][`DZ_PERM_R] ||
            (lookup_mxr && perm_reg[i][`DZ_PERM_X])) &&
           (!lookup_need_wd || (perm_reg[i][`DZ_PERM_W_BIT] && perm_reg[i][`DZ_PERM_D])) &&
           (lookup_user ? perm_reg[i][`DZ_PERM_U] :
            (!perm_reg[i][`DZ_PERM_U] || (lookup_sum && !lookup_need_x))))) &&
          (!lookup_g_check ||
          ((!lookup_need_x || gperm_reg[i][`DZ_GPERM_X]) &&
           (!lookup_need_r || gperm_reg[i][`DZ_GPERM_R] ||
            (lookup_gmxr && gperm_reg[i][`DZ_GPERM_X])) &&
           (!lookup_need_wd || (gperm_reg[i][`DZ_GPERM_W_BIT] && gperm_reg[i][`DZ_GPERM_D]))));
    end
  end

  assign hit_vector = match & allowed;

  // Select the matching entry
  // Select by the match alone, which is one-hot, and leave the permission check to the hit bit.
  always @* begin : select_match
    integer i;
    hit_ppn  = {`DZ_PPN_W{1'b0}};
    hit_size = {`DZ_SIZE_W{1'b0}};
    hit_pbmt = {`DZ_PBMT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit_ppn  = hit_ppn | ({`DZ_PPN_W{match[i]}} & entry_ppn[i]);
      hit_size = hit_size | ({`DZ_SIZE_W{match[i]}} & size_reg[i]);
      hit_pbmt = hit_pbmt | ({`DZ_PBMT_W{match[i]}} & pbmt_reg[i]);
    end
  end

  assign lookup_match = match;
  assign lookup_hit = |hit_vector;
  assign lookup_ppn = hit_ppn;
  assign lookup_size = hit_size;
  assign lookup_pbmt = hit_pbmt;

  // Find entries the new page overlaps
  assign fill_mask = page_mask(fill_size);

  always @* begin : find_overlaps
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      overlap[i] = valid_reg[i] && (virt_reg[i] == fill_virt) &&
          vpn_equal(vpn_reg[i], fill_vpn, page_mask(size_reg[i]) | fill_mask) &&
          (global_reg[i] || fill_global || (asid_reg[i] == fill_asid)) &&
          (!fill_virt || ((vmid_reg[i] == fill_vmid) && (s1bare_reg[i] == fill_s1bare)));
    end
  end

  // Pick the victim: invalid first, else not recently used
  // The victim never depends on the fill, which keeps the overlap compare off this path. Entries
  // the new page overlaps are cleared as well, so a page filled twice costs one entry at most.
  assign victim = (~valid_reg != {ENTRIES{1'b0}}) ? (~valid_reg & (valid_reg + 1'b1)) :
      (~used_reg & (used_reg + 1'b1));

  // Find the fence blocks
  assign fence_block_first = fence_vpn[`DZ_VPN_W-1:BLOCK_BITS];
  assign fence_span = {1'b0, fence_vpn[BLOCK_BITS-1:0]} +
      ((fence_range == {`DZ_FENCE_RANGE_W{1'b0}}) ? {(BLOCK_BITS + 1) {1'b0}} :
       (fence_range[BLOCK_BITS:0] - 1'b1));
  assign fence_two_blocks = fence_span[BLOCK_BITS];
  assign fence_every_page = fence_addr_all || (fence_range > `DZ_FENCE_RANGE_MAX);
  assign fence_block_last = fence_block_first + 1'b1;
  assign fence_first_base = {fence_block_first, {BLOCK_BITS{1'b0}}};

  // Widen the compare to whole blocks for a range of two pages or more
  // A single page compares every VPN bit above the entry's page offset. Only the range bits feed
  // this mask, so the entry compares see no adder.
  assign fence_one_page = fence_range[`DZ_FENCE_RANGE_W-1:1] == {(`DZ_FENCE_RANGE_W - 1) {1'b0}};
  assign fence_block_mask = {{(PAGE_BITS - BLOCK_BITS) {1'b0}}, {BLOCK_BITS{!fence_one_page}}};

  // Match every entry against the fence
  // Type 3 is reserved and matches nothing. HFENCE.GVMA names a guest-physical page, which the
  // entries do not hold, so it matches every address.
  always @* begin : match_fence
    integer i;
    reg [PAGE_BITS-1:0] mask;
    reg space_hit;
    reg address_hit;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      space_hit = dz_fence_space(
        fence_type,
        fence_asid,
        fence_asid_all,
        fence_vmid,
        fence_vmid_all,
        virt_reg[i],
        global_reg[i],
        asid_reg[i],
        vmid_reg[i]
      );
      mask = page_mask((fence_type == `DZ_FENCE_HVVMA) ? s1_size_reg[i] : size_reg[i]) |
          fence_block_mask;
      address_hit = (fence_type == `DZ_FENCE_HGVMA) || fence_every_page ||
          vpn_equal(vpn_reg[i], fence_vpn, mask) ||
          (fence_two_blocks && vpn_equal(vpn_reg[i], {fence_block_last, {BLOCK_BITS{1'b0}}}, mask));
      fence_hit[i] = space_hit && address_hit;
    end
  end

  // Update valid bits
  always @* begin
    valid_next = valid_reg;
    if (fence_valid) begin
      valid_next = valid_next & ~fence_hit;
    end
    if (fill_valid) begin
      valid_next = (valid_next & ~overlap) | victim;
    end
  end

  // Update recently used bits
  // Form the fill and the lookup update apart and pick one last, because the fill valid bit can
  // arrive late from a fence compare in the miss slots.
  always @* begin
    used_fill = used_reg | victim;
    if (&used_fill) begin
      used_fill = victim;
    end
    used_lookup = lookup_valid ? (used_reg | hit_vector) : used_reg;
    if (&used_lookup) begin
      used_lookup = hit_vector;
    end
    used_next = fill_valid ? used_fill : used_lookup;
  end

  // Registers
  always @(posedge clk) begin : update_registers
    integer i;
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      used_reg  <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= valid_next;
      used_reg  <= used_next;
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (fill_valid && victim[i]) begin
        virt_reg[i]    <= fill_virt;
        global_reg[i]  <= fill_global;
        s1bare_reg[i]  <= fill_s1bare;
        vpn_reg[i]     <= fill_vpn & ~{{(`DZ_VPN_W - PAGE_BITS) {1'b0}}, fill_mask};
        size_reg[i]    <= fill_size;
        s1_size_reg[i] <= fill_s1_size;
        asid_reg[i]    <= fill_asid;
        vmid_reg[i]    <= fill_vmid;
        ppn_reg[i]     <= fill_ppn & ~{{(`DZ_PPN_W - PAGE_BITS) {1'b0}}, fill_mask};
        pbmt_reg[i]    <= fill_pbmt;
        perm_reg[i]    <= fill_perm;
        gperm_reg[i]   <= fill_gperm;
      end
    end
  end

endmodule
