// L1 TLB reference rules

`include "dz_defs.vh"

package l1_tlb_ref_pkg;

  typedef bit [`DZ_CTX_W-1:0] ctx_t;
  typedef bit [`DZ_SNAP_W-1:0] snap_t;

  // Response as the core sees it
  typedef struct packed {
    bit [`DZ_FAULT_W-1:0]   fault;
    bit [`DZ_PPN_W-1:0]     ppn;
    bit [`DZ_SIZE_W-1:0]    size;
    bit [`DZ_PBMT_W-1:0]    pbmt;
    bit [`DZ_RSP_GPA_W-1:0] gpa;
    bit                     implicit;
  } rsp_t;

  // Slice answer on a return bus
  typedef struct packed {
    bit [`DZ_FAULT_W-1:0] fault;
    bit [`DZ_PPN_W-1:0]   ppn;
    bit [`DZ_SIZE_W-1:0]  size;
    bit [`DZ_PBMT_W-1:0]  pbmt;
    bit [`DZ_GPA_W-1:0]   gpa;
    bit                   implicit;
    bit                   fill;
    bit                   global_page;
    bit [`DZ_PERM_W-1:0]  perm;
    bit [`DZ_GPERM_W-1:0] gperm;
    bit [`DZ_SIZE_W-1:0]  s1_size;
  } ret_t;

  // Cached translation as the L1 may hold it
  typedef struct {
    bit                   virt;
    bit [`DZ_ASID_W-1:0]  asid;
    bit [`DZ_VMID_W-1:0]  vmid;
    bit                   s1bare;
    bit                   global_page;
    bit [`DZ_VPN_W-1:0]   vpn;
    bit [`DZ_SIZE_W-1:0]  size;
    bit [`DZ_SIZE_W-1:0]  s1_size;
    bit [`DZ_PPN_W-1:0]   ppn;
    bit [`DZ_PBMT_W-1:0]  pbmt;
    bit [`DZ_PERM_W-1:0]  perm;
    bit [`DZ_GPERM_W-1:0] gperm;
    longint               added;
    longint               removed;
  } entry_t;

  // Phase-2 fence descriptor
  typedef struct {
    bit [`DZ_FENCE_TYPE_W-1:0]  kind;
    bit [`DZ_VPN_W-1:0]         vpn;
    bit                         addr_all;
    bit [`DZ_FENCE_RANGE_W-1:0] range;
    bit [`DZ_ASID_W-1:0]        asid;
    bit                         asid_all;
    bit [`DZ_VMID_W-1:0]        vmid;
    bit                         vmid_all;
    longint                     at;
    longint                     index;
    bit                         entered;
  } fence_t;

  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Pages of 4 KiB in the page space, which a fence range wraps around
  localparam longint unsigned PAGE_SPACE = 64'd1 << `DZ_VPN_W;

  // Context fields
  function automatic bit [63:0] satp_of(ctx_t ctx);
    return ctx[`DZ_CTX_SATP_HI:`DZ_CTX_SATP_LO];
  endfunction

  function automatic bit [63:0] vsatp_of(ctx_t ctx);
    return ctx[`DZ_CTX_VSATP_HI:`DZ_CTX_VSATP_LO];
  endfunction

  function automatic bit [63:0] hgatp_of(ctx_t ctx);
    return ctx[`DZ_CTX_HGATP_HI:`DZ_CTX_HGATP_LO];
  endfunction

  function automatic bit [3:0] mode_of(bit [63:0] atp);
    return atp[63:60];
  endfunction

  function automatic bit [`DZ_ASID_W-1:0] asid_of(bit [63:0] atp);
    return atp[59:44];
  endfunction

  function automatic bit [`DZ_VMID_W-1:0] vmid_of(bit [63:0] atp);
    return atp[57:44];
  endfunction

  function automatic bit [63:0] make_atp(bit [3:0] mode, bit [15:0] id, bit [43:0] root);
    return {mode, id, root};
  endfunction

  function automatic ctx_t make_ctx(bit [63:0] satp, bit [63:0] vsatp, bit [63:0] hgatp, bit sum,
                                    bit mxr, bit vsum, bit vmxr);
    ctx_t ctx = '0;
    ctx[`DZ_CTX_SATP_HI:`DZ_CTX_SATP_LO] = satp;
    ctx[`DZ_CTX_VSATP_HI:`DZ_CTX_VSATP_LO] = vsatp;
    ctx[`DZ_CTX_HGATP_HI:`DZ_CTX_HGATP_LO] = hgatp;
    ctx[`DZ_CTX_SUM] = sum;
    ctx[`DZ_CTX_MXR] = mxr;
    ctx[`DZ_CTX_VSUM] = vsum;
    ctx[`DZ_CTX_VMXR] = vmxr;
    return ctx;
  endfunction

  // Snapshot a miss carries: the stage-1 register of its V, and the G stage at V=1 only
  function automatic snap_t snapshot_of(ctx_t ctx, bit virt);
    snap_t snap = '0;
    bit [63:0] hgatp = hgatp_of(ctx);
    snap[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO] = virt ? vsatp_of(ctx) : satp_of(ctx);
    if (virt) begin
      snap[`DZ_SNAP_G_ROOT_HI:`DZ_SNAP_G_ROOT_LO] = hgatp[43:2];
      snap[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO] = vmid_of(hgatp);
      snap[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO] = mode_of(hgatp);
      snap[`DZ_SNAP_G_MXR] = ctx[`DZ_CTX_MXR];
      snap[`DZ_SNAP_G_ADUE] = ctx[`DZ_CTX_MADUE];
      snap[`DZ_SNAP_G_PBMTE] = ctx[`DZ_CTX_MPBMTE];
    end
    snap[`DZ_SNAP_S1_SUM] = virt ? ctx[`DZ_CTX_VSUM] : ctx[`DZ_CTX_SUM];
    snap[`DZ_SNAP_S1_MXR] = virt ? (ctx[`DZ_CTX_VMXR] || ctx[`DZ_CTX_MXR]) : ctx[`DZ_CTX_MXR];
    snap[`DZ_SNAP_S1_ADUE] = virt ? ctx[`DZ_CTX_HADUE] : ctx[`DZ_CTX_MADUE];
    snap[`DZ_SNAP_S1_PBMTE] = virt ? ctx[`DZ_CTX_HPBMTE] : ctx[`DZ_CTX_MPBMTE];
    snap[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO] = ctx[`DZ_CTX_DOMAIN_HI:`DZ_CTX_DOMAIN_LO];
    return snap;
  endfunction

  // Context with the fields of a snapshot and every other field zero
  function automatic ctx_t context_of(snap_t snap, bit virt);
    ctx_t ctx = '0;
    if (virt) begin
      ctx[`DZ_CTX_VSATP_HI:`DZ_CTX_VSATP_LO] = snap[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO];
      ctx[`DZ_CTX_HGATP_HI:`DZ_CTX_HGATP_LO] = {
        snap[`DZ_SNAP_G_MODE_HI:`DZ_SNAP_G_MODE_LO],
        2'b00,
        snap[`DZ_SNAP_G_VMID_HI:`DZ_SNAP_G_VMID_LO],
        snap[`DZ_SNAP_G_ROOT_HI:`DZ_SNAP_G_ROOT_LO],
        2'b00
      };
      ctx[`DZ_CTX_VSUM] = snap[`DZ_SNAP_S1_SUM];
      ctx[`DZ_CTX_VMXR] = snap[`DZ_SNAP_S1_MXR];
      ctx[`DZ_CTX_MXR] = snap[`DZ_SNAP_G_MXR];
      ctx[`DZ_CTX_HADUE] = snap[`DZ_SNAP_S1_ADUE];
      ctx[`DZ_CTX_HPBMTE] = snap[`DZ_SNAP_S1_PBMTE];
      ctx[`DZ_CTX_MADUE] = snap[`DZ_SNAP_G_ADUE];
      ctx[`DZ_CTX_MPBMTE] = snap[`DZ_SNAP_G_PBMTE];
    end else begin
      ctx[`DZ_CTX_SATP_HI:`DZ_CTX_SATP_LO] = snap[`DZ_SNAP_S1_ATP_HI:`DZ_SNAP_S1_ATP_LO];
      ctx[`DZ_CTX_SUM] = snap[`DZ_SNAP_S1_SUM];
      ctx[`DZ_CTX_MXR] = snap[`DZ_SNAP_S1_MXR];
      ctx[`DZ_CTX_MADUE] = snap[`DZ_SNAP_S1_ADUE];
      ctx[`DZ_CTX_MPBMTE] = snap[`DZ_SNAP_S1_PBMTE];
    end
    ctx[`DZ_CTX_DOMAIN_HI:`DZ_CTX_DOMAIN_LO] = snap[`DZ_SNAP_DOMAIN_HI:`DZ_SNAP_DOMAIN_LO];
    return ctx;
  endfunction

  function automatic bit mode_known(bit [3:0] mode);
    return mode == `DZ_MODE_BARE || mode == `DZ_MODE_SV39 || mode == `DZ_MODE_SV48 ||
        mode == `DZ_MODE_SV57;
  endfunction

  // VPN bits inside a page
  function automatic bit [`DZ_VPN_W-1:0] offset_mask(bit [`DZ_SIZE_W-1:0] size);
    case (size)
      `DZ_SIZE_64K: return 'hF;
      `DZ_SIZE_2M: return 'h1FF;
      `DZ_SIZE_1G: return 'h3_FFFF;
      `DZ_SIZE_512G: return 'h7FF_FFFF;
      `DZ_SIZE_256T: return 'hF_FFFF_FFFF;
      default: return 'h0;
    endcase
  endfunction

  // Slice of a VPN: VPN[1:0] ^ VPN[11:10] ^ VPN[13:12], fewer bits for fewer slices
  function automatic int slice_of(bit [`DZ_VPN_W-1:0] vpn, int slices);
    bit [1:0] h = vpn[1:0] ^ vpn[11:10] ^ vpn[13:12];
    if (slices == 4) return int'(h);
    if (slices == 2) return int'(h[0]);
    return 0;
  endfunction

  // Answer the L1 gives by itself, if any, in the priority order of the specification table
  function automatic bit local_answer(bit [63:0] va, bit [1:0] priv, bit virt, ctx_t ctx,
                                      bit hyp_en, output rsp_t rsp);
    bit [3:0] sm = mode_of(satp_of(ctx));
    bit [3:0] vm = mode_of(vsatp_of(ctx));
    bit [3:0] hm = mode_of(hgatp_of(ctx));
    bit [3:0] first_stage = virt ? vm : sm;
    bit [3:0] first_walk = !virt ? sm : (vm == `DZ_MODE_BARE) ? hm : vm;
    rsp = '0;
    rsp.size = `DZ_SIZE_4K;
    if (virt && !hyp_en) begin
      rsp.fault = `DZ_FAULT_ACCESS;
      return 1;
    end
    if (priv == `DZ_PRIV_M || (!virt && sm == `DZ_MODE_BARE) ||
        (virt && vm == `DZ_MODE_BARE && hm == `DZ_MODE_BARE)) begin
      if (va[63:56] != 0) rsp.fault = `DZ_FAULT_ACCESS;
      else rsp.ppn = va[55:12];
      return 1;
    end
    if (!mode_known(first_walk)) begin
      rsp.fault = `DZ_FAULT_ACCESS;
      return 1;
    end
    if ((first_stage == `DZ_MODE_SV39 && va != {{25{va[38]}}, va[38:0]}) ||
        (first_stage == `DZ_MODE_SV48 && va != {{16{va[47]}}, va[47:0]}) ||
        (first_stage == `DZ_MODE_SV57 && va != {{7{va[56]}}, va[56:0]})) begin
      rsp.fault = `DZ_FAULT_PAGE;
      return 1;
    end

    // The whole VA is the guest-physical address reported
    if (virt && vm == `DZ_MODE_BARE &&
        ((hm == `DZ_MODE_SV39 && va >= 64'h200_0000_0000) ||
         (hm == `DZ_MODE_SV48 && va >= 64'h4_0000_0000_0000) ||
         (hm == `DZ_MODE_SV57 && va >= 64'h800_0000_0000_0000))) begin
      rsp.fault = `DZ_FAULT_GUEST;
      rsp.gpa   = va;
      return 1;
    end
    if (virt && !mode_known(hm)) begin
      rsp.fault = `DZ_FAULT_ACCESS;
      return 1;
    end
    return 0;
  endfunction

  // Permission of a cached translation for one access
  function automatic bit access_allowed(bit [`DZ_PERM_W-1:0] perm, bit [`DZ_GPERM_W-1:0] gperm,
                                        bit [1:0] access, bit [1:0] priv, bit virt, ctx_t ctx);
    bit s1bare = virt && mode_of(vsatp_of(ctx)) == `DZ_MODE_BARE;
    bit gbare = mode_of(hgatp_of(ctx)) == `DZ_MODE_BARE;
    bit mxr = ctx[`DZ_CTX_MXR] || (virt && ctx[`DZ_CTX_VMXR]);
    bit sum = virt ? ctx[`DZ_CTX_VSUM] : ctx[`DZ_CTX_SUM];
    bit r = perm[`DZ_PERM_R], w = perm[`DZ_PERM_W_BIT], x = perm[`DZ_PERM_X];
    bit u = perm[`DZ_PERM_U], d = perm[`DZ_PERM_D];
    bit gr = gperm[`DZ_GPERM_R], gw = gperm[`DZ_GPERM_W_BIT], gx = gperm[`DZ_GPERM_X];
    bit gd = gperm[`DZ_GPERM_D];
    if (!s1bare) begin
      case (access)
        `DZ_ACC_FETCH: if (!x) return 0;
        `DZ_ACC_LOAD: if (!(r || (x && mxr))) return 0;
        default: if (!(w && d)) return 0;
      endcase
      if (priv == `DZ_PRIV_U && !u) return 0;
      if (priv != `DZ_PRIV_U && u && (access == `DZ_ACC_FETCH || !sum)) return 0;
    end
    if (virt && !gbare) begin
      case (access)
        `DZ_ACC_FETCH: if (!gx) return 0;
        `DZ_ACC_LOAD: if (!(gr || (gx && ctx[`DZ_CTX_MXR]))) return 0;
        default: if (!(gw && gd)) return 0;
      endcase
    end
    return 1;
  endfunction

  // Entry's address space against the current context
  function automatic bit same_space(entry_t e, bit virt, ctx_t ctx);
    if (e.virt != virt) return 0;
    if (!virt) return e.global_page || e.asid == asid_of(satp_of(ctx));
    return e.vmid == vmid_of(
        hgatp_of(ctx)
    ) && e.s1bare == (mode_of(
        vsatp_of(ctx)
    ) == `DZ_MODE_BARE) && (e.global_page || e.asid == asid_of(
        vsatp_of(ctx)
    ));
  endfunction

  function automatic bit page_holds(bit [`DZ_VPN_W-1:0] base, bit [`DZ_SIZE_W-1:0] size,
                                    bit [`DZ_VPN_W-1:0] vpn);
    return (vpn & ~offset_mask(size)) == (base & ~offset_mask(size));
  endfunction

  // Fence must invalidate the entry (exact range, no over-invalidation)
  // A range that passes the top page goes on at page 0.
  function automatic bit fence_covers(fence_t f, entry_t e);
    bit asid_hit = f.asid_all || (!e.global_page && e.asid == f.asid);
    bit [`DZ_SIZE_W-1:0] size = (f.kind == `DZ_FENCE_HVVMA) ? e.s1_size : e.size;
    longint unsigned first = 64'(f.vpn);
    longint unsigned last = first + ((f.range == 0) ? 64'd0 : 64'(f.range) - 64'd1);
    longint unsigned base = 64'(e.vpn) & ~64'(offset_mask(size));
    longint unsigned top = base + 64'(offset_mask(size));
    bit addr_hit = f.addr_all || (base <= last && top >= first) ||
        (last >= PAGE_SPACE && base <= last - PAGE_SPACE);
    case (f.kind)
      `DZ_FENCE_SFENCE: return !e.virt && asid_hit && addr_hit;
      `DZ_FENCE_HVVMA: return e.virt && e.vmid == f.vmid && asid_hit && addr_hit;
      `DZ_FENCE_HGVMA: return e.virt && (f.vmid_all || e.vmid == f.vmid);
      default: return 0;
    endcase
  endfunction

  // Fence covers the address space of a miss: V, ASID and VMID as the fence type names them, with
  // the global bit of the answer not yet known
  function automatic bit fence_covers_miss(fence_t f, bit virt, ctx_t ctx);
    bit [`DZ_ASID_W-1:0] asid = virt ? asid_of(vsatp_of(ctx)) : asid_of(satp_of(ctx));
    bit [`DZ_VMID_W-1:0] vmid = vmid_of(hgatp_of(ctx));
    case (f.kind)
      `DZ_FENCE_SFENCE: return !virt && (f.asid_all || asid == f.asid);
      `DZ_FENCE_HVVMA: return virt && vmid == f.vmid && (f.asid_all || asid == f.asid);
      `DZ_FENCE_HGVMA: return virt && (f.vmid_all || vmid == f.vmid);
      default: return 0;
    endcase
  endfunction

  // Pages of 4 KiB in a page of the given size, zero for a size that does not exist
  function automatic longint unsigned pages_in(bit [`DZ_SIZE_W-1:0] size);
    case (size)
      `DZ_SIZE_4K: return 1;
      `DZ_SIZE_64K: return 16;
      `DZ_SIZE_2M: return 512;
      `DZ_SIZE_1G: return 512 * 512;
      `DZ_SIZE_512G: return 512 * 512 * 512;
      `DZ_SIZE_256T: return 64'd512 * 512 * 512 * 512;
      default: return 0;
    endcase
  endfunction

  // Fence reaches the answer to a miss, so an answer taken before it must be discarded
  // The fence must cover the miss's address space. An address-specific SFENCE.VMA or HFENCE.VVMA
  // of at most 16 pages then reaches the answer only if the aligned 16-page blocks that hold its
  // first and last page overlap the answer's page, the page that holds the miss's address at the
  // answer's size (at V=1 the VS-stage leaf size). HFENCE.GVMA, a fence of all addresses or of
  // more than 16 pages, and a fault answer are judged by address space alone.
  function automatic bit fence_reaches_answer(fence_t f, bit virt, ctx_t ctx,
                                              bit [`DZ_VPN_W-1:0] vpn, ret_t ret);
    longint unsigned count = (f.range == 0) ? 1 : longint'(f.range);
    longint unsigned first_block = (64'(f.vpn) / 16) * 16;
    longint unsigned last_block = (((64'(f.vpn) + count - 1) % PAGE_SPACE) / 16) * 16;
    longint unsigned span = pages_in(virt ? ret.s1_size : ret.size);
    longint unsigned base;
    if (!fence_covers_miss(f, virt, ctx)) return 0;
    if (f.kind == `DZ_FENCE_HGVMA || f.addr_all || f.range > `DZ_FENCE_RANGE_MAX) return 1;
    if (ret.fault != `DZ_FAULT_NONE || span == 0) return 1;
    base = (64'(vpn) / span) * span;
    return (base <= first_block + 15 && base + span - 1 >= first_block) ||
        (base <= last_block + 15 && base + span - 1 >= last_block);
  endfunction

  // Core response for a slice answer
  function automatic rsp_t answer_of(ret_t ret, bit [63:0] va);
    rsp_t rsp = '0;
    rsp.fault = ret.fault;
    rsp.size  = `DZ_SIZE_4K;
    if (ret.fault == `DZ_FAULT_NONE) begin
      rsp.ppn  = ret.ppn;
      rsp.size = ret.size;
      rsp.pbmt = ret.pbmt;
    end else if (ret.fault == `DZ_FAULT_GUEST) begin
      rsp.implicit = ret.implicit;
      rsp.gpa = ret.implicit ? 64'(ret.gpa) : 64'({ret.gpa[`DZ_GPA_W-1:12], va[11:0]});
    end
    return rsp;
  endfunction

  // Probe of a held miss: the slice answers only a translation it holds without a fault, for a
  // probe sent without nofill, and otherwise returns the answer absent
  function automatic bit probe_answerable(ret_t ret, bit nofill, bit held_in_l2);
    return held_in_l2 && !nofill && ret.fault == `DZ_FAULT_NONE;
  endfunction

  // A probe answer fills only if the address-translation registers of its snapshot still equal
  // the current ones in the cycle it is answered, besides the rule at the send
  function automatic bit probe_answer_fills(ctx_t held, ctx_t now, bit virt);
    snap_t a = snapshot_of(held, virt);
    snap_t b = snapshot_of(now, virt);
    return a[`DZ_SNAP_ATP_W-1:0] == b[`DZ_SNAP_ATP_W-1:0];
  endfunction

  function automatic string rsp_text(rsp_t r);
    return $sformatf(
        "fault %0d ppn %h size %0d pbmt %0d gpa %h implicit %0d",
        r.fault,
        r.ppn,
        r.size,
        r.pbmt,
        r.gpa,
        r.implicit
    );
  endfunction

endpackage
