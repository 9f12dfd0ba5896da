// L2 fence history

`include "dz_defs.vh"

module dz_fence_history #(
    parameter integer NUM_CORES = 8,
    parameter integer DEPTH = 32,
    parameter integer AGE_W = 6
) (
    input wire clk,
    input wire rst,

    // Fence entering stage 1
    input wire                        s_enter_valid,
    input wire [`DZ_FENCE_TYPE_W-1:0] s_enter_type,
    input wire [      `DZ_ASID_W-1:0] s_enter_asid,
    input wire                        s_enter_asid_all,
    input wire [      `DZ_VMID_W-1:0] s_enter_vmid,
    input wire                        s_enter_vmid_all,
    input wire                        s_enter_addr_all,
    input wire [       `DZ_VPN_W-1:4] s_enter_first,
    input wire [       `DZ_VPN_W-1:4] s_enter_last,

    // Ingress entries offered, taken and released
    input wire                s_req_valid,
    input wire                s_req_take,
    input wire [`DZ_PORT_W:0] s_req_entry,
    input wire                s_release_valid,
    input wire [`DZ_PORT_W:0] s_release_entry,

    // New miss in the compare stage, judged against the fences ahead of it
    input  wire [`DZ_EPOCH_W-1:0] count,
    input  wire [   `DZ_PORT_W:0] miss_entry,
    input  wire [`DZ_EPOCH_W-1:0] miss_epoch,
    input  wire                   miss_virt,
    input  wire [ `DZ_ASID_W-1:0] miss_asid,
    input  wire [ `DZ_VMID_W-1:0] miss_vmid,
    output wire [      AGE_W-1:0] miss_age,
    output wire                   miss_stale,
    output wire [      DEPTH-1:0] miss_cover,

    // Completion in the compare stage, judged by its leaf page
    input  wire [ `DZ_VPN_W-1:4] leaf_block,
    input  wire [`DZ_SIZE_W-1:0] leaf_size,
    input  wire                  leaf_global,
    input  wire [     DEPTH-1:0] leaf_cover,
    output wire                  leaf_stale
);

  // The shared functions read only some of their inputs
  /* verilator lint_off UNUSEDSIGNAL */
  `include "dz_func.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer BLOCK_W = `DZ_VPN_W - 4;
  localparam integer ENTRY_IDS = 2 << `DZ_PORT_W;

  // Two ingress entries for each of the two ports of a core
  localparam integer ENTRIES = (4 * NUM_CORES < ENTRY_IDS) ? 4 * NUM_CORES : ENTRY_IDS;
  localparam integer EPOCHS = 1 << `DZ_EPOCH_W;

  // An ingress entry is old once this many fences have entered since it can last have been empty
  // A miss is sent at most NUM_CORES fences behind the slice count, because the sequencer holds
  // one fence per core and the L1 applies a fence only after every slice has. While the entry's
  // count plus NUM_CORES stays below EPOCHS, the 5-bit distance of the miss's request epoch is
  // exact, and beyond that it may alias, so the miss counts as older than the history.
  localparam integer INGRESS_LIMIT = EPOCHS - NUM_CORES;
  localparam [`DZ_EPOCH_W-1:0] INGRESS_OLD = INGRESS_LIMIT[`DZ_EPOCH_W-1:0];

  integer k;
  integer e;

  // Descriptors, newest first
  reg slot_valid_reg[0:DEPTH-1];
  reg [`DZ_FENCE_TYPE_W-1:0] slot_type_reg[0:DEPTH-1];
  reg [`DZ_ASID_W-1:0] slot_asid_reg[0:DEPTH-1];
  reg slot_asid_all_reg[0:DEPTH-1];
  reg [`DZ_VMID_W-1:0] slot_vmid_reg[0:DEPTH-1];
  reg slot_vmid_all_reg[0:DEPTH-1];
  reg slot_addr_all_reg[0:DEPTH-1];
  reg [BLOCK_W-1:0] slot_first_reg[0:DEPTH-1];
  reg [BLOCK_W-1:0] slot_last_reg[0:DEPTH-1];

  // Fences entered since each ingress entry can last have been empty
  reg [`DZ_EPOCH_W-1:0] ingress_reg[0:ENTRIES-1];
  reg [`DZ_EPOCH_W-1:0] ingress_next[0:ENTRIES-1];
  reg taken_reg[0:ENTRIES-1];
  reg taken_next[0:ENTRIES-1];
  reg entered_reg;

  // Count fences per ingress entry
  // The network offers a request whenever an entry holds one that was never taken, so with
  // nothing offered every entry not taken since its release is empty. Its count restarts then,
  // from the fence of the cycle before, which keeps a miss written in this cycle counted.
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      ingress_next[e] = ingress_reg[e];
      taken_next[e]   = taken_reg[e];
      if (!s_req_valid && !taken_reg[e]) begin
        ingress_next[e] = {{(`DZ_EPOCH_W - 1) {1'b0}}, entered_reg};
      end
      if (s_req_take && s_req_entry == e[`DZ_PORT_W:0]) taken_next[e] = 1'b1;
      if (s_release_valid && s_release_entry == e[`DZ_PORT_W:0]) begin
        ingress_next[e] = {`DZ_EPOCH_W{1'b0}};
        taken_next[e]   = 1'b0;
      end
      if (s_enter_valid && ingress_next[e] != INGRESS_OLD) begin
        ingress_next[e] = ingress_next[e] + 1'b1;
      end
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < DEPTH; k = k + 1) slot_valid_reg[k] <= 1'b0;
      for (e = 0; e < ENTRIES; e = e + 1) begin
        ingress_reg[e] <= {`DZ_EPOCH_W{1'b0}};
        taken_reg[e]   <= 1'b0;
      end
      entered_reg <= 1'b0;
    end else begin
      if (s_enter_valid) begin
        slot_valid_reg[0] <= 1'b1;
        for (k = 1; k < DEPTH; k = k + 1) slot_valid_reg[k] <= slot_valid_reg[k-1];
      end
      for (e = 0; e < ENTRIES; e = e + 1) begin
        ingress_reg[e] <= ingress_next[e];
        taken_reg[e]   <= taken_next[e];
      end
      entered_reg <= s_enter_valid;
    end
  end

  // Shift a descriptor in
  always @(posedge clk) begin
    if (s_enter_valid) begin
      slot_type_reg[0] <= s_enter_type;
      slot_asid_reg[0] <= s_enter_asid;
      slot_asid_all_reg[0] <= s_enter_asid_all;
      slot_vmid_reg[0] <= s_enter_vmid;
      slot_vmid_all_reg[0] <= s_enter_vmid_all;
      slot_addr_all_reg[0] <= s_enter_addr_all;
      slot_first_reg[0] <= s_enter_first;
      slot_last_reg[0] <= s_enter_last;
      for (k = 1; k < DEPTH; k = k + 1) begin
        slot_type_reg[k] <= slot_type_reg[k-1];
        slot_asid_reg[k] <= slot_asid_reg[k-1];
        slot_asid_all_reg[k] <= slot_asid_all_reg[k-1];
        slot_vmid_reg[k] <= slot_vmid_reg[k-1];
        slot_vmid_all_reg[k] <= slot_vmid_all_reg[k-1];
        slot_addr_all_reg[k] <= slot_addr_all_reg[k-1];
        slot_first_reg[k] <= slot_first_reg[k-1];
        slot_last_reg[k] <= slot_last_reg[k-1];
      end
    end
  end

  // Judge a new miss
  // The fences at ages below its distance entered after its request epoch. A fence of all
  // addresses that covers its address space makes it stale now, an address SFENCE.VMA or
  // HFENCE.VVMA is kept for the completion, and an address HFENCE.GVMA is left to walk marks.
  wire [`DZ_EPOCH_W-1:0] distance = count - miss_epoch;
  wire [31:0] distance_wide = {{(32 - `DZ_EPOCH_W) {1'b0}}, distance};
  wire beyond = distance_wide > DEPTH;
  reg ingress_old;
  always @(*) begin
    ingress_old = 1'b1;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (miss_entry == e[`DZ_PORT_W:0]) ingress_old = ingress_reg[e] == INGRESS_OLD;
    end
  end
  reg [DEPTH-1:0] ahead;
  reg [DEPTH-1:0] space_hit;
  reg [DEPTH-1:0] wide_hit;
  reg [DEPTH-1:0] cover_hit;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      ahead[k] = k < distance_wide;
      space_hit[k] = dz_fence_space(
        slot_type_reg[k],
        slot_asid_reg[k],
        slot_asid_all_reg[k],
        slot_vmid_reg[k],
        slot_vmid_all_reg[k],
        miss_virt,
        1'b0,
        miss_asid,
        miss_vmid
      );
      wide_hit[k] = ahead[k] && (!slot_valid_reg[k] || (space_hit[k] && slot_addr_all_reg[k]));
      cover_hit[k] = ahead[k] && slot_valid_reg[k] && space_hit[k] && !slot_addr_all_reg[k] &&
          (slot_type_reg[k] != `DZ_FENCE_HGVMA);
    end
  end

  assign miss_age   = beyond ? DEPTH[AGE_W-1:0] : distance_wide[AGE_W-1:0];
  assign miss_stale = ingress_old || beyond || (|wide_hit);
  assign miss_cover = cover_hit;

  // Keep the VPN bits above the leaf page within the 16-page blocks
  reg [BLOCK_W-1:0] keep;
  always @(*) begin
    keep = {BLOCK_W{1'b1}};
    case (leaf_size)
      `DZ_SIZE_2M: keep = {{(BLOCK_W - 5) {1'b1}}, 5'h0};
      `DZ_SIZE_1G: keep = {{(BLOCK_W - 14) {1'b1}}, 14'h0};
      `DZ_SIZE_512G: keep = {{(BLOCK_W - 23) {1'b1}}, 23'h0};
      `DZ_SIZE_256T: keep = {{(BLOCK_W - 32) {1'b1}}, 32'h0};
      default: keep = {BLOCK_W{1'b1}};
    endcase
  end

  // Judge a completion by the address fences recorded for its miss
  // An ASID-specific fence does not cover a global leaf.
  reg [DEPTH-1:0] leaf_hit;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      leaf_hit[k] = leaf_cover[k] && !(leaf_global && !slot_asid_all_reg[k]) &&
          ((((leaf_block ^ slot_first_reg[k]) & keep) == {BLOCK_W{1'b0}}) ||
           (((leaf_block ^ slot_last_reg[k]) & keep) == {BLOCK_W{1'b0}}));
    end
  end

  assign leaf_stale = |leaf_hit;

endmodule
