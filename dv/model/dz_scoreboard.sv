// Translation scoreboard

`include "dz_defs.vh"

// The port list and parameters mirror dz_top, so not every payload or size is read here.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
// A testbench process keeps its bookkeeping in order with blocking assignments.
/* verilator lint_off BLKSEQ */
module dz_scoreboard
  import dz_tb_mem_pkg::*;
  import dz_ref_pkg::*;
#(
    parameter integer NUM_CORES = 8,
    parameter integer NUM_SLICES = 4,
    parameter integer HYP_EN = 1,
    parameter integer SVADU_EN = 1,
    parameter integer SVNAPOT_EN = 1,
    parameter integer PARITY_EN = 1,
    parameter integer TAG_W = 6,
    parameter integer ITLB_ENTRIES = 32,
    parameter integer DTLB_ENTRIES = 48,
    parameter integer SET_BITS = 8,
    parameter integer SP_ENTRIES = 32,
    parameter integer MSHR_ENTRIES = 16,
    parameter integer S1WC_ENTRIES = 32,
    parameter integer GWC_ENTRIES = 32,
    parameter integer NTLB_ENTRIES = 64,
    parameter integer FILTER_ENTRIES = 4
) (
    input wire clk,
    input wire rst,
    input longint unsigned cycle,

    // I side
    input wire [NUM_CORES-1:0] s_ireq_valid,
    input wire [NUM_CORES-1:0] s_ireq_ready,
    input wire [NUM_CORES*`DZ_VA_W-1:0] s_ireq_va,
    input wire [NUM_CORES*`DZ_ACC_W-1:0] s_ireq_access,
    input wire [NUM_CORES*`DZ_PRIV_W-1:0] s_ireq_priv,
    input wire [NUM_CORES-1:0] s_ireq_virt,
    input wire [NUM_CORES*TAG_W-1:0] s_ireq_tag,
    input wire [NUM_CORES-1:0] m_irsp_valid,
    input wire [NUM_CORES*TAG_W-1:0] m_irsp_tag,
    input wire [NUM_CORES*`DZ_FAULT_W-1:0] m_irsp_fault,
    input wire [NUM_CORES*`DZ_PPN_W-1:0] m_irsp_ppn,
    input wire [NUM_CORES*`DZ_SIZE_W-1:0] m_irsp_size,
    input wire [NUM_CORES*`DZ_PBMT_W-1:0] m_irsp_pbmt,
    input wire [NUM_CORES*`DZ_RSP_GPA_W-1:0] m_irsp_gpa,
    input wire [NUM_CORES-1:0] m_irsp_implicit,

    // D side
    input wire [NUM_CORES-1:0] s_dreq_valid,
    input wire [NUM_CORES-1:0] s_dreq_ready,
    input wire [NUM_CORES*`DZ_VA_W-1:0] s_dreq_va,
    input wire [NUM_CORES*`DZ_ACC_W-1:0] s_dreq_access,
    input wire [NUM_CORES*`DZ_PRIV_W-1:0] s_dreq_priv,
    input wire [NUM_CORES-1:0] s_dreq_virt,
    input wire [NUM_CORES*TAG_W-1:0] s_dreq_tag,
    input wire [NUM_CORES-1:0] m_drsp_valid,
    input wire [NUM_CORES*TAG_W-1:0] m_drsp_tag,
    input wire [NUM_CORES*`DZ_FAULT_W-1:0] m_drsp_fault,
    input wire [NUM_CORES*`DZ_PPN_W-1:0] m_drsp_ppn,
    input wire [NUM_CORES*`DZ_SIZE_W-1:0] m_drsp_size,
    input wire [NUM_CORES*`DZ_PBMT_W-1:0] m_drsp_pbmt,
    input wire [NUM_CORES*`DZ_RSP_GPA_W-1:0] m_drsp_gpa,
    input wire [NUM_CORES-1:0] m_drsp_implicit,

    // Context
    input wire [NUM_CORES-1:0] s_ctx_valid,
    input wire [NUM_CORES-1:0] s_ctx_ready,
    input wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_satp,
    input wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_vsatp,
    input wire [NUM_CORES*`DZ_XLEN-1:0] s_ctx_hgatp,
    input wire [NUM_CORES-1:0] s_ctx_sum,
    input wire [NUM_CORES-1:0] s_ctx_mxr,
    input wire [NUM_CORES-1:0] s_ctx_vsum,
    input wire [NUM_CORES-1:0] s_ctx_vmxr,
    input wire [NUM_CORES-1:0] s_ctx_madue,
    input wire [NUM_CORES-1:0] s_ctx_mpbmte,
    input wire [NUM_CORES-1:0] s_ctx_hadue,
    input wire [NUM_CORES-1:0] s_ctx_hpbmte,

    // Fences
    input wire [NUM_CORES-1:0] s_fence_valid,
    input wire [NUM_CORES-1:0] s_fence_ready,
    input wire [NUM_CORES*`DZ_FENCE_TYPE_W-1:0] s_fence_type,
    input wire [NUM_CORES*`DZ_VA_W-1:0] s_fence_addr,
    input wire [NUM_CORES-1:0] s_fence_addr_all,
    input wire [NUM_CORES*`DZ_FENCE_PAGES_W-1:0] s_fence_pages,
    input wire [NUM_CORES*`DZ_ASID_W-1:0] s_fence_asid,
    input wire [NUM_CORES-1:0] s_fence_asid_all,
    input wire [NUM_CORES*`DZ_VMID_W-1:0] s_fence_vmid,
    input wire [NUM_CORES-1:0] s_fence_vmid_all,
    input wire [NUM_CORES-1:0] s_fence_done,

    // Drain
    input wire [NUM_CORES-1:0] m_drain_req,
    input wire [NUM_CORES-1:0] m_drain_ack,

    // AXI
    input wire [NUM_SLICES-1:0] m_axi_awvalid,
    input wire [NUM_SLICES-1:0] m_axi_awready,
    input wire [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_awid,
    input wire [NUM_SLICES*`DZ_PA_W-1:0] m_axi_awaddr,
    input wire [NUM_SLICES*8-1:0] m_axi_awlen,
    input wire [NUM_SLICES*3-1:0] m_axi_awsize,
    input wire [NUM_SLICES*2-1:0] m_axi_awburst,
    input wire [NUM_SLICES*4-1:0] m_axi_awcache,
    input wire [NUM_SLICES*3-1:0] m_axi_awprot,
    input wire [NUM_SLICES*6-1:0] m_axi_awatop,
    input wire [NUM_SLICES-1:0] m_axi_wvalid,
    input wire [NUM_SLICES-1:0] m_axi_wready,
    input wire [NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [NUM_SLICES*`DZ_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input wire [NUM_SLICES-1:0] m_axi_wlast,
    input wire [NUM_SLICES-1:0] m_axi_bvalid,
    input wire [NUM_SLICES-1:0] m_axi_bready,
    input wire [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_bid,
    input wire [NUM_SLICES*2-1:0] m_axi_bresp,
    input wire [NUM_SLICES-1:0] m_axi_arvalid,
    input wire [NUM_SLICES-1:0] m_axi_arready,
    input wire [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_arid,
    input wire [NUM_SLICES*`DZ_PA_W-1:0] m_axi_araddr,
    input wire [NUM_SLICES*8-1:0] m_axi_arlen,
    input wire [NUM_SLICES*3-1:0] m_axi_arsize,
    input wire [NUM_SLICES*2-1:0] m_axi_arburst,
    input wire [NUM_SLICES*4-1:0] m_axi_arcache,
    input wire [NUM_SLICES*3-1:0] m_axi_arprot,
    input wire [NUM_SLICES-1:0] m_axi_rvalid,
    input wire [NUM_SLICES-1:0] m_axi_rready,
    input wire [NUM_SLICES*`DZ_AXI_ID_W-1:0] m_axi_rid,
    input wire [NUM_SLICES*`DZ_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [NUM_SLICES*2-1:0] m_axi_rresp,
    input wire [NUM_SLICES-1:0] m_axi_rlast,

    // APB
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`DZ_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`DZ_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    input wire [`DZ_APB_DATA_W-1:0] s_apb_prdata,
    input wire s_apb_pready,
    input wire s_apb_pslverr
);

  localparam int NUM_PORTS = 2 * NUM_CORES;
  localparam int MAX_CANDIDATES = 512;
  localparam int MAX_READ_PLANS = 4096;

  // One accepted request
  typedef struct {
    ref_req_t req;
    ref_ctx_t ctx;
    longint unsigned accepted;
    bit overdue;
  } pending_t;

  // One fence from acceptance to done
  typedef struct {
    ref_fence_t fence;
    int core;
    longint unsigned accepted;
    longint unsigned done;
  } fence_log_t;

  // Last transaction of one AXI ID: its address, start, returned data and kind
  typedef struct {
    bit valid;
    bit atomic;
    longint unsigned addr;
    longint unsigned start;
    longint unsigned data;
  } id_last_t;

  // An AtomicCompare being sent: its address, ID, the transaction before it on that ID, and the
  // data beats that have come
  typedef struct {
    longint unsigned addr;
    longint unsigned sent;
    int id;
    id_last_t previous;
  } update_address_t;

  typedef struct {
    longint unsigned data;
    longint unsigned sent;
  } update_beat_t;

  // AtomicCompare of a walk, kept until its R beat and B response have both come
  typedef struct {
    int slice;
    int id;
    longint unsigned addr;
    longint unsigned sent;
    longint unsigned walk_point;
    longint unsigned r_cycle;
    longint unsigned b_cycle;
    ref_req_t req;
    ref_ctx_t ctx;
    ref_trace trace;
  } compare_log_t;

  // State
  pending_t pending[NUM_PORTS][int];
  id_last_t id_last[NUM_SLICES][1<<`DZ_AXI_ID_W];
  compare_log_t compares_open[$];
  compare_log_t compares_closed[$];
  update_address_t update_addresses[NUM_SLICES][$];
  update_beat_t update_beats[NUM_SLICES][$];
  fence_log_t fences_open[NUM_CORES][$];
  fence_log_t fences_done[$];
  ref_ctx_t ctx_now[NUM_CORES];
  ref_build_t build;

  // Settings from plusargs
  longint unsigned timeout_cycles;
  bit window_from_fence;
  bit verbose;
  int progress_every;

  // Counts
  int passed;
  int failed;
  int responses;
  int requests;
  int fences_seen;
  int local_answers;
  int updates_checked;
  int candidate_max;
  int plan_max;
  int compares_attributed;
  int compares_unattributed;
  int compares_covered;
  int compares_leaf_unknown;

  // Last cycle of the latest reset, which empties every TLB
  longint unsigned reset_cycle = 0;

  initial begin
    string window_mode;
    timeout_cycles = 20000;
    window_from_fence = 0;
    verbose = 0;
    progress_every = 1000;
    passed = 0;
    failed = 0;
    responses = 0;
    requests = 0;
    fences_seen = 0;
    local_answers = 0;
    updates_checked = 0;
    candidate_max = 0;
    plan_max = 0;
    compares_attributed = 0;
    compares_unattributed = 0;
    compares_covered = 0;
    compares_leaf_unknown = 0;
    build.hyp_en = HYP_EN != 0;
    build.svadu_en = SVADU_EN != 0;
    build.svnapot_en = SVNAPOT_EN != 0;
    void'($value$plusargs("sb_timeout=%d", timeout_cycles));
    void'($value$plusargs("sb_progress=%d", progress_every));
    if ($test$plusargs("sb_verbose")) verbose = 1;
    if ($value$plusargs("sb_window=%s", window_mode)) window_from_fence = window_mode == "fence";
    for (int c = 0; c < NUM_CORES; c++) ctx_now[c] = '{default: 0};
    $display("scoreboard: timeout %0d cycles, window from %s", timeout_cycles,
             window_from_fence ? "last covering fence" : "request acceptance");
  end

  // Record a check
  function automatic void note(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("scoreboard: ERROR at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic string port_name(int port);
    return $sformatf("core %0d %s", port / 2, (port % 2 != 0) ? "D" : "I");
  endfunction

  function automatic string req_string(pending_t entry);
    return $sformatf(
        "va=%h access=%0d priv=%0d virt=%0d satp=%h vsatp=%h hgatp=%h sum=%0d mxr=%0d vsum=%0d vmxr=%0d madue=%0d mpbmte=%0d hadue=%0d hpbmte=%0d accepted=%0d",
        entry.req.va,
        entry.req.access,
        entry.req.priv,
        entry.req.virt,
        entry.ctx.satp,
        entry.ctx.vsatp,
        entry.ctx.hgatp,
        entry.ctx.sum,
        entry.ctx.mxr,
        entry.ctx.vsum,
        entry.ctx.vmxr,
        entry.ctx.madue,
        entry.ctx.mpbmte,
        entry.ctx.hadue,
        entry.ctx.hpbmte,
        entry.accepted
    );
  endfunction

  // Earliest admissible cycle for a walk result, given the fences done before the response
  function automatic longint unsigned window_start(
      pending_t entry, ref_trace trace, longint unsigned base, longint unsigned responded);
    longint unsigned start = base;
    foreach (fences_done[i]) begin
      longint unsigned fence_start = fences_done[i].accepted == 0 ? 0 : fences_done[i].accepted - 1;
      if (fences_done[i].done < responded && fence_start > start)
        if (ref_fence_covers(fences_done[i].fence, entry.req, entry.ctx, build, trace))
          start = fence_start;
    end
    return start;
  endfunction

  // Cycles after floor, up to last, at which a word takes a new value or error response
  function automatic void value_changes(longint unsigned addr, longint unsigned floor,
                                        longint unsigned last, ref cycle_q_t changes);
    cycle_q_t edits;
    longint unsigned value = mem_read_at(addr, floor);
    int unsigned resp = mem_error_at(addr, floor);
    changes.delete();
    mem_state_cycles(addr, floor + 1, last, edits);
    foreach (edits[e]) begin
      longint unsigned next = mem_read_at(addr, edits[e]);
      int unsigned next_resp = mem_error_at(addr, edits[e]);
      if (next != value || next_resp != resp) changes.push_back(edits[e]);
      value = next;
      resp  = next_resp;
    end
  endfunction

  // Result of a walk: its response, or the updates it made when an update is looked for
  function automatic string walk_string(ref_trace trace, ref_rsp_t model);
    string text;
    if (!trace.target_on) begin
      text = rsp_string(model);
      foreach (trace.update_addr[u])
      text = {
        text,
        $sformatf(
            " update %h %h->%h", trace.update_addr[u], trace.update_compare[u], trace.update_swap[u]
        )
      };
      return text;
    end
    if (trace.local_answer) return "no walk";
    text = trace.update_addr.size() == 0 ? "no update" : "updates";
    foreach (trace.update_addr[u])
    text = {
      text,
      $sformatf(" %h %h->%h", trace.update_addr[u], trace.update_compare[u], trace.update_swap[u])
    };
    return text;
  endfunction

  // Return 1 when a word held the bits wanted at some cycle from floor to last
  function automatic bit word_held(longint unsigned addr, longint unsigned wanted,
                                   longint unsigned floor, longint unsigned last);
    cycle_q_t edits;
    if ((mem_read_at(addr, floor) & wanted) == wanted) return 1;
    mem_edit_cycles(addr, floor + 1, last, edits);
    foreach (edits[e]) if ((mem_read_at(addr, edits[e]) & wanted) == wanted) return 1;
    return 0;
  endfunction

  // Return 1 when every update the walk made holds in memory by the judged cycle
  // The PTE must hold the A and D bits the update sets at some cycle from the update's last read
  // on. A translation of a NAPOT PTE may come from any PTE of its 64 KiB group, as Svnapot allows,
  // so one of the sixteen words holding them is enough.
  function automatic bit updates_made(ref_trace trace, longint unsigned judged);
    longint unsigned ad_bits = (64'h1 << `DZ_PTE_A) | (64'h1 << `DZ_PTE_D);
    foreach (trace.update_addr[u]) begin
      longint unsigned addr = trace.update_addr[u];
      longint unsigned wanted = trace.update_swap[u] & ad_bits;
      bit made = word_held(addr, wanted, trace.update_floor[u], judged);
      if (((trace.update_compare[u] >> `DZ_PTE_N) & 64'h1) != 0)
        for (int j = 0; j < 16; j++)
        if (word_held((addr & ~64'h78) + 8 * j, wanted, trace.update_floor[u], judged)) made = 1;
      if (!made) return 0;
    end
    return 1;
  endfunction

  // Walk once with the trace's read plan, judging the reads of a VS-stage update both ways
  // Return 1 when the walk gives the response seen, a translation only with its updates made, or
  // makes the update the trace looks for, with its first read at or after the window start. The
  // trace keeps the walk last made.
  function automatic bit walk_once(pending_t entry, ref_rsp_t seen, longint unsigned base,
                                   longint unsigned judged, longint unsigned first_cycle,
                                   cycle_q_t plan, bit reuse, ref_trace trace,
                                   output ref_rsp_t model);
    longint unsigned first;
    trace.reuse_table_leaf = reuse;
    model = ref_translate_reads(entry.req, entry.ctx, build, first_cycle, plan, trace);
    trace.reuse_table_leaf = 0;
    first = trace.read_cycles.size() > 0 ? trace.read_cycles[0] : first_cycle;
    if (first < window_start(entry, trace, base, judged)) return 0;
    if (trace.target_on) return trace.target_hit;

    // A translation needs every update its walk made
    if (!rsp_equal(model, seen)) return 0;
    return model.fault != FAULT_NONE || updates_made(trace, judged);
  endfunction

  // Search the walks whose reads are ordered in the window
  // A state is memory at the end of a cycle, and the window runs from base to last. A covering
  // fence done before the judged cycle moves its start to the cycle before that fence was
  // accepted. Each PTE read of the walk sees its word at its own cycle, and the cycles never
  // decrease in walk order. The G-stage translation of a VS-stage update is either read after the
  // VS-stage leaf like any other read or taken from the leaf that mapped the leaf's table, as a
  // nested-TLB hit gives it. With the trace's target set, the search looks for a walk that makes
  // that AtomicCompare instead of one that gives the response seen. The two phases below run as
  // single_states and read_plans select them.
  function automatic bit walk_search(pending_t entry, ref_rsp_t seen, longint unsigned base,
                                     longint unsigned last, longint unsigned judged,
                                     bit single_states, bit read_plans, ref_trace trace,
                                     output string expected);
    bit candidates[longint unsigned];
    bit tried[longint unsigned];
    cycle_q_t edits;
    cycle_q_t fence_points;
    cycle_q_t plans[$];
    bit plan_reuse[$];
    cycle_q_t empty_plan;
    int plans_tried = 0;
    expected = "";

    // Start from both ends of the window and every fence point inside it
    candidates[base] = 1;
    candidates[last] = 1;
    foreach (fences_done[i])
    if (fences_done[i].done < judged && fences_done[i].accepted - 1 > base &&
          fences_done[i].accepted - 1 <= last) begin
      candidates[fences_done[i].accepted-1] = 1;
      fence_points.push_back(fences_done[i].accepted - 1);
    end

    // Try single states first, newest first, because nearly every answer is one
    while (single_states && candidates.num() > 0 && tried.num() < MAX_CANDIDATES) begin
      longint unsigned at;
      ref_rsp_t model;
      void'(candidates.last(at));
      candidates.delete(at);
      tried[at] = 1;
      if (tried.num() > candidate_max) candidate_max = tried.num();
      if (walk_once(entry, seen, base, judged, at, empty_plan, 0, trace, model)) return 1;
      if (expected.len() < 400)
        expected = {expected, $sformatf(" [cycle %0d: %s]", at, walk_string(trace, model))};

      // Add every edit in the window of a word this walk read
      foreach (trace.words[w]) begin
        mem_state_cycles(trace.words[w], base + 1, last, edits);
        foreach (edits[e]) if (!tried.exists(edits[e])) candidates[edits[e]] = 1;
      end

      // Judge a VS-stage update by the table's G-stage leaf too, which reads a subset of words
      if (trace.nested_update && walk_once(
              entry, seen, base, judged, at, empty_plan, 1, trace, model
          ))
        return 1;
    end

    // Search walks whose reads take non-decreasing cycles of their own
    // A plan fixes the cycles of the first reads, and every later read takes the cycle of the read
    // before it. Each plan spawns plans that move one later read to a cycle where its word takes a
    // new value, or the first read to a fence point. Every ordered walk in the window reads the
    // same values as one plan whose first read is no earlier, so the search is complete. A plan
    // whose walk checks a VS-stage update spawns the same plan judged by the table's G-stage leaf.
    if (!read_plans) return 0;
    plans.push_back(empty_plan);
    plan_reuse.push_back(0);
    while (plans.size() > 0 && plans_tried < MAX_READ_PLANS) begin
      cycle_q_t plan;
      ref_rsp_t model;
      bit reuse;
      plan  = plans.pop_back();
      reuse = plan_reuse.pop_back();
      plans_tried++;
      if (walk_once(entry, seen, base, judged, base, plan, reuse, trace, model)) begin
        if (plans_tried > plan_max) plan_max = plans_tried;
        return 1;
      end
      if (!reuse && trace.nested_update) begin
        plans.push_back(plan);
        plan_reuse.push_back(1);
      end

      // Move each read after the plan to a later cycle
      for (int k = plan.size(); k < trace.words.size(); k++) begin
        longint unsigned floor = (k == 0) ? base : trace.read_cycles[k-1];
        cycle_q_t moves;
        value_changes(trace.words[k], floor, last, moves);
        if (k == 0) foreach (fence_points[f]) moves.push_back(fence_points[f]);
        foreach (moves[m]) begin
          cycle_q_t child;
          child.delete();
          for (int r = 0; r < k; r++) child.push_back(trace.read_cycles[r]);
          child.push_back(moves[m]);
          plans.push_back(child);
          plan_reuse.push_back(reuse);
        end
      end
    end
    if (plans_tried > plan_max) plan_max = plans_tried;
    if (plans.size() > 0)
      expected = {
        expected, $sformatf(" [ordered read search cut after %0d plans]", MAX_READ_PLANS)
      };
    else expected = {expected, $sformatf(" [no ordered walk of %0d plans matches]", plans_tried)};
    return 0;
  endfunction

  // Accept a response if it equals a walk whose reads are ordered in the window
  // The window runs from the cycle before acceptance to the response. With +sb_window=fence a
  // translation may instead come from any state since the last covering fence, for tests that
  // edit tables without fencing.
  function automatic bit response_matches(pending_t entry, ref_rsp_t seen,
                                          longint unsigned responded, output string expected);
    // Faults are never cached, so a fault comes from a walk after the request in either mode
    bit fresh = !window_from_fence || seen.fault != FAULT_NONE;
    longint unsigned base = (fresh && entry.accepted > 0) ? entry.accepted - 1 : 0;
    ref_trace trace = new();

    // Start no earlier than the end of the latest reset
    if (base < reset_cycle) base = reset_cycle;
    if (!walk_search(entry, seen, base, responded, responded, 1, 1, trace, expected)) return 0;
    if (trace.local_answer) local_answers++;
    return 1;
  endfunction

  // Fence coverage of an AtomicCompare's walk (interface specification, section Fences)
  // The walk's translation is the one the reference model gives for the walk that makes the
  // compare: its stage-1 or VS-stage leaf at the leaf's size, and every guest-physical page whose
  // G-stage translation it started or used, at that G-stage leaf's size. A walk with vsatp Bare is
  // covered by an HFENCE.VVMA of its VMID and ASID, and one with hgatp Bare by an HFENCE.GVMA of its
  // VMID. An HFENCE.VVMA cannot be judged on a G-stage compare made before the walk's VS-stage leaf
  // is known, so known is cleared.
  function automatic bit compare_covered(ref_fence_t fence, compare_log_t entry, output bit known);
    bit virt = build.hyp_en && entry.req.virt;
    bit vmid_same = fence.vmid == atp_vmid(entry.ctx.hgatp);
    bit asid_same = fence.asid_all || fence.asid == atp_asid(entry.ctx.vsatp);
    known = 1;
    if (fence.ftype == FENCE_HVVMA && virt && entry.trace.s1bare) return vmid_same && asid_same;
    if (fence.ftype == FENCE_HGVMA && virt && atp_mode(entry.ctx.hgatp) == MODE_BARE)
      return fence.vmid_all || vmid_same;
    if (fence.ftype == FENCE_HVVMA && virt && !entry.trace.s1_known) begin
      known = 0;
      return 0;
    end
    return ref_fence_covers(fence, entry.req, entry.ctx, build, entry.trace);
  endfunction

  // Keep an AtomicCompare for the fence rule, once a walk has been found that makes it
  // The walk point is the start of the transaction before the compare on its AXI ID. Each walk
  // context owns one ID and has one transaction outstanding, so that transaction belongs to the
  // same walk, which was in flight from then on: a fence accepted at or after the walk point
  // reaches the slice while the walk is in flight. A compare with no transaction before it since
  // its request was accepted cannot be placed in time and is counted, not checked.
  function automatic void record_compare(int slice, update_address_t address, pending_t walk,
                                         ref_trace trace);
    compare_log_t entry;
    entry.slice = slice;
    entry.id = address.id;
    entry.addr = address.addr;
    entry.sent = address.sent;
    entry.r_cycle = 0;
    entry.b_cycle = 0;
    entry.req = walk.req;
    entry.ctx = walk.ctx;
    entry.trace = trace;
    if (!address.previous.valid || address.previous.start < walk.accepted) begin
      compares_unattributed++;
      return;
    end
    entry.walk_point = address.previous.start;
    compares_attributed++;

    // A covering fence accepted at or after the walk point must not be done already
    foreach (fences_done[i]) begin
      bit known;
      if (fences_done[i].accepted < entry.walk_point) continue;
      if (compare_covered(fences_done[i].fence, entry, known))
        note(0, $sformatf(
             "core %0d fence type %0d accepted at %0d was done at %0d before the covered AtomicCompare of slice %0d ID %0d to %h sent at %0d, whose walk was in flight from %0d",
             fences_done[i].core,
             fences_done[i].fence.ftype,
             fences_done[i].accepted,
             fences_done[i].done,
             slice,
             entry.id,
             entry.addr,
             entry.sent,
             entry.walk_point
             ));
    end
    compares_open.push_back(entry);
  endfunction

  // Check a done pulse against every AtomicCompare still waiting for its R beat or B response
  // Recent compares that have answered are counted where the fence was accepted while they were in
  // flight and covers them, so a run shows how often the rule was exercised.
  function automatic void check_done_after_compares(fence_log_t log);
    foreach (compares_closed[k]) begin
      bit known;
      longint unsigned last = compares_closed[k].r_cycle > compares_closed[k].b_cycle ?
          compares_closed[k].r_cycle : compares_closed[k].b_cycle;
      if (log.accepted < compares_closed[k].walk_point || log.accepted > last) continue;
      if (compare_covered(log.fence, compares_closed[k], known)) compares_covered++;
    end
    foreach (compares_open[k]) begin
      bit known;
      bit covered;
      if (log.accepted < compares_open[k].walk_point) continue;
      covered = compare_covered(log.fence, compares_open[k], known);
      if (!known) compares_leaf_unknown++;
      if (!covered) continue;
      note(0, $sformatf(
           "core %0d fence type %0d addr %h pages %0d accepted at %0d done at %0d before the R beat (%0d) and B response (%0d) of the covered AtomicCompare of slice %0d ID %0d to %h sent at %0d, whose walk was in flight from %0d",
           log.core,
           log.fence.ftype,
           log.fence.addr,
           log.fence.pages,
           log.accepted,
           cycle,
           compares_open[k].r_cycle,
           compares_open[k].b_cycle,
           compares_open[k].slice,
           compares_open[k].id,
           compares_open[k].addr,
           compares_open[k].sent,
           compares_open[k].walk_point
           ));
    end
  endfunction

  // Close the AtomicCompares of an ID that starts a new transaction
  // An ID has one transaction outstanding, so its earlier compare has had both responses.
  function automatic void close_compares_of(int slice, int id);
    for (int k = compares_open.size() - 1; k >= 0; k--) begin
      if (compares_open[k].slice == slice && compares_open[k].id == id) begin
        compares_closed.push_back(compares_open[k]);
        compares_open.delete(k);
      end
    end
  endfunction

  // Follow every AXI ID's transactions, and close AtomicCompares on their R beat and B response
  function automatic void take_axi_ids();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (m_axi_rvalid[s] && m_axi_rready[s]) begin
        int id = int'(m_axi_rid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
        id_last[s][id].data = m_axi_rdata[s*`DZ_AXI_DATA_W+:`DZ_AXI_DATA_W];
        foreach (compares_open[k])
        if (compares_open[k].slice == s && compares_open[k].id == id &&
              compares_open[k].r_cycle == 0)
          compares_open[k].r_cycle = cycle;
      end
      if (m_axi_bvalid[s] && m_axi_bready[s]) begin
        int id = int'(m_axi_bid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
        foreach (compares_open[k])
        if (compares_open[k].slice == s && compares_open[k].id == id &&
              compares_open[k].b_cycle == 0)
          compares_open[k].b_cycle = cycle;
      end
      if (m_axi_arvalid[s] && m_axi_arready[s]) begin
        int id = int'(m_axi_arid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
        close_compares_of(s, id);
        id_last[s][id].valid  = 1;
        id_last[s][id].atomic = 0;
        id_last[s][id].addr   = 64'(m_axi_araddr[s*`DZ_PA_W+:`DZ_PA_W]);
        id_last[s][id].start  = cycle;
        id_last[s][id].data   = 0;
      end
    end
    for (int k = compares_open.size() - 1; k >= 0; k--) begin
      if (compares_open[k].r_cycle != 0 && compares_open[k].b_cycle != 0) begin
        compares_closed.push_back(compares_open[k]);
        compares_open.delete(k);
      end
    end
    while (compares_closed.size() > 256) void'(compares_closed.pop_front());
  endfunction

  // Check one AtomicCompare against the walks of every outstanding request
  // The walk read the PTE before the block sent the AtomicCompare, so its reads end the cycle
  // before. A fence done before then moves the window of every walk it covers, because a walk
  // that the fence marks starts no update after it. Predicted updates enter the memory history
  // through the memory model, and an update that no walk makes fails.
  function automatic void check_update(int slice, update_address_t address,
                                       longint unsigned compare, longint unsigned swap,
                                       longint unsigned sent);
    longint unsigned addr = address.addr;
    ref_trace trace = new();
    string report = "";
    int walks = 0;
    updates_checked++;
    trace.set_target(addr, compare, swap);

    // Try one walk per request at the last cycle, then the single states of every request, then
    // the read plans of every request
    for (int pass = 0; pass < 3; pass++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (pending[p][t]) begin
          pending_t entry = pending[p][t];
          longint unsigned base = (!window_from_fence && entry.accepted > 0) ?
              entry.accepted - 1 : 0;
          longint unsigned last = sent - 1;
          ref_rsp_t none;
          ref_rsp_t model;
          cycle_q_t empty_plan;
          string expected;
          if (base < reset_cycle) base = reset_cycle;
          if (entry.accepted >= sent || last < base) continue;
          none = rsp_fault(FAULT_NONE, 0, 0);
          if (pass == 0) begin
            if (walk_once(
                    entry, none, base, sent, last, empty_plan, 0, trace, model
                ) || (trace.nested_update && walk_once(
                    entry, none, base, sent, last, empty_plan, 1, trace, model
                ))) begin
              note(1, "");
              record_compare(slice, address, entry, trace);
              if (verbose)
                $display(
                    "scoreboard: slice %0d AtomicCompare %h %h->%h ok for %s tag %0d",
                    slice,
                    addr,
                    compare,
                    swap,
                    port_name(
                        p
                    ),
                    t
                );
              return;
            end
            continue;
          end
          if (pass == 2) walks++;
          if (walk_search(
                  entry, none, base, last, sent, pass == 1, pass == 2, trace, expected
              )) begin
            note(1, "");
            record_compare(slice, address, entry, trace);
            if (verbose)
              $display(
                  "scoreboard: slice %0d AtomicCompare %h %h->%h ok for %s tag %0d by search",
                  slice,
                  addr,
                  compare,
                  swap,
                  port_name(
                      p
                  ),
                  t
              );
            return;
          end
          if (pass == 1 && report.len() < 2000)
            report = {
              report,
              $sformatf("\n  %s tag %0d %s:%s", port_name(p), t, req_string(entry), expected)
            };
        end
      end
    end
    note(0, $sformatf(
         "slice %0d AtomicCompare to %h compare %h swap %h sent at cycle %0d matches no walk of the %0d outstanding requests%s",
         slice,
         addr,
         compare,
         swap,
         sent,
         walks,
         report
         ));
  endfunction

  // Pair AtomicCompare addresses with their two data beats in order, and check each pair
  function automatic void take_updates();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (m_axi_awvalid[s] && m_axi_awready[s]) begin
        update_address_t address;
        address.addr = 64'(m_axi_awaddr[s*`DZ_PA_W+:`DZ_PA_W]);
        address.sent = cycle;
        address.id = int'(m_axi_awid[s*`DZ_AXI_ID_W+:`DZ_AXI_ID_W]);
        address.previous = id_last[s][address.id];
        close_compares_of(s, address.id);
        update_addresses[s].push_back(address);
        id_last[s][address.id].valid  = 1;
        id_last[s][address.id].atomic = 1;
        id_last[s][address.id].addr   = address.addr;
        id_last[s][address.id].start  = cycle;
        id_last[s][address.id].data   = 0;
      end
      if (m_axi_wvalid[s] && m_axi_wready[s]) begin
        update_beat_t beat;
        beat.data = m_axi_wdata[s*`DZ_AXI_DATA_W+:`DZ_AXI_DATA_W];
        beat.sent = cycle;
        update_beats[s].push_back(beat);
      end
      while (update_addresses[s].size() > 0 && update_beats[s].size() >= 2) begin
        update_address_t address = update_addresses[s].pop_front();
        update_beat_t compare_beat = update_beats[s].pop_front();
        update_beat_t swap_beat = update_beats[s].pop_front();
        longint unsigned sent = address.sent < compare_beat.sent ? address.sent : compare_beat.sent;
        check_update(s, address, compare_beat.data, swap_beat.data, sent);
      end
    end
  endfunction

  // Check one response
  function automatic void take_response(int port, int tag, ref_rsp_t seen);
    pending_t entry;
    string expected;
    responses++;
    if (!pending[port].exists(tag)) begin
      note(0, $sformatf(
           "%s response with tag %0d that has no request outstanding", port_name(port), tag));
      return;
    end
    entry = pending[port][tag];
    pending[port].delete(tag);
    if (response_matches(entry, seen, cycle, expected)) begin
      note(1, "");
      if (verbose)
        $display("scoreboard: %s tag %0d ok: %s", port_name(port), tag, rsp_string(seen));
    end else begin
      note(0, $sformatf(
           "%s tag %0d: %s\n  seen %s\n  model%s",
           port_name(
               port
           ),
           tag,
           req_string(
               entry
           ),
           rsp_string(
               seen
           ),
           expected
           ));
    end
    if (progress_every > 0 && responses % progress_every == 0)
      $display(
          "scoreboard: cycle %0d, %0d responses, %0d passed, %0d failed",
          cycle,
          responses,
          passed,
          failed
      );
  endfunction

  // Record one request
  function automatic void take_request(int port, int tag, ref_req_t req);
    pending_t entry;
    requests++;
    if (pending[port].exists(tag))
      note(0, $sformatf("%s tag %0d reused while outstanding", port_name(port), tag));
    entry.req = req;
    entry.ctx = ctx_now[port/2];
    entry.accepted = cycle;
    entry.overdue = 0;
    pending[port][tag] = entry;
  endfunction

  // Drop fences that can no longer move any window
  function automatic void prune_fences();
    longint unsigned oldest = cycle;
    if (window_from_fence) return;
    for (int p = 0; p < NUM_PORTS; p++)
    foreach (pending[p][t]) if (pending[p][t].accepted < oldest) oldest = pending[p][t].accepted;
    while (fences_done.size() > 0 && fences_done[0].accepted <= oldest)
    void'(fences_done.pop_front());
  endfunction

  function automatic ref_rsp_t port_response(int core, bit data_side);
    ref_rsp_t rsp;
    if (data_side) begin
      rsp.fault = 32'(m_drsp_fault[core*`DZ_FAULT_W+:`DZ_FAULT_W]);
      rsp.ppn = 64'(m_drsp_ppn[core*`DZ_PPN_W+:`DZ_PPN_W]);
      rsp.size = 32'(m_drsp_size[core*`DZ_SIZE_W+:`DZ_SIZE_W]);
      rsp.pbmt = 32'(m_drsp_pbmt[core*`DZ_PBMT_W+:`DZ_PBMT_W]);
      rsp.gpa = 64'(m_drsp_gpa[core*`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W]);
      rsp.implicit = m_drsp_implicit[core];
    end else begin
      rsp.fault = 32'(m_irsp_fault[core*`DZ_FAULT_W+:`DZ_FAULT_W]);
      rsp.ppn = 64'(m_irsp_ppn[core*`DZ_PPN_W+:`DZ_PPN_W]);
      rsp.size = 32'(m_irsp_size[core*`DZ_SIZE_W+:`DZ_SIZE_W]);
      rsp.pbmt = 32'(m_irsp_pbmt[core*`DZ_PBMT_W+:`DZ_PBMT_W]);
      rsp.gpa = 64'(m_irsp_gpa[core*`DZ_RSP_GPA_W+:`DZ_RSP_GPA_W]);
      rsp.implicit = m_irsp_implicit[core];
    end
    return rsp;
  endfunction

  function automatic ref_req_t port_request(int core, bit data_side);
    ref_req_t req;
    if (data_side) begin
      req.va = s_dreq_va[core*`DZ_VA_W+:`DZ_VA_W];
      req.access = 32'(s_dreq_access[core*`DZ_ACC_W+:`DZ_ACC_W]);
      req.priv = 32'(s_dreq_priv[core*`DZ_PRIV_W+:`DZ_PRIV_W]);
      req.virt = s_dreq_virt[core];
    end else begin
      req.va = s_ireq_va[core*`DZ_VA_W+:`DZ_VA_W];
      req.access = 32'(s_ireq_access[core*`DZ_ACC_W+:`DZ_ACC_W]);
      req.priv = 32'(s_ireq_priv[core*`DZ_PRIV_W+:`DZ_PRIV_W]);
      req.virt = s_ireq_virt[core];
    end
    return req;
  endfunction

  // Check the outputs that must be low in reset
  function automatic void check_reset_outputs();
    bit quiet = !(|s_ireq_ready) && !(|s_dreq_ready) && !(|m_irsp_valid) && !(|m_drsp_valid) &&
        !(|s_ctx_ready) && !(|s_fence_ready) && !(|s_fence_done) && !(|m_drain_req) &&
        !(|m_axi_awvalid) && !(|m_axi_wvalid) && !(|m_axi_arvalid) && !(|m_axi_bready) &&
        !(|m_axi_rready) && !s_apb_pready;
    if (!quiet) note(0, "a ready or valid output is high in reset");
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      reset_cycle = cycle;
      check_reset_outputs();
      for (int p = 0; p < NUM_PORTS; p++) pending[p].delete();
      for (int s = 0; s < NUM_SLICES; s++) begin
        update_addresses[s].delete();
        update_beats[s].delete();
        for (int i = 0; i < (1 << `DZ_AXI_ID_W); i++) id_last[s][i].valid = 0;
      end
      compares_open.delete();
      compares_closed.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        fences_open[c].delete();
        ctx_now[c] = '{default: 0};
      end
    end else begin
      // Check AtomicCompares while the requests whose walks sent them are outstanding
      take_updates();

      // Check done pulses before taking this cycle's R beats and B responses, so a done pulse
      // in the cycle of a covered compare's response fails
      for (int c = 0; c < NUM_CORES; c++)
      if (s_fence_done[c] && fences_open[c].size() > 0)
        check_done_after_compares(fences_open[c][0]);
      take_axi_ids();

      // Check responses before taking requests of the same cycle
      for (int c = 0; c < NUM_CORES; c++) begin
        if (m_irsp_valid[c])
          take_response(2 * c, int'(m_irsp_tag[c*TAG_W+:TAG_W]), port_response(c, 0));
        if (m_drsp_valid[c])
          take_response(2 * c + 1, int'(m_drsp_tag[c*TAG_W+:TAG_W]), port_response(c, 1));
      end

      // Take requests under the context in force before this cycle's update
      for (int c = 0; c < NUM_CORES; c++) begin
        if (s_ireq_valid[c] && s_ireq_ready[c])
          take_request(2 * c, int'(s_ireq_tag[c*TAG_W+:TAG_W]), port_request(c, 0));
        if (s_dreq_valid[c] && s_dreq_ready[c])
          take_request(2 * c + 1, int'(s_dreq_tag[c*TAG_W+:TAG_W]), port_request(c, 1));
      end

      // Apply context updates
      for (int c = 0; c < NUM_CORES; c++) begin
        if (s_ctx_valid[c] && s_ctx_ready[c]) begin
          ctx_now[c].satp = s_ctx_satp[c*`DZ_XLEN+:`DZ_XLEN];
          ctx_now[c].vsatp = s_ctx_vsatp[c*`DZ_XLEN+:`DZ_XLEN];
          ctx_now[c].hgatp = s_ctx_hgatp[c*`DZ_XLEN+:`DZ_XLEN];
          ctx_now[c].sum = s_ctx_sum[c];
          ctx_now[c].mxr = s_ctx_mxr[c];
          ctx_now[c].vsum = s_ctx_vsum[c];
          ctx_now[c].vmxr = s_ctx_vmxr[c];
          ctx_now[c].madue = s_ctx_madue[c];
          ctx_now[c].mpbmte = s_ctx_mpbmte[c];
          ctx_now[c].hadue = s_ctx_hadue[c];
          ctx_now[c].hpbmte = s_ctx_hpbmte[c];
        end
      end

      // Close fences, then open new ones
      for (int c = 0; c < NUM_CORES; c++) begin
        if (s_fence_done[c]) begin
          if (fences_open[c].size() == 0) begin
            note(0, $sformatf("core %0d fence done without a fence", c));
          end else begin
            fence_log_t log;
            log = fences_open[c].pop_front();
            log.done = cycle;
            fences_done.push_back(log);
            if (verbose)
              $display(
                  "scoreboard: core %0d fence type %0d done, accepted at %0d",
                  c,
                  log.fence.ftype,
                  log.accepted
              );
          end
        end
        if (s_fence_valid[c] && s_fence_ready[c]) begin
          fence_log_t log;
          log.core = c;
          log.accepted = cycle;
          log.done = 0;
          log.fence.ftype = 32'(s_fence_type[c*`DZ_FENCE_TYPE_W+:`DZ_FENCE_TYPE_W]);
          log.fence.addr = s_fence_addr[c*`DZ_VA_W+:`DZ_VA_W];
          log.fence.addr_all = s_fence_addr_all[c];
          log.fence.pages = 32'(s_fence_pages[c*`DZ_FENCE_PAGES_W+:`DZ_FENCE_PAGES_W]);
          log.fence.asid = 32'(s_fence_asid[c*`DZ_ASID_W+:`DZ_ASID_W]);
          log.fence.asid_all = s_fence_asid_all[c];
          log.fence.vmid = 32'(s_fence_vmid[c*`DZ_VMID_W+:`DZ_VMID_W]);
          log.fence.vmid_all = s_fence_vmid_all[c];
          fences_open[c].push_back(log);
          fences_seen++;
        end
      end

      // Watch for requests left unanswered
      for (int p = 0; p < NUM_PORTS; p++)
      foreach (pending[p][t])
      if (!pending[p][t].overdue && cycle - pending[p][t].accepted > timeout_cycles) begin
        pending[p][t].overdue = 1;
        note(0, $sformatf(
             "%s tag %0d unanswered after %0d cycles: %s",
             port_name(
                 p
             ),
             t,
             timeout_cycles,
             req_string(
                 pending[p][t]
             )
             ));
      end
      prune_fences();
    end
  end

  // Count the requests still outstanding
  function automatic int outstanding();
    int count = 0;
    for (int p = 0; p < NUM_PORTS; p++) count += pending[p].num();
    return count;
  endfunction

  // Report, counting every request still outstanding as a failure
  function automatic int final_report();
    for (int p = 0; p < NUM_PORTS; p++)
    foreach (pending[p][t])
    if (!pending[p][t].overdue)
      note(0, $sformatf("%s tag %0d never answered: %s", port_name(p), t, req_string(pending[p][t])
           ));
    $display(
        "scoreboard: %0d requests, %0d responses, %0d local answers, %0d fences, %0d AtomicCompares, at most %0d walk candidates and %0d read plans",
        requests, responses, local_answers, fences_seen, updates_checked, candidate_max, plan_max);
    $display(
        "scoreboard: %0d AtomicCompares placed for the fence rule, %0d not placed (no transaction before them on their ID since their request), %0d covered by a fence accepted while in flight and answered before its done pulse, %0d fence checks left undecided for an unknown VS-stage leaf",
        compares_attributed, compares_unattributed, compares_covered, compares_leaf_unknown);
    $display("scoreboard: %0d passed, %0d failed", passed, failed);
    return failed;
  endfunction

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
