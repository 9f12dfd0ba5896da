// Translation reference model

`include "dz_defs.vh"

package dz_ref_pkg;

  import dz_tb_mem_pkg::*;

  // Read current memory instead of a past cycle
  localparam longint unsigned REF_NOW = 64'hffff_ffff_ffff_ffff;

  // Result codes
  localparam int unsigned FAULT_NONE = 0;
  localparam int unsigned FAULT_PAGE = 1;
  localparam int unsigned FAULT_ACCESS = 2;
  localparam int unsigned FAULT_GUEST = 3;

  localparam int unsigned ACC_FETCH = 0;
  localparam int unsigned ACC_LOAD = 1;
  localparam int unsigned ACC_STORE = 2;
  localparam int unsigned ACC_AMO = 3;

  // Encodings for the tests that use this package
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned PRIV_U = 0;
  localparam int unsigned PRIV_S = 1;
  localparam int unsigned PRIV_M = 3;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned SIZE_4K = 0;
  localparam int unsigned SIZE_64K = 1;
  localparam int unsigned SIZE_2M = 2;
  localparam int unsigned SIZE_1G = 3;
  localparam int unsigned SIZE_512G = 4;
  localparam int unsigned SIZE_256T = 5;

  localparam int unsigned FENCE_SFENCE = 0;
  localparam int unsigned FENCE_HVVMA = 1;
  localparam int unsigned FENCE_HGVMA = 2;

  localparam longint unsigned MODE_BARE = 0;
  localparam longint unsigned MODE_SV39 = 8;
  localparam longint unsigned MODE_SV48 = 9;
  localparam longint unsigned MODE_SV57 = 10;

  // Fences name 47-bit pages: address bits 58:12, ranges counted modulo 2^47 pages
  localparam longint unsigned FENCE_PAGE_MASK = (64'h1 << `DZ_VPN_W) - 1;

  // Build options that change results
  typedef struct {
    bit hyp_en;
    bit svadu_en;
    bit svnapot_en;
  } ref_build_t;

  // Context in force for a request
  typedef struct {
    longint unsigned satp;
    longint unsigned vsatp;
    longint unsigned hgatp;
    bit sum;
    bit mxr;
    bit vsum;
    bit vmxr;
    bit madue;
    bit mpbmte;
    bit hadue;
    bit hpbmte;
  } ref_ctx_t;

  typedef struct {
    longint unsigned va;
    int unsigned access;
    int unsigned priv;
    bit virt;
  } ref_req_t;

  // Response as seen at the port
  typedef struct {
    int unsigned fault;
    longint unsigned ppn;
    int unsigned size;
    int unsigned pbmt;
    longint unsigned gpa;
    bit implicit;
  } ref_rsp_t;

  typedef struct {
    int unsigned ftype;
    longint unsigned addr;
    bit addr_all;
    int unsigned pages;
    int unsigned asid;
    bit asid_all;
    int unsigned vmid;
    bit vmid_all;
  } ref_fence_t;

  // What a walk touched and what its translation is tagged with
  // The class lives in its package, and its fields are read by the scoreboard and the tests.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class ref_trace;
    longint unsigned words[$];
    longint unsigned read_cycles[$];
    longint unsigned plan[$];
    longint unsigned first_cycle;
    bit local_answer;
    bit s1bare;
    bit global_map;
    bit s1_known;
    longint unsigned s1_base;
    longint unsigned s1_span;
    bit gpa_known;
    longint unsigned gpa_base;
    longint unsigned gpa_span;
    longint unsigned table_gpa_base[$];
    longint unsigned table_gpa_span[$];
    int unsigned ad_updates;

    // A/D updates the walk made, in order, each with the cycle of the read before it
    longint unsigned update_addr[$];
    longint unsigned update_compare[$];
    longint unsigned update_swap[$];
    longint unsigned update_floor[$];

    // Update to look for: the walk stops once it makes exactly this one
    bit target_on;
    longint unsigned target_addr;
    longint unsigned target_compare;
    longint unsigned target_swap;
    bit target_hit;

    // Last G-stage leaf read, and the one that mapped the stage-1 leaf's own table
    longint unsigned g_leaf_addr;
    longint unsigned g_leaf_pte;
    bit table_leaf_known;
    longint unsigned table_leaf_addr;
    longint unsigned table_leaf_pte;

    // Judge a VS-stage update by the G-stage leaf that mapped the leaf's table, as a nested-TLB
    // hit would, instead of by G-stage reads after the leaf
    bit reuse_table_leaf;
    bit nested_update;

    // Forget the last walk but keep the read plan for the next one
    function void clear();
      words.delete();
      read_cycles.delete();
      local_answer = 0;
      s1bare = 0;
      global_map = 0;
      s1_known = 0;
      s1_base = 0;
      s1_span = 0;
      gpa_known = 0;
      gpa_base = 0;
      gpa_span = 0;
      table_gpa_base.delete();
      table_gpa_span.delete();
      ad_updates = 0;
      update_addr.delete();
      update_compare.delete();
      update_swap.delete();
      update_floor.delete();
      target_hit = 0;
      g_leaf_addr = 0;
      g_leaf_pte = 0;
      table_leaf_known = 0;
      table_leaf_addr = 0;
      table_leaf_pte = 0;
      nested_update = 0;
    endfunction

    // Look for one AtomicCompare in the next walks
    function void set_target(longint unsigned addr, longint unsigned compare,
                             longint unsigned swap);
      target_on = 1;
      target_addr = addr & ~64'h7;
      target_compare = compare;
      target_swap = swap;
    endfunction

    // Record an update and return 1 when it is the one looked for
    function bit take_update(longint unsigned addr, longint unsigned compare,
                             longint unsigned swap);
      update_addr.push_back(addr & ~64'h7);
      update_compare.push_back(compare);
      update_swap.push_back(swap);
      update_floor.push_back(
          read_cycles.size() > 0 ? read_cycles[read_cycles.size()-1] : first_cycle);
      if (target_on && target_addr == (addr & ~64'h7) && target_compare == compare &&
          target_swap == swap)
        target_hit = 1;
      return target_hit;
    endfunction

    // Set the cycles of the next walk's reads
    function void set_plan(longint unsigned first, cycle_q_t planned);
      plan = planned;
      first_cycle = first;
    endfunction

    // Cycle of the next read: planned, else the previous read's, else the first cycle
    function longint unsigned next_read_cycle();
      int unsigned index = words.size();
      if (index < plan.size()) return plan[index];
      if (index > 0) return read_cycles[index-1];
      return first_cycle;
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // Field helpers

  function automatic longint unsigned atp_mode(longint unsigned atp);
    return (atp >> `DZ_ATP_MODE_LO) & 64'hf;
  endfunction

  function automatic int unsigned atp_asid(longint unsigned atp);
    return int'((atp >> `DZ_ATP_ASID_LO) & 64'hffff);
  endfunction

  function automatic int unsigned atp_vmid(longint unsigned atp);
    return int'((atp >> `DZ_ATP_VMID_LO) & 64'h3fff);
  endfunction

  function automatic longint unsigned atp_root(longint unsigned atp);
    return (atp & ((64'h1 << 44) - 1)) << 12;
  endfunction

  function automatic bit mode_supported(longint unsigned mode);
    return mode == MODE_BARE || mode == MODE_SV39 || mode == MODE_SV48 || mode == MODE_SV57;
  endfunction

  // Levels of a paged mode: 3 for Sv39, 4 for Sv48, 5 for Sv57 and their x4 forms
  function automatic int mode_levels(longint unsigned mode);
    return mode == MODE_SV39 ? 3 : mode == MODE_SV48 ? 4 : 5;
  endfunction

  // Guest-physical bits of an x4 mode: 41, 50 or 59
  function automatic int g_input_bits(longint unsigned mode);
    return 12 + 9 * mode_levels(mode) + 2;
  endfunction

  function automatic bit is_write(int unsigned access);
    return access == ACC_STORE || access == ACC_AMO;
  endfunction

  function automatic ref_rsp_t rsp_fault(int unsigned fault, longint unsigned gpa, bit implicit);
    ref_rsp_t rsp;
    rsp.fault = fault;
    rsp.ppn = 0;
    rsp.size = SIZE_4K;
    rsp.pbmt = 0;
    rsp.gpa = (fault == FAULT_GUEST) ? gpa : 0;
    rsp.implicit = (fault == FAULT_GUEST) ? implicit : 1'b0;
    return rsp;
  endfunction

  function automatic ref_rsp_t rsp_ok(longint unsigned pa, int unsigned size, int unsigned pbmt);
    ref_rsp_t rsp;
    rsp.fault = FAULT_NONE;
    rsp.ppn = (pa >> 12) & ((64'h1 << `DZ_PPN_W) - 1);
    rsp.size = size;
    rsp.pbmt = pbmt;
    rsp.gpa = 0;
    rsp.implicit = 0;
    return rsp;
  endfunction

  function automatic longint unsigned size_span(int unsigned size);
    case (size)
      SIZE_64K:  return 64'h1_0000;
      SIZE_2M:   return 64'h20_0000;
      SIZE_1G:   return 64'h4000_0000;
      SIZE_512G: return 64'h80_0000_0000;
      SIZE_256T: return 64'h1_0000_0000_0000;
      default:   return 64'h1000;
    endcase
  endfunction

  function automatic string fault_name(int unsigned fault);
    case (fault)
      FAULT_NONE: return "none";
      FAULT_PAGE: return "page";
      FAULT_ACCESS: return "access";
      default: return "guest";
    endcase
  endfunction

  function automatic string rsp_string(ref_rsp_t rsp);
    return $sformatf(
        "fault=%s ppn=%h size=%0d pbmt=%0d gpa=%h implicit=%0d",
        fault_name(
            rsp.fault
        ),
        rsp.ppn,
        rsp.size,
        rsp.pbmt,
        rsp.gpa,
        rsp.implicit
    );
  endfunction

  function automatic bit rsp_equal(ref_rsp_t a, ref_rsp_t b);
    return a.fault == b.fault && a.ppn == b.ppn && a.size == b.size && a.pbmt == b.pbmt &&
        a.gpa == b.gpa && a.implicit == b.implicit;
  endfunction

  // Memory

  // Read a PTE word at the trace's next read cycle and return its AXI error code
  function automatic int unsigned pte_read(longint unsigned addr, ref_trace trace,
                                           output longint unsigned data);
    longint unsigned at = trace.next_read_cycle();
    trace.words.push_back(addr & ~64'h7);
    trace.read_cycles.push_back(at);
    data = (at == REF_NOW) ? mem_read(addr) : mem_read_at(addr, at);
    return (at == REF_NOW) ? mem_error(addr) : mem_error_at(addr, at);
  endfunction

  // Return 1 when the AtomicCompare of an A/D update to a word gets an AXI error of its own
  function automatic bit ad_update_fails(longint unsigned addr);
    return mem_compare_error(addr) != MEM_RESP_OKAY;
  endfunction

  // One stage's PTE rules

  // Return 1 when the PTE is malformed for its level
  function automatic bit pte_malformed(longint unsigned pte, int level, bit pbmte,
                                       ref_build_t build);
    bit valid = pte[`DZ_PTE_V];
    bit read = pte[`DZ_PTE_R];
    bit write = pte[`DZ_PTE_W];
    bit exec = pte[`DZ_PTE_X];
    bit napot = pte[`DZ_PTE_N];
    int unsigned pbmt = int'((pte >> `DZ_PTE_PBMT_LO) & 64'h3);
    longint unsigned reserved = (pte >> `DZ_PTE_RSVD_LO) & 64'h7f;
    longint unsigned ppn = (pte >> `DZ_PTE_PPN_LO) & ((64'h1 << 44) - 1);

    if (!valid || (write && !read) || reserved != 0) return 1;
    if (napot && !build.svnapot_en) return 1;
    if (pbmt == 3 || (pbmt != 0 && !pbmte)) return 1;

    // Check a pointer to the next level
    if (!read && !exec) begin
      if (pte[`DZ_PTE_D] || pte[`DZ_PTE_A] || pte[`DZ_PTE_U] || napot || pbmt != 0) return 1;
      return level == 0;
    end

    // Check a leaf
    if (napot && (level != 0 || (ppn & 64'hf) != 64'h8)) return 1;
    if (level > 0 && (ppn & ((64'h1 << (9 * level)) - 1)) != 0) return 1;
    return 0;
  endfunction

  // The leaf and permission helpers take the whole PTE and read single bits of it.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic bit pte_is_leaf(longint unsigned pte);
    return pte[`DZ_PTE_R] || pte[`DZ_PTE_X];
  endfunction

  // Leaf permission of a VS-stage or single stage
  function automatic bit s1_allows(longint unsigned pte, int unsigned access, int unsigned priv,
                                   bit sum, bit mxr);
    bit user_page = pte[`DZ_PTE_U];
    if (priv == PRIV_U && !user_page) return 0;
    if (priv != PRIV_U && user_page && (access == ACC_FETCH || !sum)) return 0;
    case (access)
      ACC_FETCH: return pte[`DZ_PTE_X];
      ACC_LOAD:  return pte[`DZ_PTE_R] || (pte[`DZ_PTE_X] && mxr);
      default:   return pte[`DZ_PTE_W];
    endcase
  endfunction

  // Leaf permission of the G stage: a user-mode access
  function automatic bit g_allows(longint unsigned pte, int unsigned access, bit mxr);
    if (!pte[`DZ_PTE_U]) return 0;
    case (access)
      ACC_FETCH: return pte[`DZ_PTE_X];
      ACC_LOAD:  return pte[`DZ_PTE_R] || (pte[`DZ_PTE_X] && mxr);
      default:   return pte[`DZ_PTE_W];
    endcase
  endfunction

  // Return 1 when the leaf needs an A or D update for the access
  function automatic bit needs_ad(longint unsigned pte, int unsigned access);
    return !pte[`DZ_PTE_A] || (is_write(access) && !pte[`DZ_PTE_D]);
  endfunction

  // Swap value of an update: A set, and D set for a store or AMO
  function automatic longint unsigned ad_value(longint unsigned pte, int unsigned access);
    return pte | (64'h1 << `DZ_PTE_A) | (is_write(access) ? (64'h1 << `DZ_PTE_D) : 64'h0);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Physical address of a leaf for an input address
  function automatic longint unsigned leaf_address(
      longint unsigned pte, int level, longint unsigned in_addr, output int unsigned size);
    longint unsigned base = ((pte >> `DZ_PTE_PPN_LO) & ((64'h1 << 44) - 1)) << 12;
    longint unsigned span;
    if (pte[`DZ_PTE_N]) size = SIZE_64K;
    else
      size = level == 0 ? SIZE_4K : level == 1 ? SIZE_2M : level == 2 ? SIZE_1G :
          level == 3 ? SIZE_512G : SIZE_256T;
    span = size_span(size);
    return (base & ~(span - 1)) | (in_addr & (span - 1));
  endfunction

  // G stage

  // Record a translated page at its G-stage leaf size, a VS-stage table's or the data page
  function automatic void g_record_page(ref_trace trace, longint unsigned gpa, int unsigned size,
                                        bit implicit);
    if (implicit) begin
      trace.table_gpa_base.push_back(gpa & ~(size_span(size) - 1));
      trace.table_gpa_span.push_back(size_span(size));
    end else begin
      trace.gpa_known = 1;
      trace.gpa_base  = gpa & ~(size_span(size) - 1);
      trace.gpa_span  = size_span(size);
    end
  endfunction

  // Translate a guest-physical address, returning 1 and the fault on a fault
  function automatic bit g_translate(ref_ctx_t ctx, ref_build_t build, longint unsigned gpa,
                                     int unsigned access, bit implicit, ref_trace trace,
                                     output longint unsigned pa, output int unsigned size,
                                     output int unsigned pbmt, output ref_rsp_t fault_rsp);
    longint unsigned mode = atp_mode(ctx.hgatp);
    int levels = mode_levels(mode);
    int gpa_bits = g_input_bits(mode);
    longint unsigned table_base = atp_root(ctx.hgatp);
    pa = 0;
    size = SIZE_4K;
    pbmt = 0;
    fault_rsp = rsp_fault(FAULT_NONE, 0, 0);

    // Pass through when the G stage is Bare, leaving the size to the VS stage
    if (mode == MODE_BARE) begin
      pa   = gpa;
      size = SIZE_256T;
      return 0;
    end
    if (!mode_supported(mode)) begin
      fault_rsp = rsp_fault(FAULT_ACCESS, 0, 0);
      return 1;
    end

    // Check the guest-physical range
    if ((gpa >> gpa_bits) != 0) begin
      fault_rsp = rsp_fault(FAULT_GUEST, gpa, implicit);
      return 1;
    end

    for (int level = levels - 1; level >= 0; level--) begin
      longint unsigned index_mask = (level == levels - 1) ? 64'h7ff : 64'h1ff;
      longint unsigned pte_addr = table_base + 8 * ((gpa >> (12 + 9 * level)) & index_mask);
      longint unsigned pte;
      if (pte_read(pte_addr, trace, pte) != 0) begin
        fault_rsp = rsp_fault(FAULT_ACCESS, 0, 0);
        return 1;
      end
      if (pte_malformed(pte, level, ctx.mpbmte, build)) begin
        fault_rsp = rsp_fault(FAULT_GUEST, gpa, implicit);
        return 1;
      end
      if (!pte_is_leaf(pte)) begin
        table_base = ((pte >> `DZ_PTE_PPN_LO) & ((64'h1 << 44) - 1)) << 12;
        continue;
      end

      // Check the leaf
      trace.g_leaf_addr = pte_addr;
      trace.g_leaf_pte = pte;
      pa = leaf_address(pte, level, gpa, size);
      pbmt = int'((pte >> `DZ_PTE_PBMT_LO) & 64'h3);

      // Apply sstatus.MXR to the explicit access only. A VS-stage PTE read is checked as an
      // implicit load, so an execute-only G-stage page stays unreadable to it.
      if (!g_allows(pte, access, ctx.mxr && !implicit)) begin
        fault_rsp = rsp_fault(FAULT_GUEST, gpa, implicit);
        return 1;
      end
      if (needs_ad(pte, access)) begin
        if (!build.svadu_en || !ctx.madue) begin
          fault_rsp = rsp_fault(FAULT_GUEST, gpa, implicit);
          return 1;
        end

        // Stop at the update looked for, with the page it translates recorded for fences
        if (trace.target_on) g_record_page(trace, gpa, size, implicit);
        if (trace.take_update(pte_addr, pte, ad_value(pte, access))) begin
          fault_rsp = rsp_fault(FAULT_NONE, 0, 0);
          return 1;
        end
        if (ad_update_fails(pte_addr)) begin
          fault_rsp = rsp_fault(FAULT_ACCESS, 0, 0);
          return 1;
        end
        trace.ad_updates++;
        if (trace.target_on) return 0;
      end
      g_record_page(trace, gpa, size, implicit);
      return 0;
    end
    fault_rsp = rsp_fault(FAULT_GUEST, gpa, implicit);
    return 1;
  endfunction

  // Judge a VS-stage update by the G-stage leaf that mapped the PTE's table for its read
  // This is the translation a nested-TLB hit gives: no G-stage read after the VS-stage leaf.
  function automatic bit g_update_from_table_leaf(ref_ctx_t ctx, ref_build_t build,
                                                  longint unsigned gpa, ref_trace trace,
                                                  output ref_rsp_t fault_rsp);
    longint unsigned pte = trace.table_leaf_pte;
    fault_rsp = rsp_fault(FAULT_NONE, 0, 0);
    if (!g_allows(pte, ACC_STORE, 1'b0)) begin
      fault_rsp = rsp_fault(FAULT_GUEST, gpa, 1);
      return 1;
    end
    if (!needs_ad(pte, ACC_STORE)) return 0;
    if (!build.svadu_en || !ctx.madue) begin
      fault_rsp = rsp_fault(FAULT_GUEST, gpa, 1);
      return 1;
    end
    if (trace.take_update(trace.table_leaf_addr, pte, ad_value(pte, ACC_STORE))) return 1;
    if (ad_update_fails(trace.table_leaf_addr)) begin
      fault_rsp = rsp_fault(FAULT_ACCESS, 0, 0);
      return 1;
    end
    trace.ad_updates++;
    return 0;
  endfunction

  // Stage 1 at V=0 or the VS stage at V=1

  function automatic ref_rsp_t s1_translate(ref_req_t req, ref_ctx_t ctx, ref_build_t build,
                                            ref_trace trace);
    longint unsigned atp = req.virt ? ctx.vsatp : ctx.satp;
    longint unsigned mode = atp_mode(atp);
    int levels = mode_levels(mode);
    bit nested = req.virt && atp_mode(ctx.hgatp) != MODE_BARE;
    bit sum = req.virt ? ctx.vsum : ctx.sum;
    bit mxr = req.virt ? (ctx.vmxr | ctx.mxr) : ctx.mxr;
    bit pbmte = req.virt ? ctx.hpbmte : ctx.mpbmte;
    bit adue = req.virt ? ctx.hadue : ctx.madue;
    longint unsigned table_base = atp_root(atp);
    ref_rsp_t fault_rsp;

    for (int level = levels - 1; level >= 0; level--) begin
      longint unsigned pte_addr = table_base + 8 * ((req.va >> (12 + 9 * level)) & 64'h1ff);
      longint unsigned pte_pa = pte_addr;
      longint unsigned pte;
      int unsigned g_size;
      int unsigned g_pbmt;

      // Translate the PTE address at the G stage as an implicit load
      if (nested) begin
        if (g_translate(
                ctx, build, pte_addr, ACC_LOAD, 1, trace, pte_pa, g_size, g_pbmt, fault_rsp
            ))
          return fault_rsp;
        trace.table_leaf_known = 1;
        trace.table_leaf_addr  = trace.g_leaf_addr;
        trace.table_leaf_pte   = trace.g_leaf_pte;
      end

      // Read and check the PTE
      if (pte_read(pte_pa, trace, pte) != 0) return rsp_fault(FAULT_ACCESS, 0, 0);
      if (pte_malformed(pte, level, pbmte, build)) return rsp_fault(FAULT_PAGE, 0, 0);
      if (pte[`DZ_PTE_G]) trace.global_map = 1;
      if (!pte_is_leaf(pte)) begin
        table_base = ((pte >> `DZ_PTE_PPN_LO) & ((64'h1 << 44) - 1)) << 12;
        continue;
      end

      // Check the leaf
      if (!s1_allows(pte, req.access, req.priv, sum, mxr)) return rsp_fault(FAULT_PAGE, 0, 0);
      if (needs_ad(pte, req.access)) begin
        if (!build.svadu_en || !adue) return rsp_fault(FAULT_PAGE, 0, 0);

        // Record the leaf's page for fences when an update is looked for, before the G-stage
        // update of the leaf's table page, which the walk makes with its leaf known
        if (trace.target_on) begin
          int unsigned leaf_size;
          void'(leaf_address(pte, level, req.va, leaf_size));
          trace.s1_known = 1;
          trace.s1_span  = size_span(leaf_size);
          trace.s1_base  = req.va & ~(trace.s1_span - 1);
        end

        // Check the update as an implicit store at the G stage, by G-stage reads after the leaf
        // or by the leaf that mapped the table
        if (nested) begin
          trace.nested_update = 1;
          if (trace.reuse_table_leaf) begin
            if (g_update_from_table_leaf(ctx, build, pte_addr, trace, fault_rsp)) return fault_rsp;
          end else begin
            if (g_translate(
                    ctx, build, pte_addr, ACC_STORE, 1, trace, pte_pa, g_size, g_pbmt, fault_rsp
                ))
              return fault_rsp;
          end
        end

        // Stop at the update looked for
        if (trace.take_update(pte_pa, pte, ad_value(pte, req.access)))
          return rsp_fault(FAULT_NONE, 0, 0);
        if (ad_update_fails(pte_pa)) return rsp_fault(FAULT_ACCESS, 0, 0);
        trace.ad_updates++;
      end

      // Translate the leaf's guest-physical address
      begin
        int unsigned s1_size;
        int unsigned final_size;
        int unsigned final_pbmt = int'((pte >> `DZ_PTE_PBMT_LO) & 64'h3);
        longint unsigned out_addr = leaf_address(pte, level, req.va, s1_size);
        longint unsigned pa = out_addr;
        trace.s1_known = 1;
        trace.s1_span = size_span(s1_size);
        trace.s1_base = req.va & ~(trace.s1_span - 1);
        final_size = s1_size;
        if (req.virt) begin
          if (g_translate(
                  ctx, build, out_addr, req.access, 0, trace, pa, g_size, g_pbmt, fault_rsp
              ))
            return fault_rsp;
          if (g_size < final_size) final_size = g_size;
          if (final_pbmt == 0) final_pbmt = g_pbmt;
        end
        return rsp_ok(pa, final_size, final_pbmt);
      end
    end
    return rsp_fault(FAULT_PAGE, 0, 0);
  endfunction

  // Whole request

  function automatic bit canonical(longint unsigned va, longint unsigned mode);
    int top = 12 + 9 * mode_levels(mode) - 1;
    longint unsigned upper = va >> top;
    return upper == 0 || upper == (64'hffff_ffff_ffff_ffff >> top);
  endfunction

  // Translate a request against memory as it stood at the end of a cycle
  function automatic ref_rsp_t ref_translate(ref_req_t req, ref_ctx_t ctx, ref_build_t build,
                                             longint unsigned cycle, ref_trace trace);
    cycle_q_t no_plan;
    return ref_translate_reads(req, ctx, build, cycle, no_plan, trace);
  endfunction

  // Translate a request with its PTE reads at planned cycles
  // Read k takes plan[k]. A read past the plan takes the cycle of the read before it, and the first
  // read takes first_cycle when the plan is empty.
  function automatic ref_rsp_t ref_translate_reads(ref_req_t req, ref_ctx_t ctx, ref_build_t build,
                                                   longint unsigned first_cycle, cycle_q_t plan,
                                                   ref_trace trace);
    trace.set_plan(first_cycle, plan);
    return ref_walk(req, ctx, build, trace);
  endfunction

  // Walk with the read cycles of the trace's plan
  function automatic ref_rsp_t ref_walk(ref_req_t req, ref_ctx_t ctx, ref_build_t build,
                                        ref_trace trace);
    longint unsigned smode = atp_mode(ctx.satp);
    longint unsigned vsmode = atp_mode(ctx.vsatp);
    longint unsigned gmode = atp_mode(ctx.hgatp);
    bit bare = 0;
    trace.clear();
    trace.local_answer = 1;

    // Answer without a walk
    if (req.virt && !build.hyp_en) return rsp_fault(FAULT_ACCESS, 0, 0);
    if (req.priv == PRIV_M) bare = 1;
    else if (!req.virt && smode == MODE_BARE) bare = 1;
    else if (req.virt && vsmode == MODE_BARE && gmode == MODE_BARE) bare = 1;
    if (bare) begin
      if ((req.va >> `DZ_PA_W) != 0) return rsp_fault(FAULT_ACCESS, 0, 0);
      return rsp_ok(req.va, SIZE_4K, 0);
    end
    if (!req.virt && !mode_supported(smode)) return rsp_fault(FAULT_ACCESS, 0, 0);
    if (req.virt && !mode_supported(vsmode)) return rsp_fault(FAULT_ACCESS, 0, 0);
    if (req.virt && vsmode == MODE_BARE && !mode_supported(gmode))
      return rsp_fault(FAULT_ACCESS, 0, 0);
    if (!req.virt && !canonical(req.va, smode)) return rsp_fault(FAULT_PAGE, 0, 0);
    if (req.virt && vsmode != MODE_BARE && !canonical(req.va, vsmode))
      return rsp_fault(FAULT_PAGE, 0, 0);
    if (req.virt && vsmode == MODE_BARE && (req.va >> g_input_bits(gmode)) != 0)
      return rsp_fault(FAULT_GUEST, req.va, 0);

    // Walk
    trace.local_answer = 0;
    if (req.virt && vsmode == MODE_BARE) begin
      longint unsigned pa;
      int unsigned g_size;
      int unsigned g_pbmt;
      ref_rsp_t fault_rsp;
      trace.s1bare = 1;
      if (g_translate(ctx, build, req.va, req.access, 0, trace, pa, g_size, g_pbmt, fault_rsp))
        return fault_rsp;
      return rsp_ok(pa, g_size, g_pbmt);
    end
    if (req.virt && !mode_supported(gmode)) return rsp_fault(FAULT_ACCESS, 0, 0);
    return s1_translate(req, ctx, build, trace);
  endfunction

  // Fence contract

  // Return 1 when [base, base+span) meets the fence's page range
  // Pages are address bits 58:12, and a range past the top page goes on at page 0.
  function automatic bit fence_range_meets(ref_fence_t fence, longint unsigned base,
                                           longint unsigned span);
    longint unsigned first = (fence.addr >> 12) & FENCE_PAGE_MASK;
    longint unsigned pages = (fence.pages == 0) ? 64'd1 : 64'(fence.pages);
    longint unsigned last = first + pages - 1;
    longint unsigned entry_first = (base >> 12) & FENCE_PAGE_MASK;
    longint unsigned entry_last = entry_first + (span >> 12) - 1;
    if (fence.addr_all) return 1;
    if (first <= entry_last && entry_first <= last) return 1;

    // Check the part of a wrapping range that starts again at page 0
    return last > FENCE_PAGE_MASK && entry_first <= last - FENCE_PAGE_MASK - 1;
  endfunction

  // Return 1 when the fence covers the translation a request got
  function automatic bit ref_fence_covers(ref_fence_t fence, ref_req_t req, ref_ctx_t ctx,
                                          ref_build_t build, ref_trace trace);
    longint unsigned s1_base = trace.s1_known ? trace.s1_base : (req.va & ~64'hfff);
    longint unsigned s1_span = trace.s1_known ? trace.s1_span : 64'h1000;

    // Local answers are never cached and never covered
    if (trace.local_answer || req.priv == PRIV_M) return 0;
    case (fence.ftype)
      FENCE_SFENCE: begin
        if (req.virt) return 0;
        if (!fence.asid_all && (trace.global_map || fence.asid != atp_asid(ctx.satp))) return 0;
        return fence_range_meets(fence, s1_base, s1_span);
      end
      FENCE_HVVMA: begin
        if (!build.hyp_en || !req.virt || trace.s1bare) return 0;
        if (fence.vmid != atp_vmid(ctx.hgatp)) return 0;
        if (!fence.asid_all && (trace.global_map || fence.asid != atp_asid(ctx.vsatp))) return 0;
        return fence_range_meets(fence, s1_base, s1_span);
      end
      FENCE_HGVMA: begin
        if (!build.hyp_en || !req.virt) return 0;
        if (!fence.vmid_all && fence.vmid != atp_vmid(ctx.hgatp)) return 0;
        if (fence.addr_all) return 1;

        // Judge the data page and every VS-stage table page at their G-stage leaf sizes
        if (trace.gpa_known && fence_range_meets(fence, trace.gpa_base, trace.gpa_span)) return 1;
        foreach (trace.table_gpa_base[i])
        if (fence_range_meets(fence, trace.table_gpa_base[i], trace.table_gpa_span[i])) return 1;
        return 0;
      end
      default: return 0;
    endcase
  endfunction

endpackage
