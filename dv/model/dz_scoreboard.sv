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
    input wire [NUM_CORES*`DZ_GPA_W-1:0] m_irsp_gpa,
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
    input wire [NUM_CORES*`DZ_GPA_W-1:0] m_drsp_gpa,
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

  // State
  pending_t pending[NUM_PORTS][int];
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
  int candidate_max;
  int plan_max;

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
    candidate_max = 0;
    plan_max = 0;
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

  // Accept a response if it equals a walk whose reads are ordered in the window
  // A state is memory at the end of a cycle. The window runs from the cycle before acceptance to
  // the response, and a covering fence done before the response moves its start to the cycle
  // before that fence was accepted. With +sb_window=fence a translation may instead come from any
  // state since the last covering fence, for tests that edit tables without fencing. Each PTE read
  // of the walk sees its word at its own cycle, and the cycles never decrease in walk order.
  function automatic bit response_matches(pending_t entry, ref_rsp_t seen,
                                          longint unsigned responded, output string expected);
    // Faults are never cached, so a fault comes from a walk after the request in either mode
    bit fresh = !window_from_fence || seen.fault != FAULT_NONE;
    longint unsigned base = (fresh && entry.accepted > 0) ? entry.accepted - 1 : 0;
    longint unsigned last = responded;
    bit candidates[longint unsigned];
    bit tried[longint unsigned];
    cycle_q_t edits;
    cycle_q_t fence_points;
    cycle_q_t plans[$];
    cycle_q_t empty_plan;
    int plans_tried = 0;
    ref_trace trace = new();
    expected = "";

    // Start no earlier than the end of the latest reset
    if (base < reset_cycle) base = reset_cycle;

    // Start from both ends of the window and every fence point inside it
    candidates[base] = 1;
    candidates[last] = 1;
    foreach (fences_done[i])
    if (fences_done[i].done < responded && fences_done[i].accepted - 1 > base &&
          fences_done[i].accepted - 1 <= last) begin
      candidates[fences_done[i].accepted-1] = 1;
      fence_points.push_back(fences_done[i].accepted - 1);
    end

    // Try single states first, newest first, because nearly every answer is one
    while (candidates.num() > 0 && tried.num() < MAX_CANDIDATES) begin
      longint unsigned at;
      ref_rsp_t model;
      void'(candidates.last(at));
      candidates.delete(at);
      tried[at] = 1;
      model = ref_translate(entry.req, entry.ctx, build, at, trace);
      if (tried.num() > candidate_max) candidate_max = tried.num();
      if (at >= window_start(entry, trace, base, responded) && rsp_equal(model, seen)) begin
        if (trace.local_answer) local_answers++;
        return 1;
      end
      if (expected.len() < 400)
        expected = {expected, $sformatf(" [cycle %0d: %s]", at, rsp_string(model))};

      // Add every edit in the window of a word this walk read
      foreach (trace.words[w]) begin
        mem_state_cycles(trace.words[w], base + 1, last, edits);
        foreach (edits[e]) if (!tried.exists(edits[e])) candidates[edits[e]] = 1;
      end
    end

    // Search walks whose reads take non-decreasing cycles of their own
    // A plan fixes the cycles of the first reads, and every later read takes the cycle of the read
    // before it. Each plan spawns plans that move one later read to a cycle where its word takes a
    // new value, or the first read to a fence point. Every ordered walk in the window reads the
    // same values as one plan whose first read is no earlier, so the search is complete.
    plans.push_back(empty_plan);
    while (plans.size() > 0 && plans_tried < MAX_READ_PLANS) begin
      cycle_q_t plan;
      ref_rsp_t model;
      longint unsigned first;
      plan = plans.pop_back();
      plans_tried++;
      model = ref_translate_reads(entry.req, entry.ctx, build, base, plan, trace);
      first = trace.read_cycles.size() > 0 ? trace.read_cycles[0] : base;
      if (first >= window_start(entry, trace, base, responded) && rsp_equal(model, seen)) begin
        if (plans_tried > plan_max) plan_max = plans_tried;
        if (trace.local_answer) local_answers++;
        return 1;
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
      rsp.gpa = 64'(m_drsp_gpa[core*`DZ_GPA_W+:`DZ_GPA_W]);
      rsp.implicit = m_drsp_implicit[core];
    end else begin
      rsp.fault = 32'(m_irsp_fault[core*`DZ_FAULT_W+:`DZ_FAULT_W]);
      rsp.ppn = 64'(m_irsp_ppn[core*`DZ_PPN_W+:`DZ_PPN_W]);
      rsp.size = 32'(m_irsp_size[core*`DZ_SIZE_W+:`DZ_SIZE_W]);
      rsp.pbmt = 32'(m_irsp_pbmt[core*`DZ_PBMT_W+:`DZ_PBMT_W]);
      rsp.gpa = 64'(m_irsp_gpa[core*`DZ_GPA_W+:`DZ_GPA_W]);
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
      for (int c = 0; c < NUM_CORES; c++) begin
        fences_open[c].delete();
        ctx_now[c] = '{default: 0};
      end
    end else begin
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
        "scoreboard: %0d requests, %0d responses, %0d local answers, %0d fences, at most %0d walk candidates and %0d read plans",
        requests, responses, local_answers, fences_seen, candidate_max, plan_max);
    $display("scoreboard: %0d passed, %0d failed", passed, failed);
    return failed;
  endfunction

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
