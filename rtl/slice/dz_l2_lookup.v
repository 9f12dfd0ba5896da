// L2 set lookup and fill

`include "dz_defs.vh"

module dz_l2_lookup #(
    parameter integer PARITY_EN = 1,
    parameter integer SET_BITS = 8,
    parameter integer SP_ENTRIES = 32,
    parameter integer SP_INDEX_W = 5,
    parameter integer TAG_W = 37,
    parameter integer RAM_W = 133,
    parameter integer BLOCK_SET_BITS = 2
) (
    input wire clk,
    input wire rst,

    // Set-array macros, one per way
    input  wire                sram_read,
    input  wire [SET_BITS-1:0] read_set,
    output wire [         3:0] ram_en,
    output wire [         3:0] ram_we,
    output wire [SET_BITS-1:0] ram_addr,
    output wire [   RAM_W-1:0] ram_wdata,
    input  wire [ 4*RAM_W-1:0] ram_rdata,

    // Set of the stage-2 operation
    input wire [SET_BITS-1:0] set,
    input wire                sram,

    // Address space of the operation
    input wire [       TAG_W-1:0] key_tag,
    input wire [   `DZ_VPN_W-1:0] key_vpn,
    input wire                    key_virt,
    input wire [  `DZ_ASID_W-1:0] key_asid,
    input wire [  `DZ_VMID_W-1:0] key_vmid,
    input wire                    key_s1bare,
    input wire [`DZ_DOMAIN_W-1:0] key_domain,
    input wire                    key_global,

    // Access to check
    input wire                  lookup,
    input wire [ `DZ_ACC_W-1:0] access,
    input wire [`DZ_PRIV_W-1:0] priv,
    input wire                  s1_sum,
    input wire                  s1_mxr,
    input wire                  g_mxr,

    // Sweep filter matches
    input wire [3:0] check_way_match,

    // Valid-bit clears
    input wire                clear_all,
    input wire                clear_splinter,
    input wire                clear_range,
    input wire [SET_BITS-1:0] range_first_set,
    input wire [SET_BITS-1:0] range_last_set,
    input wire                sweep,

    // Fill of the set or the superpage array
    input  wire                   fill_set,
    input  wire                   fill_sp,
    input  wire [  `DZ_PPN_W-1:0] fill_ppn,
    input  wire [ `DZ_SIZE_W-1:0] fill_size,
    input  wire [ `DZ_PBMT_W-1:0] fill_pbmt,
    input  wire                   fill_global,
    input  wire [ `DZ_PERM_W-1:0] fill_perm,
    input  wire [`DZ_GPERM_W-1:0] fill_gperm,
    input  wire [ `DZ_SIZE_W-1:0] fill_s1_size,
    output wire                   write_valid,

    // Fence of the stage-2 set and superpage invalidate by match
    input wire                        fence_valid,
    input wire                        fence_read,
    input wire [`DZ_FENCE_TYPE_W-1:0] fence_type,
    input wire                        fence_addr_all,
    input wire [       `DZ_VPN_W-1:4] fence_block_first,
    input wire [       `DZ_VPN_W-1:4] fence_block_last,
    input wire [      `DZ_ASID_W-1:0] fence_asid,
    input wire                        fence_asid_all,
    input wire [      `DZ_VMID_W-1:0] fence_vmid,
    input wire                        fence_vmid_all,

    // Ways of the set
    output wire [             3:0] way_valid,
    output wire [             3:0] parity_error,
    output wire [             3:0] way_virt,
    output wire [             3:0] way_global,
    output wire [4*`DZ_ASID_W-1:0] check_way_asid,
    output wire [4*`DZ_VMID_W-1:0] check_way_vmid,

    // Permitted hit
    output wire                   look_hit,
    output wire [  `DZ_PPN_W-1:0] look_ppn,
    output wire [ `DZ_SIZE_W-1:0] look_size,
    output wire [ `DZ_PBMT_W-1:0] look_pbmt,
    output wire                   look_global,
    output wire [ `DZ_PERM_W-1:0] look_perm,
    output wire [`DZ_GPERM_W-1:0] look_gperm,
    output wire [ `DZ_SIZE_W-1:0] look_s1_size
);

  localparam integer WAYS = 4;
  localparam integer SET_BITS_MAX = 8;

  // Refuse to elaborate with more set bits than the set index and PARITY_LOG carry
  // Verilog-2005 has no elaboration-time error task, so the branch instantiates a module that
  // does not exist and is named for the rule.
  generate
    if (SET_BITS > SET_BITS_MAX) begin : gen_set_bits_limit
      dz_l2_set_bits_must_be_8_or_less u_set_bits_limit ();
    end
  endgenerate

  integer a;
  integer f;

  // Write stage registers
  reg write_valid_reg;
  reg [SET_BITS-1:0] write_set_reg;
  reg [1:0] write_way_reg;
  reg [RAM_W-1:0] write_word_reg;

  // Ways of the stage-2 read that the write stage overrides
  reg [WAYS-1:0] forward_reg;
  reg [WAYS-1:0] forward_next;

  // Drive the macros
  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : gen_ram_ctrl
      assign ram_en[g] = sram_read || (write_valid_reg && write_way_reg == g);
      assign ram_we[g] = write_valid_reg && write_way_reg == g;
    end
  endgenerate
  assign ram_addr = write_valid_reg ? write_set_reg : read_set;

  // Hold the data pins low outside a write cycle
  // The gate also keeps the register's fast-corner clock-to-output clear of the
  // macro's hold check before placement.
  assign ram_wdata = write_valid_reg ? write_word_reg : {RAM_W{1'b0}};
  assign write_valid = write_valid_reg;

  // Compare ways
  wire [WAYS-1:0] way_hit;
  wire [WAYS-1:0] way_overlap;
  wire [`DZ_ASID_W-1:0] way_asid[0:WAYS-1];
  wire [`DZ_VMID_W-1:0] way_vmid[0:WAYS-1];
  wire [`DZ_PPN_W-1:0] way_ppn[0:WAYS-1];
  wire [`DZ_PBMT_W-1:0] way_pbmt[0:WAYS-1];
  wire [`DZ_PERM_W-1:0] way_perm[0:WAYS-1];
  wire [`DZ_GPERM_W-1:0] way_gperm[0:WAYS-1];
  wire [`DZ_SIZE_W-1:0] way_s1_size[0:WAYS-1];
  wire [WAYS-1:0] way_parity;
  wire [WAYS-1:0] way_fenced;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : gen_way
      // Forward the word of a fill written this cycle
      wire [RAM_W-1:0] word = forward_reg[g] ? write_word_reg : ram_rdata[g*RAM_W+:RAM_W];

      dz_l2_way #(
          .TAG_W    (TAG_W),
          .RAM_W    (RAM_W),
          .PARITY_EN(PARITY_EN)
      ) u_way (
          .word          (word),
          .key_tag       (key_tag),
          .key_virt      (key_virt),
          .key_asid      (key_asid),
          .key_vmid      (key_vmid),
          .key_s1bare    (key_s1bare),
          .key_domain    (key_domain),
          .key_global    (key_global),
          .fence_type    (fence_type),
          .fence_asid    (fence_asid),
          .fence_asid_all(fence_asid_all),
          .fence_vmid    (fence_vmid),
          .hit           (way_hit[g]),
          .fenced        (way_fenced[g]),
          .overlap       (way_overlap[g]),
          .parity_error  (way_parity[g]),
          .entry_virt    (way_virt[g]),
          .entry_global  (way_global[g]),
          .entry_asid    (way_asid[g]),
          .entry_vmid    (way_vmid[g]),
          .entry_ppn     (way_ppn[g]),
          .entry_pbmt    (way_pbmt[g]),
          .entry_perm    (way_perm[g]),
          .entry_gperm   (way_gperm[g]),
          .entry_s1_size (way_s1_size[g])
      );

      assign check_way_asid[g*`DZ_ASID_W+:`DZ_ASID_W] = way_asid[g];
      assign check_way_vmid[g*`DZ_VMID_W+:`DZ_VMID_W] = way_vmid[g];
    end
  endgenerate

  // Read valid bits and choose the fill way
  wire [WAYS-1:0] set_valid;
  wire [WAYS-1:0] way_live;
  wire [1:0] fill_way;

  dz_l2_valid #(
      .SET_BITS      (SET_BITS),
      .BLOCK_SET_BITS(BLOCK_SET_BITS)
  ) u_valid (
      .clk           (clk),
      .rst           (rst),
      .read_set      (read_set),
      .set           (set),
      .set_valid     (set_valid),
      .way_live      (way_live),
      .way_overlap   (way_overlap),
      .parity_error  (parity_error),
      .clear_all     (clear_all),
      .clear_splinter(clear_splinter),
      .clear_ways    (fence_read ? way_fenced : {WAYS{1'b0}}),
      .clear_range   (clear_range),
      .range_first   (range_first_set),
      .range_last    (range_last_set),
      .sweep         (sweep),
      .sweep_match   (check_way_match),
      .fill_set      (fill_set),
      .fill_splinter (key_virt && (fill_s1_size != `DZ_SIZE_4K)),
      .fill_way      (fill_way)
  );

  // Pack the fill word
  wire [RAM_W-1:0] fill_word;
  dz_l2_pack #(
      .TAG_W    (TAG_W),
      .RAM_W    (RAM_W),
      .PARITY_EN(PARITY_EN)
  ) u_pack (
      .tag        (key_tag),
      .virt       (key_virt),
      .asid       (key_asid),
      .vmid       (key_vmid),
      .s1bare     (key_s1bare),
      .domain     (key_domain),
      .global_page(fill_global),
      .ppn        (fill_ppn),
      .pbmt       (fill_pbmt),
      .perm       (fill_perm),
      .gperm      (fill_gperm),
      .s1_size    (fill_s1_size),
      .word       (fill_word)
  );

  // Write the fill a cycle later
  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
      forward_reg <= {WAYS{1'b0}};
    end else begin
      write_valid_reg <= fill_set;
      forward_reg <= forward_next;
    end
  end

  // Mark the way of this fill for a read of the same set issued now
  // The read sees the old word because the fill writes in the next cycle.
  always @(*) begin
    forward_next = {WAYS{1'b0}};
    if (fill_set && read_set == set) forward_next[fill_way] = 1'b1;
  end

  always @(posedge clk) begin
    write_set_reg  <= set;
    write_way_reg  <= fill_way;
    write_word_reg <= fill_word;
  end

  // Drop ways with a parity error
  assign parity_error = sram ? (set_valid & way_parity) : {WAYS{1'b0}};
  assign way_valid = set_valid;
  assign way_live = set_valid & ~parity_error;

  // Drop ways a pending sweep covers
  wire [WAYS-1:0] blocked = lookup ? check_way_match : {WAYS{1'b0}};
  wire [WAYS-1:0] set_hits = way_live & way_hit & ~blocked;

  // Search the superpage array and check the access against each entry
  wire sp_hit;
  wire sp_allowed;
  wire [`DZ_PPN_W-1:0] sp_ppn;
  wire [`DZ_SIZE_W-1:0] sp_size;
  wire [`DZ_PBMT_W-1:0] sp_pbmt;
  wire sp_global;
  wire [`DZ_PERM_W-1:0] sp_perm;
  wire [`DZ_GPERM_W-1:0] sp_gperm;
  wire [`DZ_SIZE_W-1:0] sp_s1_size;

  dz_sp_array #(
      .ENTRIES(SP_ENTRIES),
      .INDEX_W(SP_INDEX_W)
  ) u_sp_array (
      .clk              (clk),
      .rst              (rst),
      .key_vpn          (key_vpn),
      .key_virt         (key_virt),
      .key_asid         (key_asid),
      .key_vmid         (key_vmid),
      .key_s1bare       (key_s1bare),
      .key_domain       (key_domain),
      .access           (access),
      .priv             (priv),
      .s1_sum           (s1_sum),
      .s1_mxr           (s1_mxr),
      .g_mxr            (g_mxr),
      .look_hit         (sp_hit),
      .look_allowed     (sp_allowed),
      .look_ppn         (sp_ppn),
      .look_size        (sp_size),
      .look_pbmt        (sp_pbmt),
      .look_global      (sp_global),
      .look_perm        (sp_perm),
      .look_gperm       (sp_gperm),
      .look_s1_size     (sp_s1_size),
      .fill_valid       (fill_sp),
      .fill_ppn         (fill_ppn),
      .fill_size        (fill_size),
      .fill_pbmt        (fill_pbmt),
      .fill_global      (fill_global),
      .fill_perm        (fill_perm),
      .fill_gperm       (fill_gperm),
      .fill_s1_size     (fill_s1_size),
      .fence_valid      (fence_valid),
      .fence_type       (fence_type),
      .fence_addr_all   (fence_addr_all),
      .fence_block_first(fence_block_first),
      .fence_block_last (fence_block_last),
      .fence_asid       (fence_asid),
      .fence_asid_all   (fence_asid_all),
      .fence_vmid       (fence_vmid),
      .fence_vmid_all   (fence_vmid_all)
  );

  // Pick the hit entry
  reg set_hit;
  reg [1:0] hit_way;
  always @(*) begin
    set_hit = 1'b0;
    hit_way = 2'd0;
    for (a = WAYS - 1; a >= 0; a = a - 1) begin
      if (set_hits[a]) begin
        set_hit = 1'b1;
        hit_way = a[1:0];
      end
    end
  end

  wire [`DZ_PPN_W-1:0] hit_ppn = set_hit ? way_ppn[hit_way] : sp_ppn;
  wire [`DZ_SIZE_W-1:0] hit_size = set_hit ? `DZ_SIZE_4K : sp_size;
  wire [`DZ_PBMT_W-1:0] hit_pbmt = set_hit ? way_pbmt[hit_way] : sp_pbmt;
  wire hit_global = set_hit ? way_global[hit_way] : sp_global;
  wire [`DZ_PERM_W-1:0] hit_perm = set_hit ? way_perm[hit_way] : sp_perm;
  wire [`DZ_GPERM_W-1:0] hit_gperm = set_hit ? way_gperm[hit_way] : sp_gperm;
  wire [`DZ_SIZE_W-1:0] hit_s1_size = set_hit ? way_s1_size[hit_way] : sp_s1_size;

  // Check permissions of every way in parallel
  wire [WAYS-1:0] way_allowed;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : gen_way_perm
      dz_l2_perm u_perm (
          .access (access),
          .priv   (priv),
          .virt   (key_virt),
          .s1bare (key_s1bare),
          .s1_sum (s1_sum),
          .s1_mxr (s1_mxr),
          .g_mxr  (g_mxr),
          .perm   (way_perm[g]),
          .gperm  (way_gperm[g]),
          .allowed(way_allowed[g])
      );
    end
  endgenerate

  // Take the permission of the first hit way, else of the superpage
  reg [WAYS-1:0] first_hit;
  reg lower_hit;
  always @(*) begin
    lower_hit = 1'b0;
    for (f = 0; f < WAYS; f = f + 1) begin
      first_hit[f] = set_hits[f] && !lower_hit;
      lower_hit = lower_hit || set_hits[f];
    end
  end

  wire set_allowed = |(first_hit & way_allowed);

  // Return the permitted hit
  assign look_hit = set_allowed || (!set_hit && sp_hit && sp_allowed);
  assign look_ppn = hit_ppn;
  assign look_size = hit_size;
  assign look_pbmt = hit_pbmt;
  assign look_global = hit_global;
  assign look_perm = hit_perm;
  assign look_gperm = hit_gperm;
  assign look_s1_size = hit_s1_size;

endmodule
