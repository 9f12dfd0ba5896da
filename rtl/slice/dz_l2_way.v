// L2 way compare

`include "dz_defs.vh"

module dz_l2_way #(
    parameter integer TAG_W = 37,
    parameter integer RAM_W = 133,
    parameter integer PARITY_EN = 1
) (
    // Word read from the way
    input wire [RAM_W-1:0] word,

    // Address space of the operation
    input wire [       TAG_W-1:0] key_tag,
    input wire                    key_virt,
    input wire [  `DZ_ASID_W-1:0] key_asid,
    input wire [  `DZ_VMID_W-1:0] key_vmid,
    input wire                    key_s1bare,
    input wire [`DZ_DOMAIN_W-1:0] key_domain,
    input wire                    key_global,

    // Single-page fence of the key's page
    input wire [`DZ_FENCE_TYPE_W-1:0] fence_type,
    input wire [      `DZ_ASID_W-1:0] fence_asid,
    input wire                        fence_asid_all,
    input wire [      `DZ_VMID_W-1:0] fence_vmid,

    // Compare results
    output wire hit,
    output wire overlap,
    output wire fenced,
    output wire parity_error,

    // Entry fields
    output wire                   entry_virt,
    output wire                   entry_global,
    output wire [ `DZ_ASID_W-1:0] entry_asid,
    output wire [ `DZ_VMID_W-1:0] entry_vmid,
    output wire [  `DZ_PPN_W-1:0] entry_ppn,
    output wire [ `DZ_PBMT_W-1:0] entry_pbmt,
    output wire [ `DZ_PERM_W-1:0] entry_perm,
    output wire [`DZ_GPERM_W-1:0] entry_gperm,
    output wire [ `DZ_SIZE_W-1:0] entry_s1_size
);

  // The shared fence function reads only some of its inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // Word layout
  localparam integer ASID_LO = TAG_W;
  localparam integer VMID_LO = ASID_LO + `DZ_ASID_W;
  localparam integer VIRT_BIT = VMID_LO + `DZ_VMID_W;
  localparam integer S1BARE_BIT = VIRT_BIT + 1;
  localparam integer DOMAIN_LO = S1BARE_BIT + 1;
  localparam integer GLOBAL_BIT = DOMAIN_LO + `DZ_DOMAIN_W;
  localparam integer PPN_LO = GLOBAL_BIT + 1;
  localparam integer PBMT_LO = PPN_LO + `DZ_PPN_W;
  localparam integer PERM_LO = PBMT_LO + `DZ_PBMT_W;
  localparam integer GPERM_LO = PERM_LO + `DZ_PERM_W;
  localparam integer S1_SIZE_LO = GPERM_LO + `DZ_GPERM_W;
  localparam integer PARITY_TAG_BIT = S1_SIZE_LO + `DZ_SIZE_W;
  localparam integer PARITY_DATA_BIT = PARITY_TAG_BIT + 1;

  // Unpack fields
  wire [TAG_W-1:0] entry_tag = word[TAG_W-1:0];
  wire entry_s1bare = word[S1BARE_BIT];
  wire [`DZ_DOMAIN_W-1:0] entry_domain = word[DOMAIN_LO+:`DZ_DOMAIN_W];
  assign entry_asid = word[ASID_LO+:`DZ_ASID_W];
  assign entry_vmid = word[VMID_LO+:`DZ_VMID_W];
  assign entry_virt = word[VIRT_BIT];
  assign entry_global = word[GLOBAL_BIT];
  assign entry_ppn = word[PPN_LO+:`DZ_PPN_W];
  assign entry_pbmt = word[PBMT_LO+:`DZ_PBMT_W];
  assign entry_perm = word[PERM_LO+:`DZ_PERM_W];
  assign entry_gperm = word[GPERM_LO+:`DZ_GPERM_W];
  assign entry_s1_size = word[S1_SIZE_LO+:`DZ_SIZE_W];

  // Compare tag and address space
  wire tag_equal = entry_tag == key_tag;
  wire space = tag_equal && (entry_virt == key_virt) &&
      (!key_virt || entry_vmid == key_vmid) && (entry_s1bare == key_s1bare) &&
      (entry_domain == key_domain);
  assign hit = space && (entry_global || entry_asid == key_asid);
  assign overlap = space && (entry_global || key_global || entry_asid == key_asid);

  // Match the fence by V, VMID and ASID, keeping global entries from an ASID fence
  assign fenced = tag_equal && dz_fence_space(
      fence_type,
      fence_asid,
      fence_asid_all,
      fence_vmid,
      1'b0,
      entry_virt,
      entry_global,
      entry_asid,
      entry_vmid
  );

  // Check parity of both halves
  generate
    if (PARITY_EN != 0) begin : gen_parity
      assign parity_error = (^word[PPN_LO-1:0] != word[PARITY_TAG_BIT]) ||
          (^word[PARITY_TAG_BIT-1:PPN_LO] != word[PARITY_DATA_BIT]);
    end else begin : gen_no_parity
      assign parity_error = 1'b0;
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // Bits above the layout are padding of the macro width
  wire unused_padding = ^word;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
