// Fence coverage rules

// VPN bits inside a page of the given size
function automatic [`DZ_VPN_W-1:0] dz_cover_offset;
  input [`DZ_SIZE_W-1:0] size;
  begin
    case (size)
      `DZ_SIZE_64K: dz_cover_offset = 38'h000_0000_000F;
      `DZ_SIZE_2M: dz_cover_offset = 38'h000_0000_01FF;
      `DZ_SIZE_1G: dz_cover_offset = 38'h000_0003_FFFF;
      `DZ_SIZE_512G: dz_cover_offset = 38'h000_07FF_FFFF;
      `DZ_SIZE_256T: dz_cover_offset = 38'h0F_FFFF_FFFF;
      default: dz_cover_offset = 38'h0;
    endcase
  end
endfunction

// Check that a fence range overlaps the page that holds a VPN
function automatic dz_cover_addr;
  input [`DZ_VPN_W-1:0] fence_vpn;
  input fence_addr_all;
  input [`DZ_FENCE_RANGE_W-1:0] fence_range;
  input [`DZ_VPN_W-1:0] vpn;
  input [`DZ_SIZE_W-1:0] size;
  reg [`DZ_VPN_W:0] first;
  reg [`DZ_VPN_W:0] last;
  reg [`DZ_VPN_W:0] base;
  reg [`DZ_VPN_W:0] top;
  begin
    first = {1'b0, fence_vpn};
    last = first + ((fence_range == 0) ? 0 : {{(`DZ_VPN_W - `DZ_FENCE_RANGE_W + 1) {1'b0}}, fence_range} - 1);
    base = {1'b0, vpn & ~dz_cover_offset(size)};
    top = base + {1'b0, dz_cover_offset(size)};
    dz_cover_addr = fence_addr_all || ((base <= last) && (top >= first));
  end
endfunction

// Check that a fence covers a translation. The match size is the VS-stage leaf size for
// HFENCE.VVMA and the page size otherwise. The guest-physical address of a translation made
// by both stages is not known here, so an address HFENCE.GVMA may cover any of them.
function automatic dz_fence_covers;
  input [`DZ_FENCE_TYPE_W-1:0] fence_type;
  input [`DZ_VPN_W-1:0] fence_vpn;
  input fence_addr_all;
  input [`DZ_FENCE_RANGE_W-1:0] fence_range;
  input [`DZ_ASID_W-1:0] fence_asid;
  input fence_asid_all;
  input [`DZ_VMID_W-1:0] fence_vmid;
  input fence_vmid_all;
  input virt;
  input s1bare;
  input global_page;
  input [`DZ_ASID_W-1:0] asid;
  input [`DZ_VMID_W-1:0] vmid;
  input [`DZ_VPN_W-1:0] vpn;
  input [`DZ_SIZE_W-1:0] match_size;
  reg asid_hit;
  reg addr_hit;
  begin
    asid_hit = fence_asid_all || (!global_page && (asid == fence_asid));
    addr_hit = dz_cover_addr(fence_vpn, fence_addr_all, fence_range, vpn, match_size);
    case (fence_type)
      `DZ_FENCE_SFENCE: dz_fence_covers = !virt && asid_hit && addr_hit;
      `DZ_FENCE_HVVMA: dz_fence_covers = virt && !s1bare && (vmid == fence_vmid) && asid_hit && addr_hit;
      `DZ_FENCE_HGVMA:
      dz_fence_covers = virt && (fence_vmid_all || (vmid == fence_vmid)) && (!s1bare || addr_hit);
      default: dz_fence_covers = 1'b0;
    endcase
  end
endfunction
