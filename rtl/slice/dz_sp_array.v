// L2 superpage array

`include "dz_defs.vh"

module dz_sp_array #(
    parameter integer ENTRIES = 32,
    parameter integer INDEX_W = 5
) (
    input wire clk,
    input wire rst,

    // Address space of the compare-stage operation
    input wire [   `DZ_VPN_W-1:0] key_vpn,
    input wire                    key_virt,
    input wire [  `DZ_ASID_W-1:0] key_asid,
    input wire [  `DZ_VMID_W-1:0] key_vmid,
    input wire                    key_s1bare,
    input wire [`DZ_DOMAIN_W-1:0] key_domain,

    // Access of the compare-stage operation
    input wire [ `DZ_ACC_W-1:0] access,
    input wire [`DZ_PRIV_W-1:0] priv,
    input wire                  s1_sum,
    input wire                  s1_mxr,
    input wire                  g_mxr,

    // Lookup result
    output wire                   look_hit,
    output wire                   look_allowed,
    output wire [  `DZ_PPN_W-1:0] look_ppn,
    output wire [ `DZ_SIZE_W-1:0] look_size,
    output wire [ `DZ_PBMT_W-1:0] look_pbmt,
    output wire                   look_global,
    output wire [ `DZ_PERM_W-1:0] look_perm,
    output wire [`DZ_GPERM_W-1:0] look_gperm,
    output wire [ `DZ_SIZE_W-1:0] look_s1_size,

    // Fill at the key address
    input wire                   fill_valid,
    input wire [  `DZ_PPN_W-1:0] fill_ppn,
    input wire [ `DZ_SIZE_W-1:0] fill_size,
    input wire [ `DZ_PBMT_W-1:0] fill_pbmt,
    input wire                   fill_global,
    input wire [ `DZ_PERM_W-1:0] fill_perm,
    input wire [`DZ_GPERM_W-1:0] fill_gperm,
    input wire [ `DZ_SIZE_W-1:0] fill_s1_size,

    // Fence invalidate by match
    input wire                        fence_valid,
    input wire [`DZ_FENCE_TYPE_W-1:0] fence_type,
    input wire                        fence_addr_all,
    input wire [       `DZ_VPN_W-1:4] fence_block_first,
    input wire [       `DZ_VPN_W-1:4] fence_block_last,
    input wire [      `DZ_ASID_W-1:0] fence_asid,
    input wire                        fence_asid_all,
    input wire [      `DZ_VMID_W-1:0] fence_vmid,
    input wire                        fence_vmid_all
);

  integer a;
  integer b;
  integer c;
  integer d;
  integer e;
  integer f;

  // Mask of VPN bits inside a page of each size
  function automatic [`DZ_VPN_W-1:0] low_mask;
    input [`DZ_SIZE_W-1:0] size;
    begin
      case (size)
        `DZ_SIZE_64K: low_mask = {{`DZ_VPN_W - 4{1'b0}}, {4{1'b1}}};
        `DZ_SIZE_2M: low_mask = {{`DZ_VPN_W - 9{1'b0}}, {9{1'b1}}};
        `DZ_SIZE_1G: low_mask = {{`DZ_VPN_W - 18{1'b0}}, {18{1'b1}}};
        `DZ_SIZE_512G: low_mask = {{`DZ_VPN_W - 27{1'b0}}, {27{1'b1}}};
        `DZ_SIZE_256T: low_mask = {{`DZ_VPN_W - 36{1'b0}}, {36{1'b1}}};
        default: low_mask = {`DZ_VPN_W{1'b0}};
      endcase
    end
  endfunction

  // Entry storage
  reg valid_reg[0:ENTRIES-1];
  reg valid_next[0:ENTRIES-1];
  reg [`DZ_VPN_W-1:0] vpn_reg[0:ENTRIES-1];
  reg virt_reg[0:ENTRIES-1];
  reg [`DZ_ASID_W-1:0] asid_reg[0:ENTRIES-1];
  reg [`DZ_VMID_W-1:0] vmid_reg[0:ENTRIES-1];
  reg s1bare_reg[0:ENTRIES-1];
  reg [`DZ_DOMAIN_W-1:0] domain_reg[0:ENTRIES-1];
  reg global_reg[0:ENTRIES-1];
  reg [`DZ_PPN_W-1:0] ppn_reg[0:ENTRIES-1];
  reg [`DZ_SIZE_W-1:0] size_reg[0:ENTRIES-1];
  reg [`DZ_PBMT_W-1:0] pbmt_reg[0:ENTRIES-1];
  reg [`DZ_PERM_W-1:0] perm_reg[0:ENTRIES-1];
  reg [`DZ_GPERM_W-1:0] gperm_reg[0:ENTRIES-1];
  reg [`DZ_SIZE_W-1:0] s1_size_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] victim_reg;
  reg [INDEX_W-1:0] victim_next;

  // Compare entries with the key
  reg [ENTRIES-1:0] space_match;
  reg [ENTRIES-1:0] hit_match;
  reg [ENTRIES-1:0] overlap;
  reg [`DZ_VPN_W-1:0] wide_mask;
  always @(*) begin
    for (a = 0; a < ENTRIES; a = a + 1) begin
      space_match[a] = valid_reg[a] && (virt_reg[a] == key_virt) &&
          (!key_virt || vmid_reg[a] == key_vmid) && (s1bare_reg[a] == key_s1bare) &&
          (domain_reg[a] == key_domain);
      hit_match[a] = space_match[a] && (global_reg[a] || asid_reg[a] == key_asid) &&
          ((vpn_reg[a] & ~low_mask(size_reg[a])) == (key_vpn & ~low_mask(size_reg[a])));
      wide_mask = low_mask(size_reg[a]) | low_mask(fill_size);
      overlap[a] = space_match[a] && (global_reg[a] || fill_global || asid_reg[a] == key_asid) &&
          ((vpn_reg[a] & ~wide_mask) == (key_vpn & ~wide_mask));
    end
  end

  // Check every entry's permissions for the access
  // An entry that hits has the key's V and stage-1 Bare bits, so its own copies stand
  // in for them. The check then runs beside the compare instead of after the hit mux.
  wire [ENTRIES-1:0] entry_allowed;
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : gen_entry_perm
      dz_l2_perm u_perm (
          .access (access),
          .priv   (priv),
          .virt   (virt_reg[g]),
          .s1bare (s1bare_reg[g]),
          .s1_sum (s1_sum),
          .s1_mxr (s1_mxr),
          .g_mxr  (g_mxr),
          .perm   (perm_reg[g]),
          .gperm  (gperm_reg[g]),
          .allowed(entry_allowed[g])
      );
    end
  endgenerate

  // Read the hit entry
  // At most one entry hits, so the match lines select the fields by AND-OR.
  reg [`DZ_PPN_W-1:0] hit_ppn;
  reg [`DZ_SIZE_W-1:0] hit_size;
  reg [`DZ_PBMT_W-1:0] hit_pbmt;
  reg hit_global;
  reg [`DZ_PERM_W-1:0] hit_perm;
  reg [`DZ_GPERM_W-1:0] hit_gperm;
  reg [`DZ_SIZE_W-1:0] hit_s1_size;
  always @(*) begin
    hit_ppn = {`DZ_PPN_W{1'b0}};
    hit_size = {`DZ_SIZE_W{1'b0}};
    hit_pbmt = {`DZ_PBMT_W{1'b0}};
    hit_global = 1'b0;
    hit_perm = {`DZ_PERM_W{1'b0}};
    hit_gperm = {`DZ_GPERM_W{1'b0}};
    hit_s1_size = {`DZ_SIZE_W{1'b0}};
    for (b = 0; b < ENTRIES; b = b + 1) begin
      if (hit_match[b]) begin
        hit_ppn = hit_ppn | ppn_reg[b];
        hit_size = hit_size | size_reg[b];
        hit_pbmt = hit_pbmt | pbmt_reg[b];
        hit_global = hit_global | global_reg[b];
        hit_perm = hit_perm | perm_reg[b];
        hit_gperm = hit_gperm | gperm_reg[b];
        hit_s1_size = hit_s1_size | s1_size_reg[b];
      end
    end
  end

  // Rebuild the granule inside the page
  // The VPN is wider than the PPN, but no page offset reaches past bit 35, so the top bits of
  // the offsets go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DZ_VPN_W-1:0] hit_low = key_vpn & low_mask(hit_size);
  wire [`DZ_VPN_W-1:0] fill_low = low_mask(fill_size);
  /* verilator lint_on UNUSEDSIGNAL */
  assign look_hit = |hit_match;
  assign look_allowed = |(hit_match & entry_allowed);
  assign look_ppn = hit_ppn | hit_low[`DZ_PPN_W-1:0];
  assign look_size = hit_size;
  assign look_pbmt = hit_pbmt;
  assign look_global = hit_global;
  assign look_perm = hit_perm;
  assign look_gperm = hit_gperm;
  assign look_s1_size = hit_s1_size;

  // Find the lowest overlapping entry and the lowest free entry
  // The doubling steps build prefix ORs as trees of two-input gates.
  reg [ENTRIES-1:0] overlap_upto;
  reg [ENTRIES-1:0] free_upto;
  reg [ENTRIES-1:0] overlap_first;
  reg [ENTRIES-1:0] free_first;
  reg [ENTRIES-1:0] free_entries;
  integer span;
  always @(*) begin
    for (c = 0; c < ENTRIES; c = c + 1) free_entries[c] = !valid_reg[c];
    overlap_upto = overlap;
    free_upto = free_entries;
    for (span = 1; span < ENTRIES; span = span * 2) begin
      overlap_upto = overlap_upto | (overlap_upto << span);
      free_upto = free_upto | (free_upto << span);
    end
    overlap_first = overlap & ~(overlap_upto << 1);
    free_first = free_entries & ~(free_upto << 1);
  end
  wire overlap_found = overlap_upto[ENTRIES-1];
  wire free_found = free_upto[ENTRIES-1];

  // Choose fill slot: an overlapped entry, else free, else round robin
  reg [ENTRIES-1:0] victim_select;
  always @(*) begin
    for (c = 0; c < ENTRIES; c = c + 1) victim_select[c] = (victim_reg == c[INDEX_W-1:0]);
  end
  wire [ENTRIES-1:0] spare_select = free_found ? free_first : victim_select;
  wire [ENTRIES-1:0] fill_select = overlap_found ? overlap_first : spare_select;

  // Match entries against the fence
  reg [ENTRIES-1:0] fence_match;
  reg space_hit;
  reg asid_hit;
  reg [`DZ_VPN_W-1:0] region_mask;
  reg address_hit;
  always @(*) begin
    for (d = 0; d < ENTRIES; d = d + 1) begin
      asid_hit = fence_asid_all || (!global_reg[d] && asid_reg[d] == fence_asid);
      case (fence_type)
        `DZ_FENCE_SFENCE: space_hit = !virt_reg[d] && asid_hit;
        `DZ_FENCE_HVVMA: space_hit = virt_reg[d] && vmid_reg[d] == fence_vmid && asid_hit;
        default: space_hit = virt_reg[d] && (fence_vmid_all || vmid_reg[d] == fence_vmid);
      endcase
      region_mask = low_mask(virt_reg[d] ? s1_size_reg[d] : size_reg[d]) | low_mask(size_reg[d]);
      address_hit = fence_addr_all || fence_type == `DZ_FENCE_HGVMA ||
          ((vpn_reg[d] & ~region_mask) == ({fence_block_first, 4'd0} & ~region_mask)) ||
          ((vpn_reg[d] & ~region_mask) == ({fence_block_last, 4'd0} & ~region_mask));
      fence_match[d] = valid_reg[d] && space_hit && address_hit;
    end
  end

  // Compute next valid bits
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      valid_next[e] = valid_reg[e];
      if (fill_valid && overlap[e]) valid_next[e] = 1'b0;
      if (fence_valid && fence_match[e]) valid_next[e] = 1'b0;
      if (fill_valid && fill_select[e]) valid_next[e] = 1'b1;
    end
    victim_next = victim_reg;
    if (fill_valid && !overlap_found && !free_found) begin
      victim_next = (victim_reg == ENTRIES[INDEX_W-1:0] - 1'b1) ? {INDEX_W{1'b0}} : victim_reg + 1'b1;
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      for (f = 0; f < ENTRIES; f = f + 1) valid_reg[f] <= 1'b0;
      victim_reg <= {INDEX_W{1'b0}};
    end else begin
      for (f = 0; f < ENTRIES; f = f + 1) valid_reg[f] <= valid_next[f];
      victim_reg <= victim_next;
    end
  end

  // Entry payload
  always @(posedge clk) begin : write_payload
    integer slot;
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (fill_valid && fill_select[slot]) begin
        vpn_reg[slot] <= key_vpn & ~low_mask(fill_size);
        virt_reg[slot] <= key_virt;
        asid_reg[slot] <= key_asid;
        vmid_reg[slot] <= key_vmid;
        s1bare_reg[slot] <= key_s1bare;
        domain_reg[slot] <= key_domain;
        global_reg[slot] <= fill_global;
        ppn_reg[slot] <= fill_ppn & ~fill_low[`DZ_PPN_W-1:0];
        size_reg[slot] <= fill_size;
        pbmt_reg[slot] <= fill_pbmt;
        perm_reg[slot] <= fill_perm;
        gperm_reg[slot] <= fill_gperm;
        s1_size_reg[slot] <= fill_s1_size;
      end
    end
  end

endmodule
