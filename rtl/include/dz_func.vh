// Desenzano-TLB shared functions, included inside module bodies

// Slice selected by the 4 KiB VPN
function automatic [`DZ_SLICE_W-1:0] dz_slice_of;
  input [`DZ_VPN_W-1:0] vpn;
  input integer slices;
  reg [1:0] hash;
  begin
    hash = vpn[1:0] ^ vpn[11:10] ^ vpn[13:12];
    if (slices == 4) dz_slice_of = hash;
    else if (slices == 2) dz_slice_of = {1'b0, hash[0]};
    else dz_slice_of = 2'b00;
  end
endfunction

// Number of VPN bits used by the slice select
function automatic integer dz_slice_bits;
  input integer slices;
  begin
    if (slices == 4) dz_slice_bits = 2;
    else if (slices == 2) dz_slice_bits = 1;
    else dz_slice_bits = 0;
  end
endfunction

// Set index: the set bits just above the slice bits
// The result is as wide as the PARITY_LOG set field, which bounds SET_BITS (dz_l2_lookup checks it).
function automatic [7:0] dz_set_of;
  input [`DZ_VPN_W-1:0] vpn;
  input integer slices;
  input integer set_bits;
  reg [`DZ_VPN_W-1:0] shifted;
  begin
    shifted = vpn >> dz_slice_bits(slices);
    dz_set_of = shifted[7:0] & ((8'd1 << set_bits) - 8'd1);
  end
endfunction

// Fence cover of an address space by V, ASID and VMID, without the address
// A miss slot passes space_global low, because its answer's global bit is not known yet. An
// ASID-specific fence then covers the slot by its ASID alone.
function automatic dz_fence_space;
  input [`DZ_FENCE_TYPE_W-1:0] fence_kind;
  input [`DZ_ASID_W-1:0] named_asid;
  input every_asid;
  input [`DZ_VMID_W-1:0] named_vmid;
  input every_vmid;
  input space_virt;
  input space_global;
  input [`DZ_ASID_W-1:0] space_asid;
  input [`DZ_VMID_W-1:0] space_vmid;
  begin
    case (fence_kind)
      `DZ_FENCE_SFENCE:
      dz_fence_space = !space_virt && (every_asid || (!space_global && (space_asid == named_asid)));
      `DZ_FENCE_HVVMA:
      dz_fence_space = space_virt && (space_vmid == named_vmid) &&
          (every_asid || (!space_global && (space_asid == named_asid)));
      `DZ_FENCE_HGVMA: dz_fence_space = space_virt && (every_vmid || (space_vmid == named_vmid));
      default: dz_fence_space = 1'b0;
    endcase
  end
endfunction

// Page bits a fence range compare ignores at a page size, never fewer than a 16-page block
function automatic [`DZ_VPN_W-1:0] dz_block_span;
  input [`DZ_SIZE_W-1:0] size;
  begin
    case (size)
      `DZ_SIZE_2M: dz_block_span = {{(`DZ_VPN_W - 9) {1'b0}}, 9'h1FF};
      `DZ_SIZE_1G: dz_block_span = {{(`DZ_VPN_W - 18) {1'b0}}, 18'h3_FFFF};
      `DZ_SIZE_512G: dz_block_span = {{(`DZ_VPN_W - 27) {1'b0}}, 27'h7FF_FFFF};
      `DZ_SIZE_256T: dz_block_span = {{(`DZ_VPN_W - 36) {1'b0}}, 36'hF_FFFF_FFFF};
      default: dz_block_span = {{(`DZ_VPN_W - 4) {1'b0}}, 4'hF};
    endcase
  end
endfunction

// Page size of a leaf at a page-table level
function automatic [`DZ_SIZE_W-1:0] dz_level_size;
  input [`DZ_LEVEL_W-1:0] level;
  input napot;
  begin
    case (level)
      3'd1: dz_level_size = `DZ_SIZE_2M;
      3'd2: dz_level_size = `DZ_SIZE_1G;
      3'd3: dz_level_size = `DZ_SIZE_512G;
      3'd4: dz_level_size = `DZ_SIZE_256T;
      default: dz_level_size = napot ? `DZ_SIZE_64K : `DZ_SIZE_4K;
    endcase
  end
endfunction

// Return 1 when a page, with the span bits ignored, lies in either 16-page block of a fence
function automatic dz_block_meets;
  input [`DZ_VPN_W-1:0] page;
  input [`DZ_VPN_W-1:0] span;
  input [`DZ_VPN_W-1:4] first;
  input [`DZ_VPN_W-1:4] last;
  begin
    dz_block_meets = (((page ^ {first, 4'd0}) & ~span) == {`DZ_VPN_W{1'b0}}) ||
        (((page ^ {last, 4'd0}) & ~span) == {`DZ_VPN_W{1'b0}});
  end
endfunction

// Nine-bit table index of a page at a level
function automatic [8:0] dz_table_index;
  input [44:0] page;
  input [`DZ_LEVEL_W-1:0] level;
  begin
    case (level)
      3'd1: dz_table_index = page[17:9];
      3'd2: dz_table_index = page[26:18];
      3'd3: dz_table_index = page[35:27];
      3'd4: dz_table_index = page[44:36];
      default: dz_table_index = page[8:0];
    endcase
  end
endfunction
